#!/usr/bin/env python3
# Inversion corner cases

import argparse
import sys

import numpy as np

import arith_front
import arith_inv
import arith_wgen
from channels import (COND10_TWO_WEAK, COND101_SEARCHED, COND1044_SEARCHED, EQUAL_COLUMNS, ENTRY_RMS,
                      integer_channel, quantize_q15, rayleigh, respread, rng_for, spread_weak)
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

# Loading floors of tones near 30 dB, near 27 dB and far above
HIGH_LOADS = (0x00040000, 0x00080000, 0x00400000)

# Drawn sets for the high floors
EQUAL_COLUMN_TONES = 100
COND10000_TONES = 300

# Channels chosen against the estimate and whether the reset limit must flag them
CHOSEN = (
    ("cond10_two_weak", COND10_TWO_WEAK, False),
    ("cond101_searched", COND101_SEARCHED, True),
    ("cond1044_searched", COND1044_SEARCHED, True),
)

# Limits just below, at and just above 1.0
ONE_STREAM_LIMITS = (0x7FFF, 0x8000, 0x8001)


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


def estimate(p0, nstreams=4):
    value = arith_inv.cond_estimate(p0, nstreams)
    return float("inf") if value is None else float(value)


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


def equal_columns_load():
    # Every tone with two equal columns or at condition number 10,000 must stay flagged under a high floor
    named = integer_channel(EQUAL_COLUMNS)
    rng = rng_for("equal_columns_load")
    equal = []
    for _ in range(EQUAL_COLUMN_TONES):
        h = rayleigh(rng) * ENTRY_RMS
        h[:, 2] = h[:, 0]
        equal.append(quantize_q15(h))
    rng = rng_for("cond10000_load")
    weak = [quantize_q15(respread(rayleigh(rng), 10000, index % 2 == 1)) for index in range(COND10000_TONES)]
    ok = True
    for load in HIGH_LOADS:
        for label, channels in (("named equal-column tone", [named]), ("equal-column tones", equal),
                                ("condition-10,000 tones", weak)):
            missed = 0
            smallest = float("inf")
            for h in channels:
                inv, _, blocks = preprocess(h, load)
                missed += not inv.ill_cond
                smallest = min(smallest, estimate(blocks["p0"]))
            passed = missed == 0
            ok = ok and passed
            print(f"inv_corners: equal_columns_load: LOAD_FLOOR 0x{load:08X}: {label}: {missed} of "
                  f"{len(channels)} not flagged, smallest estimate {smallest:.0f}: "
                  f"{'pass' if passed else 'FAIL'}", flush=True)
    return ok


def chosen_channels():
    # The estimate no longer depends on LOAD_FLOOR, so check each channel at the reset floor and a high one
    ok = True
    for name, values, expected in CHOSEN:
        h = integer_channel(values)
        singular = np.linalg.svd(h, compute_uv=False)
        for load in (LOAD_FLOOR, 0x00080000):
            inv, _, blocks = preprocess(h, load)
            passed = inv.ill_cond == expected
            ok = ok and passed
            print(f"inv_corners: chosen_channels: {name}: condition number {singular[0] / singular[-1]:.1f}, "
                  f"LOAD_FLOOR 0x{load:08X}, estimate {estimate(blocks['p0']):.1f}, limit "
                  f"{uf16_value(PIVOT_LIMIT):.0f}, {'flagged' if inv.ill_cond else 'not flagged'}, expected "
                  f"{'flagged' if expected else 'not flagged'}: {'pass' if passed else 'FAIL'}", flush=True)
    return ok


def one_stream():
    # A one-stream P0 holds the active diagonal in every diagonal slot and zero elsewhere
    estimates = {}
    for diag in range(1 << 13, 1 << 14):
        p0 = {"diag": [diag] * 4, "off": [(0, 0)] * 6, "exp": 0}
        estimates[diag] = arith_inv.cond_estimate(p0, 1)
    worst = max(abs(value - 1) for value in estimates.values())
    passed = worst <= 2.0 ** -12
    ok = passed
    print(f"inv_corners: one_stream: largest distance of the estimate from 1 over {len(estimates)} diagonals "
          f"2^{np.log2(float(worst)):.2f}, limit 2^-12: {'pass' if passed else 'FAIL'}", flush=True)
    for limit in ONE_STREAM_LIMITS:
        flagged = 0
        matched = True
        for diag, value in estimates.items():
            flag = arith_inv.cond_flag({"diag": [diag] * 4, "off": [(0, 0)] * 6, "exp": 0}, 1, limit)
            flagged += flag
            matched = matched and flag == (value >= uf16_value(limit))
        if limit < 0x8000:
            passed = flagged == len(estimates)
        elif limit > 0x8000:
            passed = flagged == 0
        else:
            passed = 0 < flagged < len(estimates)
        passed = passed and matched
        ok = ok and passed
        print(f"inv_corners: one_stream: PIVOT_LIMIT 0x{limit:04X} ({uf16_value(limit):.6f}): {flagged} of "
              f"{len(estimates)} flagged, flags {'follow' if matched else 'do not follow'} the estimate: "
              f"{'pass' if passed else 'FAIL'}", flush=True)
    return ok


CASES = {"cond_equal_basis": cond_equal_basis, "singular_low_load": singular_low_load,
         "equal_columns_load": equal_columns_load, "chosen_channels": chosen_channels, "one_stream": one_stream}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=sorted(CASES), action="append")
    args = parser.parse_args()
    failed = [name for name in (args.case or sorted(CASES)) if not CASES[name]()]
    print("inv_corners: " + (f"failed {', '.join(failed)}" if failed else "every case passed"), flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
