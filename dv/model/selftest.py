#!/usr/bin/env python3
# Model primitive checks

import sys
from fractions import Fraction

import numpy as np

import arith_back
import arith_front
import arith_inv
import arith_track
import arith_wgen
import lgm_model
from channels import COLLINEAR_FULL_SCALE, decode_noise, encode_noise
from fixed import bf_shift, rnd, sig

CONSTELLATION_TABLE = {
    1: (4096, 32768, 0), 2: (5793, 32768, 1), 3: (10033, 43691, 3), 4: (12953, 52429, 4),
    5: (20886, 40330, 5), 6: (26545, 49932, 6), 7: (42171, 39569, 7), 8: (53405, 49345, 8),
    9: (84540, 39383, 9), 10: (106968, 49200, 10), 11: (169180, 39337, 11), 12: (214014, 49164, 12),
}


def check(name, condition):
    print(f"selftest: {name}: {'pass' if condition else 'FAIL'}", flush=True)
    return bool(condition)


def residual_rho(reference, fresh, noise, active):
    """rho = R / (S_a N_c n_min) of a detector job from its exact sums."""
    c_re, c_im, e_ref, e_new = arith_track.job_sums(reference, fresh)
    _, samples = arith_track.cell_sums(reference, fresh)
    n_min = min(m * 2.0 ** (22 - 2 * e) for (m, e), on in zip(noise, active) if on)
    return (e_new - (c_re * c_re + c_im * c_im) / e_ref) / (samples * sum(active) * n_min)


def main():
    results = []

    # Rounding and widths
    results.append(check("round half up", rnd(5, 1) == 3 and rnd(-5, 1) == -2 and rnd(7, 0) == 7))
    results.append(check("two's-complement width", sig(0) == 1 and sig(-1) == 1 and sig(127) == 8 and sig(-128) == 8))
    results.append(check("block-floating shift", bf_shift([0x1000, -3], 16) == 1 and bf_shift([0x4000], 16) == -1
                         and bf_shift([0, 0], 16) == 0))

    # Reciprocal error against the bounds of the shared helpers
    from arith_common import lgm_recip
    worst = max(abs(lgm_recip(x, 16, 16, 10) / 2 ** 15 * x / 2 ** 16 - 1) for x in range(1 << 15, 1 << 16))
    results.append(check(f"16-bit reciprocal error {worst:.2e}", worst < 3.15e-5))
    results.append(check("reciprocal clamp at one half", lgm_recip(1 << 15, 16, 16, 10) == (1 << 16) - 1))

    # Constellation constants
    results.append(check("constellation constants", all(arith_back.constellation(n) == CONSTELLATION_TABLE[n]
                                                         for n in range(1, 13))))

    # Whitening scales
    white = arith_front.whitening([(64, 4), (64, 3)] + [(0, 0)] * 6, [True, True] + [False] * 6, (1, 15))
    results.append(check("whitening scale", white.scale[:3] == [32768, 16384, 0] and white.s_ref == 64 << 22))

    # Noise code round trip
    results.append(check("noise encoding", all(abs(decode_noise(*encode_noise(v)) / v - 1) < 2 ** -6
                                               for v in (1e-2, 3e-5, 7e-9))))

    # Block inverse against float64
    rng = np.random.default_rng(7)
    worst = 0.0
    for _ in range(20):
        h = (rng.standard_normal((8, 4)) + 1j * rng.standard_normal((8, 4))) * 0.1
        hq = [[(int(h[r, s].real * 32768), int(h[r, s].imag * 32768)) for s in range(4)] for r in range(8)]
        hn, tone_exp = arith_front.normalize_tone(hq, 4)
        blocks, s_used = arith_front.gram_tone(hn, tone_exp, 4, 1 << 24, 1024, [])
        result = arith_inv.inv4(blocks, 4, 0x2000, 0xB400)
        hn_f = np.array([[complex(*hn[r][s]) for s in range(4)] for r in range(8)]) / 32768
        expect = np.linalg.inv(hn_f.conj().T @ hn_f + s_used / 2.0 ** 30 * np.eye(4))
        scale = 2.0 ** (result.exponent - 23)
        got = np.diag([d * scale for d in result.diag]).astype(complex)
        for (row, col), (re, im) in zip(((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)), result.off):
            got[row, col] = complex(re, im) * scale
            got[col, row] = complex(re, -im) * scale
        worst = max(worst, np.abs(got - expect).max() / np.abs(expect).max())
    results.append(check(f"block inverse within 2^-16 ({worst:.1e})", worst < 2.0 ** -16))

    # Cancelled entries of E against the exact value compare and its 22-bit form
    draw = np.random.default_rng(18)
    bits = arith_inv.CANCEL_BITS
    agree = True
    for _ in range(20000):
        e_mant, d_mant = (int(v) for v in draw.integers(-(1 << 22), 1 << 22, 2))
        e_exp, d_exp = (int(v) for v in draw.integers(-40, 40, 2))
        if draw.random() < 0.1:
            d_exp = e_exp + bits
            e_mant = d_mant
        e_blk = arith_inv.Block([e_mant, 1, 0, 0], e_exp, False, True)
        d_blk = arith_inv.Block([d_mant, 1, 0, 0], d_exp, False, True)
        exact = d_mant > 0 and Fraction(e_mant) * Fraction(2) ** e_exp < Fraction(d_mant, 1 << bits) * Fraction(2) ** d_exp
        shift = e_exp - d_exp + bits
        if e_mant > 0 and d_mant > 0:
            short = e_mant <= (d_mant - 1) >> shift if shift >= 0 else e_mant >> -shift < d_mant
        else:
            short = d_mant > 0
        agree = agree and arith_inv.cancelled(e_blk, d_blk)[0] == exact == short
    results.append(check(f"cancelled pivot of E at 2^-{bits} of D", agree))

    # Weight word against the float weights of the same tone, each stream under its own row shift
    word = arith_wgen.weights(result, hn, tone_exp, s_used, 4, 8, 0x200, 0xC80)
    got_w = np.array([[complex(*word.w[k][r]) for r in range(8)] for k in range(4)])
    got_w *= 2.0 ** (word.exponent - 13 - np.array(word.row_shift))[:, None]
    want_w = np.linalg.inv(hn_f.conj().T @ hn_f + s_used / 2.0 ** 30 * np.eye(4)) @ hn_f.conj().T * 2.0 ** -tone_exp
    error = (np.abs(got_w - want_w).max(axis=1) / np.abs(want_w).max(axis=1)).max()
    results.append(check(f"weights of every stream within 2^-12 ({error:.1e})", error < 2.0 ** -12))

    # Row shifts beside a near-collinear pair, and the bit rule kept in every stream
    hq = [list(row) for row in COLLINEAR_FULL_SCALE]
    white = arith_front.whitening([(185, 6)] * 8, [True] * 8, (0, 0))
    hn_c, tone_exp_c = arith_front.normalize_tone(hq, 4)
    blocks, s_used_c = arith_front.gram_tone(hn_c, tone_exp_c, 4, white.s_ref, 1024, [])
    inv_c = arith_inv.inv4(blocks, 4, 0x2000, 0xB400)
    word_c = arith_wgen.weights(inv_c, hn_c, tone_exp_c, s_used_c, 4, 8, 0x200, 0xC80)
    tops = [max(max(abs(re), abs(im)) for re, im in row) for row in word_c.w]
    plain = [arith_wgen.stream_codes(inv_c.diag[k], *arith_wgen.ufloat24(s_used_c), inv_c.exponent, [])[1]
             for k in range(4)]
    results.append(check(f"row shifts {word_c.row_shift} of a near-collinear tone keep 14 bits in every stream "
                         f"({min(tops)} to {max(tops)})",
                         word_c.row_shift[1] > 0 and word_c.row_shift[3] > 0 and min(word_c.row_shift) == 0
                         and all(4096 <= top <= 8192 for top in tops)))
    results.append(check("gain fields carry the row shift beside the c code",
                         all(word_c.gain[k] == (word_c.row_shift[k] << arith_wgen.GAIN_SHIFT) + plain[k] for k in range(4))))

    # Equalizer scaling of the tone exponent and gain at once, against the float weights and gain
    hn_cf = np.array([[complex(*hn_c[r][s]) for s in range(4)] for r in range(8)]) / 32768
    gram_c = hn_cf.conj().T @ hn_cf + s_used_c / 2.0 ** 30 * np.eye(4)
    want_c = np.linalg.inv(gram_c) @ hn_cf.conj().T * 2.0 ** -tone_exp_c
    samples = [tuple(int(v) for v in rng.integers(-20000, 20000, 2)) for _ in range(8)]
    y = np.array([complex(*sample) for sample in samples]) / 32768
    x_hat = arith_back.equalize(samples, (32767, 0), (16384, 0), [32768] * 8, [True] * 8, word_c.w,
                                word_c.exponent, word_c.gain, [])
    worst = 0.0
    for k in range(4):
        unshifted = 1 + arith_wgen.c_value(word_c.gain[k] & 0xFFF)
        want = (want_c[k] @ y) * unshifted * 32767 / 32768 * 4096
        seen = complex(*x_hat[k])
        worst = max(worst, abs(seen - want) / (1 + abs(want) * 2.0 ** -12))
    results.append(check(f"equalized symbols of a near-collinear tone within 1 LSB and 2^-12 ({worst:.2f})",
                         worst <= 1.0))

    # Gain 1 + c against 1 / (1 - MSE) over MSEs from 2^-30 to 0.97
    worst_gain = 0.0
    gain_ok = True
    for _ in range(4000):
        diag = int(rng.integers(1 << 20, 1 << 24))
        load_mant = int(rng.integers(1 << 23, 1 << 24))
        mse = 2.0 ** rng.uniform(-30, np.log2(0.97))
        e_r = int(np.floor(np.log2(mse / (diag * load_mant * 2.0 ** -46))))
        mse = diag * load_mant * 2.0 ** (e_r - 46)
        _, code = arith_wgen.stream_codes(diag, load_mant, 0, e_r, [])
        c = mse / (1 - mse)
        held = 1 + arith_wgen.c_value(code)
        error = (1 / (1 - mse) - held) * (1 - mse)
        worst_gain = max(worst_gain, error / (c * 2.0 ** -6 + 2.0 ** -16))
        gain_ok = gain_ok and -2.0 ** -16 <= error < c * 2.0 ** -6 + 2.0 ** -16
    results.append(check(f"gain 1 + c below 1 / (1 - MSE) by less than 2^-6 / SINR + 2^-16 ({worst_gain:.2f} of it)",
                         gain_ok))

    # Detector on a rotated copy of the reference
    reference = [[[(int(v.real), int(v.imag)) for v in row] for row in (h * 2 ** 15)] for _ in range(4)]
    turned = [[[(int(v.real), int(v.imag)) for v in row] for row in (h * 2 ** 15 * 1j)] for _ in range(4)]
    noise = [(64, 4)] * 8
    cfg = {"corr_thresh": 0xE666, "gain_min": 0x800, "gain_max": 0x2000, "snr_window": 0x2000}
    verdict = arith_track.detect(reference, turned, noise, noise, [True] * 8, cfg, True)
    results.append(check(f"detector correction of a quarter turn {verdict.corr}",
                         not verdict.trip and abs(verdict.corr[0]) <= 2 and abs(verdict.corr[1] + 16384) <= 2))
    verdict = arith_track.detect(reference, turned, noise, [(64, 2)] * 8, [True] * 8, cfg, True)
    results.append(check("detector trips on a 12 dB noise rise", verdict.trip))

    # Detector derate on a gain step, and at its edges
    verdict = arith_track.detect(reference, turned, noise, noise, [True] * 8, cfg, True)
    results.append(check(f"derate within one step of one without a gain or noise step ({verdict.derate})",
                         verdict.derate >= 255))
    drop = [[[(int(v.real), int(v.imag)) for v in row] for row in (h * 2 ** 15 * 0.72)] for _ in range(4)]
    verdict = arith_track.detect(reference, drop, noise, noise, [True] * 8, cfg, True)
    results.append(check(f"derate of a gain step of 0.72 with its rounding in bin 0 ({verdict.derate})",
                         verdict.derate in (132 * 252 // 256, 133 * 252 // 256)))
    verdict = arith_track.detect(reference, turned, noise, [(64, 4)] * 7 + [(120, 4)], [True] * 8, cfg, True)
    results.append(check(f"derate of the chain with the largest noise rise ({verdict.derate})",
                         verdict.derate == 256 * 64 // 120))
    zero = arith_track.Float(True, 0, 0)
    one = arith_track.to_float(1, 0)
    results.append(check("derate edges at t and u zero", arith_track.chain_derate(one, zero) == 256
                         and arith_track.chain_derate(zero, zero) == 256 and arith_track.chain_derate(zero, one) == 0))
    agree = True
    for _ in range(2000):
        u = arith_track.to_float(int(rng.integers(1, 1 << 40)), int(rng.integers(-60, 0)))
        t = arith_track.to_float(int(rng.integers(1, 1 << 40)), int(rng.integers(-60, 0)))
        exact = 256 * u.mant * 2.0 ** u.exp / (t.mant * 2.0 ** t.exp)
        got = arith_track.chain_derate(u, t)
        agree = agree and (got == 256 if exact >= 257 else 0 <= exact - got < 1 + exact * 2.0 ** -15)
    results.append(check("derate against 256 u / t", agree))
    agree = True
    for _ in range(2000):
        u = arith_track.to_float(1 << 17 | int(rng.integers(0, 1 << 17)), int(rng.integers(-80, 0)))
        t = arith_track.to_float(1 << 17 | int(rng.integers(0, 1 << 17)), u.exp + int(rng.integers(-12, 12)))
        shift = t.exp - u.exp + 27
        product = u.mant * lgm_recip(t.mant, 18, 18, 10)
        agree = agree and arith_track.chain_derate(u, t) == min(256, product >> shift if shift >= 0 else 256)
    results.append(check("derate equals its single-shift form", agree))

    # Residual test on a step of one stream, on the quarter turn and without noise
    column = [[[(int(v.real), int(v.imag)) for v in row] for row in (h * 2 ** 15 * [1, 1, 1, 0.72])]
              for _ in range(4)]
    quieter = [(64, 6)] * 8
    rho = residual_rho(reference, column, quieter, [True] * 8)
    verdict = arith_track.detect(reference, column, quieter, quieter, [True] * 8, cfg, True)
    results.append(check(f"residual trips on a step of one stream to 0.72 at rho {rho:.1f}", rho > 1 and verdict.trip))

    # Residual derate of independent errors in the new estimates, which the cell test passes; the
    # errors also move |alpha|^2 slightly, so the noise derate d_n may sit a little below 256
    spread = [[[(re + int(rng.integers(-500, 501)), im + int(rng.integers(-500, 501))) for re, im in row]
               for row in tone] for tone in reference]
    rho = residual_rho(reference, spread, noise, [True] * 8)
    step = next(j for j in range(len(arith_track.RESIDUAL_DERATE)) if rho <= 2.0 ** (j - 6))
    verdict = arith_track.detect(reference, spread, noise, noise, [True] * 8, cfg, True)
    want = {d_n * arith_track.RESIDUAL_DERATE[step] // 256 for d_n in range(240, 257)}
    results.append(check(f"residual derate of estimation errors at rho {rho:.2f} in bin {step} ({verdict.derate})",
                         not verdict.trip and verdict.derate in want))

    # Cell test on a step of one stream that the residual test passes
    column = [[[(int(v.real), int(v.imag)) for v in row] for row in (h * 2 ** 15 * [1, 1, 1, 0.9])]
              for _ in range(4)]
    middle = [(64, 5)] * 8
    rho = residual_rho(reference, column, middle, [True] * 8)
    verdict = arith_track.detect(reference, column, middle, middle, [True] * 8, cfg, True)
    results.append(check(f"cell test trips a step of one stream to 0.9 at rho {rho:.2f}", rho < 2 and verdict.trip))
    blank = [[[(0, 0)] * 4 for _ in range(8)]] + reference[1:]
    _, samples = arith_track.cell_sums(blank, blank)
    results.append(check("samples without an estimate are not counted", samples == len(reference) - 1))

    quiet = [(0, 0)] * 8
    verdict = arith_track.detect(reference, reference, quiet, quiet, [True] * 8, cfg, True)
    results.append(check("residual passes an unchanged channel without noise", not verdict.trip))
    verdict = arith_track.detect(reference, turned, quiet, quiet, [True] * 8, cfg, True)
    results.append(check("residual passes an exact quarter turn without noise", not verdict.trip))
    nudged = [[list(row) for row in tone] for tone in reference]
    nudged[0][0][0] = (nudged[0][0][0][0] + 1, nudged[0][0][0][1])
    verdict = arith_track.detect(reference, nudged, quiet, quiet, [True] * 8, cfg, True)
    results.append(check("residual trips on a one-LSB change without noise", verdict.trip))
    verdict = arith_track.detect(reference, nudged, noise, noise, [True] * 8, cfg, True)
    results.append(check("residual passes a one-LSB change against the noise", not verdict.trip))

    # Residual trip and bins against R = E_new - |C|^2 / E_ref and S N_c n_min
    checked = 0
    agree = True
    bins = set()
    for _ in range(3000):
        e_ref = int(2.0 ** rng.uniform(20, 44))
        e_new = int(e_ref * np.exp(rng.uniform(-1.5, 1.5)))
        samples = int(rng.choice([64, 16, 5]))
        active = [bool(rng.integers(0, 2)) for _ in range(8)]

        # Place the noise up to 48 dB below the mean entry of the sums
        level = e_ref / samples / 8 / 2.0 ** rng.uniform(0, 16)
        base = int(np.clip((29 - np.log2(level)) // 2, 0, 15))
        codes = [(int(rng.integers(0, 256)), min(15, base + int(rng.integers(0, 2)))) for _ in range(8)]
        noises = [m * 2.0 ** (22 - 2 * e) for (m, e), on in zip(codes, active) if on]
        unit = samples * len(noises) * min(noises, default=0) * e_ref

        # Draw rho over every bin, or the share of |C|^2 when there is no noise
        if unit and rng.random() < 0.9:
            share = 1 - min(1.0, 2.0 ** rng.uniform(-9, 3) * unit / (e_ref * e_new))
        else:
            share = 1 - 10 ** rng.uniform(-9, -1)
        angle = rng.uniform(-np.pi, np.pi)
        size = np.sqrt(share * e_ref * e_new)
        c_re, c_im = int(size * np.cos(angle)), int(size * np.sin(angle))
        exact = e_ref * e_new - c_re * c_re - c_im * c_im
        edges = [unit * 2.0 ** (j - 6) for j in range(len(arith_track.RESIDUAL_DERATE))]
        cut = max(0, max(e_ref.bit_length(), e_new.bit_length()) - arith_track.RESIDUAL_BITS)
        if any(abs(exact - edge) <= edge * 2.0 ** -14 + 2.0 ** (2 * cut + 31) for edge in [0.0] + edges):
            continue
        checked += 1
        step = next((j for j, edge in enumerate(edges) if exact <= edge), len(edges))
        bins.add(step)
        want = (True, 256) if step == len(edges) else (False, arith_track.RESIDUAL_DERATE[step])
        limit = arith_track.noise_limit(arith_track.to_float(e_ref, 0), samples, codes, active)
        got = arith_track.residual_test(c_re, c_im, e_ref, e_new, limit)
        agree = agree and got == want
    results.append(check(f"residual trip and bins against the exact rho ({checked} of 3000 away from an edge)",
                         agree and checked > 1000 and bins == set(range(len(edges) + 1))))

    # Cell test against E_ref,c |alpha_c - alpha|^2 and S_a N_c n_min / 32
    checked = 0
    agree = True
    outcomes = set()
    keys = [(s, band) for s in range(4) for band in range(4)]
    for _ in range(2000):
        alpha = complex(*rng.uniform(-1, 1, 2))
        spread = 10 ** rng.uniform(-2.5, -0.5)
        size = rng.uniform(10, 33)
        cells = {}
        for key in keys:
            cell_ref = int(2.0 ** (size + rng.uniform(0, 3)))
            gain = alpha * (1 + spread * complex(*rng.standard_normal(2)))
            cells[key] = [int(gain.real * cell_ref), int(gain.imag * cell_ref), cell_ref]
        c_re = sum(cell[0] for cell in cells.values())
        c_im = sum(cell[1] for cell in cells.values())
        e_ref = sum(cell[2] for cell in cells.values())
        parts = [(g_re * e_ref - c_re * g_ref) ** 2 + (g_im * e_ref - c_im * g_ref) ** 2
                 for g_re, g_im, g_ref in cells.values()]

        # Place the noise so that about half the jobs trip
        samples = int(rng.choice([64, 16, 5]))
        active = [bool(rng.integers(0, 2)) for _ in range(8)]
        typical = np.median([p / (cell[2] * e_ref ** 2) for p, cell in zip(parts, cells.values())])
        target = typical * 2 ** 13 / (samples * max(1, sum(active))) * 2.0 ** rng.uniform(-6, 6)
        base = int(np.clip(np.round((30 + np.log2(192) - np.log2(target)) / 2), 0, 15))
        codes = [(int(rng.integers(128, 256)), max(0, base - int(rng.integers(0, 2)))) for _ in range(8)]
        terms = [m << (30 - 2 * e) for (m, e), on in zip(codes, active) if on]
        if not terms:
            continue
        bounds = [cell[2] * e_ref ** 2 * samples * len(terms) * min(terms) / 2.0 ** 13 for cell in cells.values()]

        # Skip a job with a cell within the cut and float truncations of its limit
        widths = [e_ref.bit_length(), arith_track.signed_bits(c_re), arith_track.signed_bits(c_im)]
        widths += [arith_track.signed_bits(value) for cell in cells.values() for value in cell[:2]]
        slip = 2.0 ** (2 * max(0, max(widths) - 17) + 20)
        if any(abs(np.sqrt(float(p)) - np.sqrt(b)) <= np.sqrt(max(float(p), b)) * 2.0 ** -12 + slip
               for p, b in zip(parts, bounds)):
            continue
        checked += 1
        want = any(p > b for p, b in zip(parts, bounds))
        outcomes.add(want)
        whole = arith_track.to_float(e_ref, 0)
        limit = arith_track.noise_limit(whole, samples, codes, active)
        agree = agree and arith_track.cell_test(cells, c_re, c_im, e_ref, whole, limit) == want
    results.append(check(f"cell test against the exact cell parts ({checked} of 2000 away from the limit)",
                         agree and checked > 600 and outcomes == {False, True}))

    # Detector tap of a one-stream RU, with other values in the columns it does not use
    model = lgm_model.Model(lgm_model.Config())
    model.apb_write(lgm_model.REG_RU_BASE, lgm_model.ru_entry_word(0, 16, 1, 4))
    column = (rng.standard_normal((16, 8)) + 1j * rng.standard_normal((16, 8))) * 0.1
    descs, chest = [], []
    for tag in (1, 2):
        descs.append(lgm_model.pack_desc(16, 0xFF, [(64, 6)] * 8, policy=1, nw_code=3, tag=tag))
        for tone in range(16):
            other = rng.integers(-16, 17, (8, 3, 2))
            h = [[(int(column[tone, r].real * 32768), int(column[tone, r].imag * 32768))]
                 + [(int(re), int(im)) for re, im in other[r]] for r in range(8)]
            chest.append((tone | (tag << 12), int(tone == 15), lgm_model.pack_chest(h)))
    model.run(descs, chest, [])
    tapped = model.packets[1].bank.reference
    results.append(check("tap zeroes the columns outside the RU, and the reuse packet passes with d of 255 or 256",
                         all(entry == (0, 0) for tone in tapped for row in tone for entry in row[1:])
                         and not model.packets[1].trip and model.packets[1].derate >= 255))

    # SINR code derate at its edges and against the float value
    derate = arith_back.derate_sinr
    results.append(check("SINR derate of one or of a zero code leaves it", derate(0x9AB, 256) == 0x9AB
                         and derate(0x05F, 100) == 0x05F and derate(0x000, 0) == 0))
    results.append(check("SINR derate to zero", derate(0x9AB, 0) == 0 and derate((1 << 7) | 0x7F, 128) == 0
                         and derate((2 << 7) | 0x00, 128) == (1 << 7)))
    agree = all(derate((e << 7) | f, d) == 0 if e + (((128 + f) * d).bit_length()) - 16 <= 0 else
                0 <= arith_wgen.ufloat12_value((e << 7) | f) * d / 256
                - arith_wgen.ufloat12_value(derate((e << 7) | f, d))
                < arith_wgen.ufloat12_value(derate((e << 7) | f, d)) / 128
                for e in range(1, 32) for f in range(0, 128, 7) for d in range(1, 256, 5))
    results.append(check("SINR derate truncates to one step of the code", agree))

    # Detector job completeness decided by the samples alone
    _, complete = arith_track.collect(range(127), 130, False)
    _, short = arith_track.collect(range(126), 130, False)
    results.append(check("job closed after its last sample is complete", complete and not short))

    # Ill-conditioned flag on a rank-one channel
    column = (rng.standard_normal(8) + 1j * rng.standard_normal(8)) * 0.1
    hq = [[(int(column[r].real * 32768), int(column[r].imag * 32768))] * 2 + [(0, 0)] * 2 for r in range(8)]
    hn, tone_exp = arith_front.normalize_tone(hq, 2)
    blocks, _ = arith_front.gram_tone(hn, tone_exp, 2, 1 << 24, 1024, [])
    results.append(check("rank-one channel flagged", arith_inv.inv4(blocks, 2, 0x2000, 0xB400).ill_cond))

    # Condition estimate against the float trace product of the same blocks
    agree = True
    for index in range(40):
        streams = 1 + index % 4
        h = (rng.standard_normal((8, 4)) + 1j * rng.standard_normal((8, 4))) * 0.1
        h[:, 0] += h[:, 1] * (0.9 + 0.01 * index)
        hq = [[(int(h[r, s].real * 32768), int(h[r, s].imag * 32768)) for s in range(4)] for r in range(8)]
        hn, tone_exp = arith_front.normalize_tone(hq, streams)
        blocks, _ = arith_front.gram_tone(hn, tone_exp, streams, 1 << 24, 1024, [])
        p0 = blocks["p0"]
        diag, off = p0["diag"], p0["off"]
        parts = arith_inv.block_inverse(
            arith_inv.herm_input([diag[0], diag[1], off[0][0], off[0][1]], 0, 16),
            arith_inv.general_input([v for pair in off[1:5] for v in pair], 0, 16),
            arith_inv.herm_input([diag[2], diag[3], off[5][0], off[5][1]], 0, 16), 0, 16)
        f0, s0i = parts["f"], parts["ei"]
        inverse = [f0.parts[0] * 2.0 ** f0.exp, f0.parts[1] * 2.0 ** f0.exp,
                   s0i.parts[0] * 2.0 ** s0i.exp, s0i.parts[1] * 2.0 ** s0i.exp]
        product = sum(diag[:streams]) * sum(inverse[:streams]) / 2.0 ** 30

        # Flag at one step below the product and clear at one step above
        code = (int(np.floor(np.log2(product))) + 32) << 10
        code |= int((product / 2.0 ** (int(np.floor(np.log2(product)))) - 1) * 1024)
        agree = agree and arith_inv.cond_flag(p0, streams, code - 1) and not arith_inv.cond_flag(p0, streams, code + 2)
    results.append(check("condition estimate is the trace product of P0 and its inverse", agree))

    # Demapper signs and erasure
    lanes = arith_back.demap([(4096, 0)] * 4, [(22 << 7)] * 4, 0, 1, 1, 64, 256)
    results.append(check("BPSK label 1 on the positive point", lanes[0][0] < 0 and lanes[1][0] == 0))
    lanes = arith_back.demap([(4096, 0)] * 4, [(22 << 7)] * 4, 5, 1, 1, 64, 256)
    results.append(check("erased tone has zero LLRs", all(v == 0 for row in lanes for v in row)))

    # LLR scale of ill-conditioned tones held at the ceiling, others unchanged
    agree = True
    for e in range(1, 32):
        for f in range(0, 128, 9):
            for d in (1, 64, 200, 255):
                for scale in (1, 64, 256, 4096, 65535):
                    for bits in (1, 4, 12):
                        code = (e << 7) | f
                        _, a2_mant, a2_shift = arith_back.CONSTELLATION[bits]
                        plain = arith_back.llr_scale(code, d, scale, bits)
                        held = arith_back.llr_scale(code, d, scale, bits, True)
                        value = (128 + f) * d * scale * 2.0 ** (e - 34)
                        want = (a2_mant >> 4, 25 + a2_shift) if value >= 2 ** arith_back.LLR_CEILING_EXP else plain
                        agree = agree and held == want
    results.append(check("LLR scale of ill-conditioned tones limited to the ceiling", agree))

    # Reason priority
    merge = arith_back.reason_merge
    results.append(check("reason priority", merge(1, 0) == 1 and merge(1, 5) == 5 and merge(9, 3) == 3
                         and merge(0, 0) == 0))

    failed = results.count(False)
    print(f"selftest: {len(results) - failed} of {len(results)} passed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
