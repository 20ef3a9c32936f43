#!/usr/bin/env python3
# Inversion corner cases

import argparse
import sys

import numpy as np

import arith_front
import arith_inv
import arith_wgen
from channels import quantize_q15, rng_for, spread_weak
from fixed import uf16_value

# Reset values of the thresholds
PIVOT_LIMIT = 0xAC00
DET_FLOOR = 0x2000
LOAD_FLOOR = 1 << 10
NOISE_FLOOR = (1, 15)
SINR_MIN = 0x200
SINR_MAX = 0xC80
ILL_DERATE = 64

# Channels whose weak direction is spread evenly over the four streams
EQUAL_BASIS = (
    ("cond110_equal_basis_0", 110),
    ("cond1000_equal_basis_499", 1000),
    ("cond10000_equal_basis_14230", 10000),
)

# Loading floors in units of 2^-30, the reset value first
LOW_LOADS = (1 << 10, 1 << 9, 1 << 6, 0)


def equal_basis_channel(name, cond):
    return quantize_q15(spread_weak(rng_for(name), cond))


def preprocess(h, load_floor):
    # Run one 8x4 tone with a zero noise variance through ingest, Gram, inversion and weights
    raw = [[(int(round(v.real * 32768)), int(round(v.imag * 32768))) for v in row] for row in h]
    white = arith_front.whitening([(0, 0)] * 8, [True] * 8, NOISE_FLOOR)
    hn, tone_exp = arith_front.normalize_tone(raw, 4)
    blocks, s_used = arith_front.gram_tone(hn, tone_exp, 4, white.s_ref, load_floor, [])
    inv = arith_inv.inv4(blocks, 4, DET_FLOOR, PIVOT_LIMIT)
    word = arith_wgen.weights(inv, hn, tone_exp, s_used, 4, 8, SINR_MIN, SINR_MAX)
    return inv, word, blocks


def estimate(p0):
    # Find the largest limit word that still flags, since the flag falls as the limit rises
    low, high = 0, 0xFFFF
    if arith_inv.cond_flag(p0, 4, high):
        return float("inf")
    while high - low > 1:
        middle = (low + high) // 2
        if arith_inv.cond_flag(p0, 4, middle):
            low = middle
        else:
            high = middle
    return uf16_value(low)


def cond_equal_basis():
    ok = True
    for name, cond in EQUAL_BASIS:
        h = equal_basis_channel(name, cond)
        values = np.linalg.svd(h, compute_uv=False)
        inv, _, blocks = preprocess(h, LOAD_FLOOR)
        ok = ok and inv.ill_cond
        print(f"inv_corners: {name}: condition number {values[0] / values[-1]:.0f}, estimate "
              f"{estimate(blocks['p0']):.0f}, limit {uf16_value(PIVOT_LIMIT):.0f}, "
              f"{'flagged' if inv.ill_cond else 'not flagged'}: {'pass' if inv.ill_cond else 'FAIL'}", flush=True)
    return ok


def singular_low_load():
    # Two equal columns allow streams 0 and 2 a SINR of at most 1 at any noise level
    bound = 10 ** 0.1
    ok = True
    for load in LOW_LOADS:
        rng = rng_for("singular_low_load")
        worst = 0.0
        for _ in range(200):
            signs = np.sign(rng.standard_normal((8, 4))) + 1j * np.sign(rng.standard_normal((8, 4)))
            h = signs * (32767 / 32768)
            h[:, 2] = h[:, 0]
            inv, word, _ = preprocess(h, load)
            for stream in (0, 2):
                sinr = arith_wgen.ufloat12_value(word.sinr[stream])
                if inv.ill_cond:
                    sinr *= ILL_DERATE / 256
                if not inv.invalid:
                    worst = max(worst, sinr)
        passed = worst <= bound
        ok = ok and passed
        label = f"2^{load.bit_length() - 31}" if load else "0"
        print(f"inv_corners: singular_low_load: LOAD_FLOOR {label}: largest derated SINR of streams 0 and 2 "
              f"{10 * np.log10(worst) if worst > 0 else float('-inf'):.1f} dB, limit 1.0 dB: "
              f"{'pass' if passed else 'FAIL'}", flush=True)
    return ok


CASES = {"cond_equal_basis": cond_equal_basis, "singular_low_load": singular_low_load}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=sorted(CASES), action="append")
    args = parser.parse_args()
    failed = [name for name in (args.case or sorted(CASES)) if not CASES[name]()]
    print("inv_corners: " + (f"failed {', '.join(failed)}" if failed else "every case passed"), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
