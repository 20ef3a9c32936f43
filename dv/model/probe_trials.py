#!/usr/bin/env python3
# Probe runs under trial inversion arithmetic

import argparse
import math
import os
import sys
from fractions import Fraction

import numpy as np

import arith_inv
import arith_track
import arith_wgen
import gen_cases
import probe_llr
from channels import decode_noise
from fixed import rnd, sig

TWO = Fraction(2)
MODEL_INV4 = arith_inv.inv4
MODEL_WEIGHTS = arith_wgen.weights
MODEL_DETECT = arith_track.detect
HERM_KEYS = ((0, 0), (1, 1), (0, 1))


def cmul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def conj(a):
    return a[0], -a[1]


def cadd(*terms):
    return sum((t[0] for t in terms), Fraction(0)), sum((t[1] for t in terms), Fraction(0))


def block_values(blk, width=arith_inv.INV_W):
    out = {}
    for i in range(2):
        for j in range(2):
            re, im = blk.entry(i, j)
            out[i, j] = (Fraction(re) * TWO ** (blk.exp - width + 1), Fraction(im) * TWO ** (blk.exp - width + 1))
    return out


def as_integers(values):
    # Dyadic fractions as integers over one power of two
    k = max((v.denominator.bit_length() - 1 for v in values), default=0)
    return [int(v * TWO ** k) for v in values], -k


def norm_block(entries, width):
    """Floor a block to width-bit mantissas under one exponent, as norm() does. Return entries and exponent."""
    keys = list(entries)
    ints, k = as_integers([p for key in keys for p in entries[key]])
    if not any(ints):
        return dict(entries), None
    top = max(sig(v) for v in ints)
    shift = width - 1 - top
    mant = [v << shift if shift >= 0 else v >> -shift for v in ints]
    exp = k + top
    vals = [Fraction(m) * TWO ** (exp - width + 1) for m in mant]
    return {key: (vals[2 * n], vals[2 * n + 1]) for n, key in enumerate(keys)}, exp


def floor_to(value, exp, width):
    step = TWO ** (exp - width + 1)
    return Fraction(math.floor(value / step)) * step


def wide_back_half(blocks, det_floor, width, r_width):
    """R from the model's A^-1, X and E, with E^-1, Z and F at width bits and the R word at r_width bits."""
    w = arith_inv.INV_W
    a, b, d = blocks["a"], blocks["b"], blocks["d"]
    an = arith_inv.herm_input([a["h11"], a["h22"], a["h12"][0], a["h12"][1]], a["exp"], w)
    bn = arith_inv.general_input([p for entry in b["k"] for p in entry], b["exp"], w)
    dn = arith_inv.herm_input([d["h11"], d["h22"], d["h12"][0], d["h12"][1]], d["exp"], w)
    parts = arith_inv.block_inverse(an, bn, dn, det_floor, w)
    x = block_values(parts["x"])
    ai = block_values(parts["ai"])
    ai_exp = None if parts["ai"].zero else parts["ai"].exp
    _, rc, sr, _, _, _ = arith_inv.inv2(parts["e"], det_floor, w)
    adj = block_values(arith_inv.adjugate(parts["e"]))
    recip = Fraction(rc) * TWO ** (sr - w + 1)

    # Round E^-1 = adj(E) / det(E)
    ei, ei_exp = norm_block({key: (adj[key][0] * recip, adj[key][1] * recip) for key in HERM_KEYS}, width)
    ei[1, 0] = conj(ei[0, 1])

    # Round Z = -X^H adj(E), then its scale by 1 / det(E)
    kg = {}
    for i in range(2):
        for j in range(2):
            acc = cadd(*[cmul(conj(x[m, i]), adj[m, j]) for m in range(2)])
            kg[i, j] = (-acc[0], -acc[1])
    kg, _ = norm_block(kg, width)
    z, z_exp = norm_block({key: (v[0] * recip, v[1] * recip) for key, v in kg.items()}, width)

    # Round F = A^-1 - Z X, aligned like sub()
    hp = {}
    for i, j in HERM_KEYS:
        acc = cadd(*[cmul(z[i, m], x[m, j]) for m in range(2)])
        hp[i, j] = (acc[0], Fraction(0)) if i == j else acc
    hp, hp_exp = norm_block(hp, width)
    live = [e for e in (ai_exp, hp_exp) if e is not None]
    em = max(live) if live else 0
    diff = {}
    for key in HERM_KEYS:
        pa = [floor_to(p, em, 2 * width) for p in ai[key]]
        qa = [floor_to(q, em, 2 * width) for q in hp[key]]
        diff[key] = (pa[0] - qa[0], pa[1] - qa[1])
    f, f_exp = norm_block(diff, width)
    f[1, 0] = conj(f[0, 1])

    # Place R under the largest block exponent, upper triangle rounded and the lower one its conjugate
    e_r = max((e for e in (f_exp, z_exp, ei_exp) if e is not None), default=0)
    r = [[None] * 4 for _ in range(4)]
    for i in range(2):
        for j in range(2):
            r[i][j] = f[i, j]
            r[i][2 + j] = z[i, j]
            r[2 + i][2 + j] = ei[i, j]
    for k in range(4):
        for l in range(k, 4):
            r[k][l] = tuple(floor_to(p, e_r, r_width) for p in r[k][l])
        for l in range(k):
            r[k][l] = conj(r[l][k])
    return r


def wide_weights(r, word, hn, tone_exp, nstreams, num_chains):
    # Form G = 2^-e_t R Hn^H exactly and round it as lgm_wgen does
    rows = []
    for k in range(4):
        for chain in range(8):
            acc = (Fraction(0), Fraction(0))
            if k < nstreams and chain < num_chains:
                terms = [cmul(r[k][l], (Fraction(hn[chain][l][0]), -Fraction(hn[chain][l][1])))
                         for l in range(nstreams)]
                acc = cadd(*terms)
            rows += [acc[0] * TWO ** (-15 - tone_exp), acc[1] * TWO ** (-15 - tone_exp)]
    ints, base = as_integers(rows)
    if not any(ints):
        return
    shift = max(sig(v) for v in ints) - 14

    def mantissa(value, shift):
        if shift <= 0:
            return value << -shift
        rounded = min(rnd(value, shift), 8191)
        if rounded == -4096 and value < -(4096 << shift):
            rounded = -4097
        return rounded

    # Give each stream its own row shift, and move its gain code with it
    top = max(sig(v) for v in ints)
    mant = []
    for k in range(4):
        row = ints[16 * k:16 * k + 16]
        delta = min(top - (max(sig(v) for v in row) if any(row) else 0), arith_wgen.ROW_SHIFT_MAX)
        if k < nstreams:
            word.gain[k] += (delta - word.row_shift[k]) << arith_wgen.GAIN_SHIFT
        word.row_shift[k] = delta
        mant += [mantissa(v, shift - delta) for v in row]
    word.w = [[(mant[16 * k + 2 * c], mant[16 * k + 2 * c + 1]) for c in range(8)] for k in range(4)]
    word.exponent = max(-128, min(127, base + shift + 13))


def install_wide(width, r_width):
    def inv4(blocks, nstreams, det_floor, pivot_limit):
        inv = MODEL_INV4(blocks, nstreams, det_floor, pivot_limit)
        if not inv.invalid and nstreams > 0:
            inv.trial_r = wide_back_half(blocks, det_floor, width, r_width)
        return inv

    # Keep the SINR and gain of the 24-bit diagonal, which are already within 0.05 dB
    def weights(inv, hn, tone_exp, s_used, nstreams, num_chains, sinr_min, sinr_max):
        word = MODEL_WEIGHTS(inv, hn, tone_exp, s_used, nstreams, num_chains, sinr_min, sinr_max)
        if getattr(inv, "trial_r", None) is not None and not inv.invalid and nstreams > 0:
            wide_weights(inv.trial_r, word, hn, tone_exp, nstreams, num_chains)
        return word

    arith_inv.inv4 = inv4
    arith_wgen.weights = weights


def install_cancel(bits):
    def cancelled(e_blk, d_blk):
        shift = e_blk.exp - d_blk.exp + bits
        flags = []
        for e_mant, d_mant in zip(e_blk.parts[:2], d_blk.parts[:2]):
            below = e_mant << shift < d_mant if shift >= 0 else e_mant < d_mant << -shift
            flags.append(d_mant > 0 and below)
        return flags

    arith_inv.cancelled = cancelled


def install_shape():
    """Add (1 - rho) / rho times the bank's receive SNR to the noise rise of the model's derate, in float."""
    def detect(reference, fresh, ref_noise, new_noise, bank_active, cfg, ok):
        verdict = MODEL_DETECT(reference, fresh, ref_noise, new_noise, bank_active, cfg, ok)
        if verdict.trip:
            return verdict
        a = np.array([complex(*entry) for tone in reference for row in tone for entry in row])
        b = np.array([complex(*entry) for tone in fresh for row in tone for entry in row])
        e_ref, e_new = np.sum(np.abs(a) ** 2), np.sum(np.abs(b) ** 2)
        rho = abs(np.vdot(a, b)) ** 2 / (e_ref * e_new)
        chains = [r for r in range(8) if bank_active[r]]
        n_ref = np.array([decode_noise(*ref_noise[r]) for r in chains])
        snr_bank = e_ref / (2.0 ** 30 * len(reference) * len(chains) * np.min(n_ref))
        loss = 256 / max(verdict.derate, 1) + max(0.0, 1 / rho - 1) * snr_bank
        verdict.derate = min(verdict.derate, int(np.floor(256 / max(1.0, loss))))
        return verdict

    arith_track.detect = detect


def main():
    parser = argparse.ArgumentParser(description="Regenerate probe cases under trial arithmetic and check their LLRs")
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_trials"),
                        help="folder for the trial cases")
    parser.add_argument("--cancel-bits", type=int, default=arith_inv.CANCEL_BITS,
                        help="cancelled-pivot threshold 2^-bits of E")
    parser.add_argument("--width", type=int, default=24, help="mantissa width of E^-1, Z and F")
    parser.add_argument("--r-width", type=int, default=0, help="mantissa width of the R word (default --width)")
    parser.add_argument("--shape-derate", action="store_true",
                        help="derate reuse packets for the part of their channel outside the bank's too")
    parser.add_argument("cases", nargs="*", default=["probe_sat_equal_columns_8x4", "probe_singular_derate_max_8x4"])
    args = parser.parse_args()

    # Swap in the trial steps, which the defaults leave out
    if args.cancel_bits != arith_inv.CANCEL_BITS:
        install_cancel(args.cancel_bits)
    r_width = args.r_width or args.width
    if args.width != 24 or r_width != 24:
        install_wide(args.width, r_width)
    if args.shape_derate:
        install_shape()
    print(f"trial: cancelled below 2^-{args.cancel_bits} of D, E^-1, Z and F at {args.width} bits, "
          f"R word at {r_width} bits{', shape derate' if args.shape_derate else ''}", flush=True)

    failed = 0
    for case in gen_cases.soft_bit_probe_cases():
        if case.name not in args.cases:
            continue
        case.emit(args.out)
        folder = os.path.join(args.out, case.name)
        _, tallies = probe_llr.check(folder, folder)
        over = sum(t.over for t in tallies.values())
        lanes = sum(t.lanes for t in tallies.values())
        failed += over > 0
        print(f"trial: {case.name} {'FAIL' if over else 'PASS'}, {over} of {lanes} LLRs over the float bound",
              flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
