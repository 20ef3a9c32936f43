#!/usr/bin/env python3
# Further soft-bit draws beside near-collinear columns

import sys
from functools import partial

import probe_collinear
from gen_cases import near_collinear_channels

# Copy and source columns, scale, and the range of the independent part
DRAWS = {
    "copy90": partial(near_collinear_channels, pairs=[(2, 0)], scale=0.9),
    "copy99": partial(near_collinear_channels, pairs=[(2, 0)], scale=0.99),
    "leak": partial(near_collinear_channels, pairs=[(2, 0)], scale=0.9, leak_low=0.01, leak_high=0.3),
    "leak_flat": partial(near_collinear_channels, pairs=[(2, 0)], scale=0.9, leak_low=0.01, leak_high=0.3,
                         flat=True),
    "pairs": partial(near_collinear_channels, pairs=[(2, 0), (3, 1)], scale=0.9, leak_low=0.01, leak_high=0.3),
    "triple": partial(near_collinear_channels, pairs=[(1, 0), (2, 0)], scale=0.9, leak_low=0.01, leak_high=0.3),
    "triple_tight": partial(near_collinear_channels, pairs=[(1, 0), (2, 0)], scale=0.9, leak_low=0.01,
                            leak_high=0.06),
    "inner": partial(near_collinear_channels, pairs=[(1, 0)], scale=0.7),
    "inner_leak": partial(near_collinear_channels, pairs=[(1, 0)], scale=0.9, leak_low=0.01, leak_high=0.3),
    "inner_d": partial(near_collinear_channels, pairs=[(3, 2)], scale=0.7),
    "inner_pairs": partial(near_collinear_channels, pairs=[(1, 0), (3, 2)], scale=0.9, leak_low=0.01,
                           leak_high=0.3),
    "quad": partial(near_collinear_channels, pairs=[(1, 0), (2, 0), (3, 0)], scale=0.9, leak_low=0.01,
                    leak_high=0.3),
}


if __name__ == "__main__":
    probe_collinear.DRAWS.update(DRAWS)
    sys.exit(probe_collinear.main())
