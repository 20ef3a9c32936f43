#!/usr/bin/env python3
# Preprocessing width sweep

import argparse
import itertools
import sys
import time

import numpy as np

import arith_front
import arith_inv
from fixed import uf16_value
from channels import SNR_POINTS, COND_BINS, channel_set, noise_for_snr, rng_for

# Sweep axes
PATH_WIDTHS = (18, 20, 24, 28)
SEED_BITS = (8, 10, 12)
WEIGHT_WIDTHS = (12, 14, 16)

# Fixed formats of the design
SAMPLE_W = 16
COND_WIDTHS = (16, 20, 24)
CHOSEN_COND_W = 20
LOAD_W = 24
SINR_MIN = 2.0 ** -10
SINR_MAX = (1 + 127 / 128) * 2.0 ** 20
LOAD_FLOOR = 2.0 ** -20
RATIO_LIMIT = 2.0 ** 9
PRODUCT_LIMIT = 2.0 ** 14
SPEC_LIMITS = (0xB000, 0xAC00, 0xA800)
ILL_DERATE = 64
LLR_SCALE = 512
LLR_BITS = (2, 6, 10)
LLR_VECTORS = 4

# Targets
SYMBOL_TARGET_DB = -40.0
SINR_TARGET_DB = 0.5


def block_exponent(values, axes):
    peak = np.maximum(np.abs(values.real), np.abs(values.imag)).max(axis=axes, keepdims=True)
    safe = np.where(peak > 0, peak, 1.0)
    return np.where(peak > 0, np.floor(np.log2(safe)) + 2, 0.0)


def quantize_block(values, width, axes, floor_only=False):
    # Round every entry onto the grid of a normalized block of the given width
    exponent = block_exponent(values, axes)
    step = 2.0 ** (exponent - (width - 1))
    limit = 2.0 ** (width - 1)
    offset = 0.0 if floor_only else 0.5
    real = np.clip(np.floor(values.real / step + offset), -limit, limit - 1)
    imag = np.clip(np.floor(values.imag / step + offset), -limit, limit - 1)
    return (real + 1j * imag) * step, exponent


def quantize_real(values, width):
    # Round a positive scalar to a normalized mantissa of the given width
    exponent = np.floor(np.log2(np.where(values > 0, values, 1.0))) + 1
    step = 2.0 ** (exponent - width)
    return np.floor(values / step + 0.5) * step


def quantize_ufloat12(values):
    # Round to the 12-bit SINR format, clamped to its range
    clipped = np.clip(values, SINR_MIN, SINR_MAX)
    exponent = np.floor(np.log2(clipped))
    step = 2.0 ** (exponent - 7)
    return np.minimum(np.floor(clipped / step + 0.5) * step, SINR_MAX)


def reciprocal(values, seed_bits, width):
    # Seed from a table on the normalized mantissa, then one Newton step
    exponent = np.floor(np.log2(values)) + 1
    mantissa = quantize_real(values * 2.0 ** -exponent, width)
    mantissa = np.minimum(mantissa, 1.0 - 2.0 ** -width)
    index = np.floor((mantissa - 0.5) * 2.0 ** (seed_bits + 1))
    centre = 0.5 + (index + 0.5) * 2.0 ** -(seed_bits + 1)
    seed_step = 2.0 ** -(seed_bits + 1)
    seed = np.floor((1.0 / centre) / seed_step + 0.5) * seed_step
    product = np.floor(mantissa * seed * 2.0 ** (width - 2) + 0.5) * 2.0 ** -(width - 2)
    result = np.floor(seed * (2.0 - product) * 2.0 ** (width - 2) + 0.5) * 2.0 ** -(width - 2)
    return result * 2.0 ** -exponent


def hermitian(block):
    # Keep the computed upper triangle and real diagonal, as the hardware does
    out = block.copy()
    out[:, 0, 0] = block[:, 0, 0].real
    out[:, 1, 1] = block[:, 1, 1].real
    out[:, 1, 0] = np.conj(block[:, 0, 1])
    return out


def adjugate(block):
    adj = np.empty_like(block)
    adj[:, 0, 0] = block[:, 1, 1]
    adj[:, 1, 1] = block[:, 0, 0]
    adj[:, 0, 1] = -block[:, 0, 1]
    adj[:, 1, 0] = -block[:, 1, 0]
    return adj


def invert2(block, seed_bits, width):
    """Return the inverse, the reciprocal of the determinant and the validity."""
    det = block[:, 0, 0].real * block[:, 1, 1].real - np.abs(block[:, 0, 1]) ** 2
    det_q, _ = quantize_block(det.astype(complex)[:, None], width, (1,))
    det_q = det_q[:, 0].real
    valid = det_q > 0
    recip = reciprocal(np.where(valid, det_q, 1.0), seed_bits, width)
    inverse, _ = quantize_block(recip[:, None, None] * adjugate(block), width, (1, 2))
    return inverse, recip, valid


def invert4(gram, seed_bits, width):
    q = lambda x: quantize_block(x, width, (1, 2))[0]
    a_blk = q(gram[:, :2, :2])
    b_blk = q(gram[:, :2, 2:])
    d_blk = q(gram[:, 2:, 2:])
    c_blk = np.conj(np.transpose(b_blk, (0, 2, 1)))

    # Direct 2x2 inverse of A
    a_inv, recip_a, valid_a = invert2(a_blk, seed_bits, width)

    # Schur complement from the adjugate, reciprocal applied last
    x_blk = q(q(c_blk @ adjugate(a_blk)) * recip_a[:, None, None])
    e_blk = q(hermitian(d_blk - q(hermitian(x_blk @ b_blk))))
    e_inv, recip_e, valid_e = invert2(e_blk, seed_bits, width)

    # Remaining blocks
    x_h = np.conj(np.transpose(x_blk, (0, 2, 1)))
    z_blk = q(q(-x_h @ adjugate(e_blk)) * recip_e[:, None, None])
    f_blk = q(hermitian(a_inv - q(hermitian(z_blk @ x_blk))))

    # Assemble R under one exponent
    inverse = np.empty((gram.shape[0], 4, 4), dtype=complex)
    inverse[:, :2, :2] = f_blk
    inverse[:, :2, 2:] = z_blk
    inverse[:, 2:, :2] = np.conj(np.transpose(z_blk, (0, 2, 1)))
    inverse[:, 2:, 2:] = e_inv
    inverse = q(inverse)
    return inverse, valid_a & valid_e


def unloaded_gram(h_norm, cond_width):
    gram0 = np.conj(np.transpose(h_norm, (0, 2, 1))) @ h_norm
    return quantize_block(gram0, cond_width, (1, 2))[0]


def pivot_ratio(gram0):
    # Largest over smallest block LDL pivot, infinite when a pivot is not positive
    a_blk = gram0[:, :2, :2]
    b_blk = gram0[:, :2, 2:]
    d_blk = gram0[:, 2:, 2:]
    piv1 = a_blk[:, 0, 0].real
    piv2 = a_blk[:, 1, 1].real - np.abs(a_blk[:, 0, 1]) ** 2 / np.where(piv1 > 0, piv1, 1.0)
    a_inv = np.linalg.inv(a_blk + np.where((piv1 > 0) & (piv2 > 0), 0.0, 1.0)[:, None, None] * np.eye(2))
    schur = d_blk - np.conj(np.transpose(b_blk, (0, 2, 1))) @ a_inv @ b_blk
    piv3 = schur[:, 0, 0].real
    piv4 = schur[:, 1, 1].real - np.abs(schur[:, 0, 1]) ** 2 / np.where(piv3 > 0, piv3, 1.0)
    pivots = np.stack([piv1, piv2, piv3, piv4], axis=1)
    smallest = pivots.min(axis=1)
    safe = np.where(smallest > 0, smallest, 1.0)
    return np.where(smallest > 0, pivots.max(axis=1) / safe, np.inf)


def diagonal_product(gram0):
    # Largest diagonal of P0 times largest diagonal of its inverse, within cond^2/16 to cond^2
    positive = np.linalg.eigvalsh(gram0).min(axis=1) > 0
    safe = np.where(positive[:, None, None], gram0, np.eye(4))
    inverse_diag = np.real(np.diagonal(np.linalg.inv(safe), axis1=1, axis2=2)).max(axis=1)
    estimate = np.real(np.diagonal(gram0, axis1=1, axis2=2)).max(axis=1) * inverse_diag
    return np.where(positive & (estimate > 0), estimate, np.inf)


def preprocess(h_norm, load_norm, seed_bits, width, weight_width):
    gram = np.conj(np.transpose(h_norm, (0, 2, 1))) @ h_norm
    gram = gram + load_norm[:, None, None] * np.eye(4)
    inverse, valid = invert4(gram, seed_bits, width)

    # Weights with one exponent per tone, max in 1/2 to 1
    weights = inverse @ np.conj(np.transpose(h_norm, (0, 2, 1)))
    step_exp = block_exponent(weights, (1, 2)) - 1
    step = 2.0 ** (step_exp - (weight_width - 1))
    limit = 2.0 ** (weight_width - 1)
    weights = (np.clip(np.floor(weights.real / step + 0.5), -limit, limit - 1)
               + 1j * np.clip(np.floor(weights.imag / step + 0.5), -limit, limit - 1)) * step

    # MSE, SINR and unbiasing gain
    diag = np.real(np.diagonal(inverse, axis1=1, axis2=2))
    mse = quantize_real(load_norm[:, None] * diag, width)
    sinr = quantize_ufloat12(reciprocal(np.where(mse > 0, mse, 1.0), seed_bits, width) - 1.0)
    remainder = np.maximum(1.0 - mse, 2.0 ** -(width - 1))
    gain = 1.0 + quantize_real(mse * reciprocal(quantize_real(remainder, width), seed_bits, width), 8)
    return weights, sinr, gain, valid


def float_mmse(h_norm, load_norm):
    gram = np.conj(np.transpose(h_norm, (0, 2, 1))) @ h_norm + load_norm[:, None, None] * np.eye(4)
    inverse = np.linalg.inv(gram)
    weights = inverse @ np.conj(np.transpose(h_norm, (0, 2, 1)))
    mse = load_norm[:, None] * np.real(np.diagonal(inverse, axis1=1, axis2=2))
    return weights, 1.0 / mse - 1.0, 1.0 / (1.0 - mse)


def symbol_error_db(weights_hw, gain_hw, weights_fl, gain_fl, h_norm, load_norm):
    # Expected error energy of the unbiased outputs over the received covariance
    eq_hw = gain_hw[:, :, None] * weights_hw
    eq_fl = gain_fl[:, :, None] * weights_fl
    cov = h_norm @ np.conj(np.transpose(h_norm, (0, 2, 1))) + load_norm[:, None, None] * np.eye(8)
    diff = eq_hw - eq_fl
    err = np.real(np.einsum("nij,njk,nik->n", diff, cov, np.conj(diff)))
    ref = np.real(np.einsum("nij,njk,nik->n", eq_fl, cov, np.conj(eq_fl)))
    return 10 * np.log10(err.sum() / ref.sum() + 1e-30)


def sinr_error_db(sinr_hw, sinr_fl):
    ref = np.clip(sinr_fl, SINR_MIN, SINR_MAX)
    return np.abs(10 * np.log10(sinr_hw / ref)).max()


def normalize_tones(h_q15, noise):
    h_norm, exponent = quantize_block(h_q15, SAMPLE_W, (1, 2), floor_only=True)
    scale = 2.0 ** (-exponent[:, 0, 0])
    h_norm = h_norm * scale[:, None, None]
    load = np.maximum(noise * scale ** 2, LOAD_FLOOR)
    load = quantize_real(load, LOAD_W)
    return h_norm, load


def gray_axis(bits):
    count = 2 ** bits
    index = np.arange(count)
    return index, index ^ (index >> 1)


def axis_llrs(values, rho, bits, spacing):
    # Max-log LLRs of one Gray PAM axis, MSB first, after clipping to the outer points
    index, labels = gray_axis(bits)
    count = 2 ** bits
    points = spacing * (2 * index - count + 1)
    clipped = np.clip(values, points[0], points[-1])
    dist = (clipped[..., None] - points) ** 2
    out = []
    for bit in range(bits - 1, -1, -1):
        ones = (labels >> bit) & 1 == 1
        out.append(rho * (dist[..., ones].min(axis=-1) - dist[..., ~ones].min(axis=-1)))
    return out


def symbol_llrs(symbols, rho, bits):
    bits_i = (bits + 1) // 2
    bits_q = bits // 2
    spacing = np.sqrt(3.0 / (2 ** (2 * bits_i) + (2 ** (2 * bits_q) if bits_q else 1) - 2))
    llrs = axis_llrs(symbols.real, rho, bits_i, spacing)
    if bits_q:
        llrs += axis_llrs(symbols.imag, rho, bits_q, spacing)
    return np.stack(llrs, axis=-1), spacing


def random_symbols(rng, shape, bits):
    bits_i = (bits + 1) // 2
    bits_q = bits // 2
    spacing = np.sqrt(3.0 / (2 ** (2 * bits_i) + (2 ** (2 * bits_q) if bits_q else 1) - 2))
    real = spacing * (2 * rng.integers(0, 2 ** bits_i, shape) - 2 ** bits_i + 1)
    imag = spacing * (2 * rng.integers(0, 2 ** bits_q, shape) - 2 ** bits_q + 1) if bits_q else 0.0
    return real + 1j * imag


def llr_excess(eq_hw, rho_hw, eq_fl, rho_fl, h_norm, load, rng):
    # Count LLRs above 10^(1/20) |L_float| + 1 LSB after the output saturation
    worst = 0
    total = 0
    for bits in LLR_BITS:
        symbols = random_symbols(rng, (h_norm.shape[0], 4, LLR_VECTORS), bits)
        noise = (rng.standard_normal((h_norm.shape[0], 8, LLR_VECTORS))
                 + 1j * rng.standard_normal((h_norm.shape[0], 8, LLR_VECTORS))) * np.sqrt(load / 2)[:, None, None]
        received = h_norm @ symbols + noise
        llr_hw, _ = symbol_llrs(eq_hw @ received, rho_hw[:, :, None], bits)
        llr_fl, _ = symbol_llrs(eq_fl @ received, rho_fl[:, :, None], bits)
        out_hw = np.clip(np.trunc(llr_hw * LLR_SCALE / 256), -128, 127)
        out_fl = np.clip(llr_fl * LLR_SCALE / 256, -128, 127)
        worst += int((np.abs(out_hw) > 10 ** (1 / 20) * np.abs(out_fl) + 1).sum())
        total += out_hw.size
    return worst, total


def specified_flags(h_q15, limit):
    # Flag rate of the bit-accurate condition estimate at one pivot limit
    flagged = 0
    for tone in h_q15:
        raw = [[(int(round(v.real * 32768)), int(round(v.imag * 32768))) for v in row] for row in tone]
        h_norm, tone_exp = arith_front.normalize_tone(raw, 4)
        blocks, _ = arith_front.gram_tone(h_norm, tone_exp, 4, 1 << 20, 1 << 10, [])
        flagged += arith_inv.cond_flag(blocks["p0"], 4, limit)
    return flagged / len(h_q15)


def run(count, seed):
    start = time.time()
    print(f"widths: {count} channels per condition bin, seed {seed}", flush=True)
    tones = {}
    for cond in COND_BINS:
        h_q15 = channel_set(count, cond, seed)
        for snr in SNR_POINTS:
            noise = noise_for_snr(h_q15, snr)
            tones[cond, snr] = normalize_tones(h_q15, noise)

    # Compare the condition estimates, which do not depend on SNR
    print("widths: condition estimates on the unloaded Gram matrix", flush=True)
    for cond in COND_BINS:
        h_norm = tones[cond, SNR_POINTS[0]][0]
        exact = np.conj(np.transpose(h_norm, (0, 2, 1))) @ h_norm
        ranges = []
        for label, gram0 in [("exact", exact)] + [(f"{w} bits", unloaded_gram(h_norm, w))
                                                  for w in COND_WIDTHS]:
            ratio = pivot_ratio(gram0)
            finite = ratio[np.isfinite(ratio)]
            top = f"{finite.max():.1f}" if finite.size else "none"
            ranges.append(f"{label} {ratio.min():.1f} to {top}")
        print(f"  cond {cond:>6}: LDL pivot ratio " + ", ".join(ranges), flush=True)
    flag_rows = {}
    flags = {}
    for cond_width in COND_WIDTHS:
        for cond in COND_BINS:
            h_norm = tones[cond, SNR_POINTS[0]][0]
            gram0 = unloaded_gram(h_norm, cond_width)
            ratio = pivot_ratio(gram0)
            product = diagonal_product(gram0)
            flag_rows[cond_width, cond] = ((ratio > RATIO_LIMIT).mean(), (product > PRODUCT_LIMIT).mean())
            if cond_width == CHOSEN_COND_W:
                flags[cond] = product > PRODUCT_LIMIT
            print(f"  width {cond_width:2d} cond {cond:>6}: pivot ratio > {RATIO_LIMIT:g} "
                  f"flags {100 * flag_rows[cond_width, cond][0]:5.1f} %, diagonal product > "
                  f"{PRODUCT_LIMIT:g} flags {100 * flag_rows[cond_width, cond][1]:5.1f} %", flush=True)

    # Check the specified estimate bit for bit
    for limit in SPEC_LIMITS:
        rates = [specified_flags(channel_set(count, cond, seed), limit) for cond in COND_BINS]
        print(f"  specified estimate, limit {uf16_value(limit):g}: flags "
              + ", ".join(f"{100 * r:.1f} %" for r in rates), flush=True)

    configs = list(itertools.product(PATH_WIDTHS, SEED_BITS, WEIGHT_WIDTHS))
    summary = {}
    detail = {}
    for width, seed_bits, weight_width in configs:
        worst_sym = -np.inf
        worst_sinr = 0.0
        excess = 0
        checked = 0
        rng = rng_for(f"{seed}_llr")
        for cond, snr in itertools.product(COND_BINS, SNR_POINTS):
            h_norm, load = tones[cond, snr]
            w_hw, s_hw, g_hw, valid = preprocess(h_norm, load, seed_bits, width, weight_width)
            w_fl, s_fl, g_fl = float_mmse(h_norm, load)
            sym = symbol_error_db(w_hw, g_hw, w_fl, g_fl, h_norm, load)
            sinr = sinr_error_db(s_hw, s_fl)
            over, total = 0, 0
            if cond > 100:
                rho_hw = s_hw * np.where(flags[cond], ILL_DERATE / 256, 1.0)[:, None]
                keep = valid
                over, total = llr_excess((g_hw[:, :, None] * w_hw)[keep], rho_hw[keep],
                                         (g_fl[:, :, None] * w_fl)[keep], s_fl[keep],
                                         h_norm[keep], load[keep], rng)
                excess += over
                checked += total
            detail[width, seed_bits, weight_width, cond, snr] = (sym, sinr, over, total)
            if cond <= 100:
                worst_sym = max(worst_sym, sym)
                worst_sinr = max(worst_sinr, sinr)
        summary[width, seed_bits, weight_width] = (worst_sym, worst_sinr, excess, checked)
        verdict = "meets" if (worst_sym <= SYMBOL_TARGET_DB and worst_sinr <= SINR_TARGET_DB
                              and excess == 0) else "misses"
        print(f"widths: path {width:2d} seed {seed_bits:2d} weight {weight_width:2d}: "
              f"symbol error {worst_sym:7.1f} dB, SINR error {worst_sinr:6.2f} dB, "
              f"LLR excess {excess} of {checked} {verdict}", flush=True)
    print(f"widths: done in {time.time() - start:.1f} s", flush=True)
    return summary, detail, flag_rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=400)
    parser.add_argument("--seed", default="rayleigh_widths")
    parser.add_argument("--chosen", default="24,10,14")
    args = parser.parse_args()
    summary, detail, flag_rows = run(args.count, args.seed)

    # Print the chosen point per bin and SNR
    chosen = tuple(int(x) for x in args.chosen.split(","))
    if chosen not in summary:
        print("widths: chosen point was not swept")
        return 1
    print(f"widths: chosen path {chosen[0]}, seed {chosen[1]}, weight {chosen[2]} "
          "(symbol error dB / SINR error dB / LLRs over the bound)")
    print("  cond  " + "".join(f"{snr:>18d} dB" for snr in SNR_POINTS))
    for cond in COND_BINS:
        cells = []
        for snr in SNR_POINTS:
            sym, sinr, over, _ = detail[chosen + (cond, snr)]
            cells.append(f"{sym:7.1f}/{sinr:6.2f}/{over:<4d}")
        print(f"  {cond:>5} " + "".join(f"{c:>21}" for c in cells))

    # Judge the chosen point
    worst_sym, worst_sinr, excess, _ = summary[chosen]
    flagged = all(flag_rows[CHOSEN_COND_W, cond][1] == 1.0 for cond in COND_BINS if cond > 100)
    ok = worst_sym <= SYMBOL_TARGET_DB and worst_sinr <= SINR_TARGET_DB and excess == 0 and flagged
    print("widths: chosen point " + ("meets" if ok else "misses") + " the targets")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
