#!/usr/bin/env python3
# Condition estimate ranges per bin

import argparse
import sys
import time

import numpy as np

import arith_front
import arith_inv
from channels import (COND10_TWO_WEAK, COND101_SEARCHED, COND1044_SEARCHED, COND_BINS, EQUAL_COLUMNS, channel_set,
                      integer_channel, rng_for, quantize_q15, spread_weak)
from fixed import uf16_value

LOAD_FLOOR = 1 << 10
LIMITS = (0xA800, 0xAC00, 0xB000)

CHOSEN = (
    ("equal columns", EQUAL_COLUMNS),
    ("condition 10, two weak directions", COND10_TWO_WEAK),
    ("searched at condition 100.8", COND101_SEARCHED),
    ("searched at condition 1,044", COND1044_SEARCHED),
)


def p0_of(h):
    raw = [[(int(round(v.real * 32768)), int(round(v.imag * 32768))) for v in row] for row in h]
    hn, tone_exp = arith_front.normalize_tone(raw, 4)
    blocks, _ = arith_front.gram_tone(hn, tone_exp, 4, 1 << 20, LOAD_FLOOR, [])
    return blocks["p0"]


def measure(channels):
    # Estimates of the tones whose inversion of P0 succeeds, and the flags at each limit
    estimates = []
    failed = 0
    flagged = {limit: 0 for limit in LIMITS}
    for h in channels:
        p0 = p0_of(h)
        value = arith_inv.cond_estimate(p0, 4)
        if value is None:
            failed += 1
        else:
            estimates.append(float(value))
        for limit in LIMITS:
            flagged[limit] += arith_inv.cond_flag(p0, 4, limit)
    return np.array(estimates), failed, flagged


def span(estimates):
    if estimates.size == 0:
        return "none"
    return f"{estimates.min():,.0f} to {estimates.max():,.0f}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=4000, help="sweep channels per bin")
    parser.add_argument("--spread", type=int, default=1000, help="evenly spread channels per bin")
    parser.add_argument("--seed", default="rayleigh_widths")
    args = parser.parse_args()
    start = time.time()

    # Sweep channels and evenly spread channels
    for cond in COND_BINS:
        sweep = channel_set(args.count, cond, args.seed)
        rng = rng_for(f"cond_ranges_spread_{cond}")
        spread = [quantize_q15(spread_weak(rng, cond)) for _ in range(args.spread)]
        for label, channels in (("sweep", sweep), ("spread", spread)):
            estimates, failed, flagged = measure(channels)
            rates = ", ".join(f"{flagged[limit]} at {uf16_value(limit):,.0f}" for limit in LIMITS)
            print(f"cond_ranges: cond {cond:>6} {label:>6}: {len(channels)} channels, estimate {span(estimates)}, "
                  f"{failed} failed, flagged {rates} ({time.time() - start:.0f} s)", flush=True)

    # Channels chosen against the estimate
    for label, values in CHOSEN:
        h = integer_channel(values)
        singular = np.linalg.svd(h, compute_uv=False)
        value = arith_inv.cond_estimate(p0_of(h), 4)
        text = "failed" if value is None else f"{float(value):,.1f}"
        print(f"cond_ranges: {label}: condition number {singular[0] / singular[-1]:.4g}, estimate {text}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
