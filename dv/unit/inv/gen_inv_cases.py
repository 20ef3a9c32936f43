#!/usr/bin/env python3
"""Stimulus and float64 expectations for the lgm_inv4 unit testbench."""

import argparse
import pathlib
import struct
import sys
import zlib

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "model"))
from channels import (COND10_TWO_WEAK, COND101_SEARCHED, COND1044_SEARCHED, EQUAL_COLUMNS,  # noqa: E402
                      integer_channel)

NUM_CHAINS = 8
NUM_STREAMS = 4
INV_W = 24
COND_W = 16
NUM_CTX_SLOTS = 5
EXP_MIN = -128
EXP_MAX = 127

# Reset limit of the condition estimate, as a uf16 value
PIVOT_LIMIT = 2048.0
# Loading floor of gram in normalized Gram units
LOAD_FLOOR = 2.0**-30
# Margin over the unit roundoff scaled by the condition number of P
MARGIN_DB = 30.0
# Bin figure that bins up to condition number 100 must meet
BIN_LIMIT_DB = -40.0
COND_BINS = (10, 30, 100, 1000, 10000)
SNR_POINTS = (0, 10, 20, 30, 40)
# Loading floors below the reset value of LOAD_FLOOR
CANCEL_LOADS = (2.0**-21, 2.0**-24, 0.0)
# Depths of E against D one bit past and one bit short of the cancelled-pivot threshold
CANCEL_DEPTHS = ((2.0**-17, "1"), (2.0**-15, "0"))
# LOAD_FLOOR values 0x00040000, 0x00080000 and 0x00400000, far above the reset value
HIGH_LOADS = (2.0**-12, 2.0**-11, 2.0**-8)
# Determinant floor at its reset value
RESET_FLOOR = 0x2000
# Case names to write, every case when empty
SELECTED = set()


def uf16_encode(value):
    """Return the uf16 code nearest below value (0 for zero)."""
    if value <= 0.0:
        return 0
    exponent = int(np.floor(np.log2(value)))
    fraction = int(np.floor((value / 2.0**exponent - 1.0) * 1024.0))
    code_exp = exponent + 32
    if code_exp < 1 or code_exp > 63:
        raise ValueError("uf16 value out of range")
    return (code_exp << 10) | fraction


def uf16_decode(code):
    exponent = code >> 10
    if exponent == 0:
        return 0.0
    return (1.0 + (code & 0x3FF) / 1024.0) * 2.0 ** (exponent - 32)


def quantize_block(components, width, zero_exp):
    """Round a set of reals to width-bit mantissas under the block-floating rule."""
    values = np.asarray(components, dtype=np.float64)
    peak = np.max(np.abs(values))
    if peak == 0.0:
        return [0] * len(values), zero_exp
    exponent = int(np.floor(np.log2(peak))) + 2
    while True:
        mant = [int(np.floor(v * 2.0 ** (width - 1 - exponent) + 0.5)) for v in values]
        if max(mant) < 2 ** (width - 2) and min(mant) >= -(2 ** (width - 2)):
            return mant, exponent
        exponent += 1


def block_values(mant, exponent, width):
    return np.asarray(mant, dtype=np.float64) * 2.0 ** (exponent - (width - 1))


def herm_components(p, rows):
    i, j = rows
    return [p[i, i].real, p[j, j].real, p[i, j].real, p[i, j].imag]


def off_components(p):
    comps = []
    for i in range(2):
        for j in range(2):
            comps += [p[i, 2 + j].real, p[i, 2 + j].imag]
    return comps


PAIRS = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))


def p0_components(p0):
    comps = [p0[k, k].real for k in range(4)]
    for i, j in PAIRS:
        comps += [p0[i, j].real, p0[i, j].imag]
    return comps


def replace_unused(p, nstreams):
    """Zero unused rows and columns and give them the largest active diagonal."""
    p = p.copy()
    if 1 <= nstreams < NUM_STREAMS:
        top = max(p[k, k].real for k in range(nstreams))
        for k in range(nstreams, NUM_STREAMS):
            p[k, :] = 0.0
            p[:, k] = 0.0
            p[k, k] = top
    return p


def normalize_h(h):
    """Scale H to 16-bit Q15 with 1/4 <= max component < 1/2, as ingest sends it."""
    peak = max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))
    if peak == 0.0:
        return np.zeros_like(h), 0.0
    shift = -int(np.floor(np.log2(peak))) - 2
    scaled = h * 2.0**shift
    hn = (np.round(scaled.real * 2**15) + 1j * np.round(scaled.imag * 2**15)) / 2**15
    hn.real = np.clip(hn.real, -0.5, 0.5 - 2**-15)
    hn.imag = np.clip(hn.imag, -0.5, 0.5 - 2**-15)
    return hn, 2.0 ** (2 * shift)


class Tone:
    """One slot: the gram_inv_t fields and what the testbench expects."""

    def __init__(self):
        self.dummy = 0
        self.eoj = 0
        self.ctx = 0
        self.nstreams = 4
        self.tone = 0
        self.tag = 0
        self.reason = 0
        self.blocks = None
        self.r_ref = np.zeros((4, 4), dtype=np.complex128)
        self.bin = "none"
        self.ill = "x"
        self.floored = "0"
        self.invalid = "0"
        self.check_r = 0
        self.limit_db = 0.0
        self.cond_estimate = 0.0


def make_blocks(p, p0, exp_offset=0):
    """Quantize P and P0 as gram delivers them and return the fields and the exact P."""
    a_m, a_e = quantize_block(herm_components(p, (0, 1)), INV_W, -7)
    b_m, b_e = quantize_block(off_components(p), INV_W, -7)
    d_m, d_e = quantize_block(herm_components(p, (2, 3)), INV_W, -7)
    p0_m, p0_e = quantize_block(p0_components(p0), COND_W, -15)
    # Move the nonzero blocks only, so a zero B or D keeps an exponent in range
    a_e += exp_offset if any(a_m) else 0
    b_e += exp_offset if any(b_m) else 0
    d_e += exp_offset if any(d_m) else 0
    blocks = {"a": (a_e, a_m), "b": (b_e, b_m), "d": (d_e, d_m), "p0": (p0_e, p0_m)}

    # Rebuild the exact P the unit sees
    a_v = block_values(a_m, a_e, INV_W)
    b_v = block_values(b_m, b_e, INV_W)
    d_v = block_values(d_m, d_e, INV_W)
    pq = np.zeros((4, 4), dtype=np.complex128)
    pq[0, 0], pq[1, 1] = a_v[0], a_v[1]
    pq[0, 1] = a_v[2] + 1j * a_v[3]
    pq[2, 2], pq[3, 3] = d_v[0], d_v[1]
    pq[2, 3] = d_v[2] + 1j * d_v[3]
    for i in range(2):
        for j in range(2):
            k = 2 * i + j
            pq[i, 2 + j] = b_v[2 * k] + 1j * b_v[2 * k + 1]
    pq = np.triu(pq) + np.triu(pq, 1).conj().T
    p0q = np.zeros((4, 4), dtype=np.complex128)
    p0_v = block_values(p0_m, p0_e, COND_W)
    for k in range(4):
        p0q[k, k] = p0_v[k]
    for n, (i, j) in enumerate(PAIRS):
        p0q[i, j] = p0_v[4 + 2 * n] + 1j * p0_v[5 + 2 * n]
    p0q = np.triu(p0q) + np.triu(p0q, 1).conj().T
    return blocks, pq, p0q


def cond_estimate(p0, nstreams):
    """Trace of P0 times the trace of its inverse, active streams only."""
    if nstreams == 0:
        return 1.0
    sub = p0[:nstreams, :nstreams]
    try:
        inverse_diag = np.linalg.inv(sub).diagonal().real
    except np.linalg.LinAlgError:
        return np.inf
    if np.any(inverse_diag <= 0.0) or np.any(sub.diagonal().real <= 0.0):
        return np.inf
    return float(np.sum(sub.diagonal().real) * np.sum(inverse_diag))


def fill_tone(tone, h, noise_var, nstreams, exp_offset=0, load_floor=LOAD_FLOOR):
    """Build P and P0 from H as gram would and set the float64 expectation."""
    h = h.copy()
    h[:, nstreams:] = 0.0
    hn, gain = normalize_h(h)
    load = max(noise_var * gain, load_floor)
    gram = hn.conj().T @ hn
    p = replace_unused(gram + load * np.eye(4), nstreams)
    p0 = replace_unused(gram, nstreams)
    tone.nstreams = nstreams
    tone.blocks, pq, p0q = make_blocks(p, p0, exp_offset)
    tone.cond_estimate = cond_estimate(p0q, nstreams)
    try:
        tone.r_ref = np.linalg.inv(pq)
        cond_p = np.linalg.cond(pq[:max(nstreams, 1), :max(nstreams, 1)])
    except np.linalg.LinAlgError:
        tone.r_ref = np.zeros((4, 4), dtype=np.complex128)
        cond_p = np.inf
    if np.isfinite(cond_p):
        tone.limit_db = min(0.0, 20.0 * np.log10(cond_p * 2.0**-23) + MARGIN_DB)
        tone.check_r = 1
    if tone.cond_estimate < PIVOT_LIMIT / 2:
        tone.ill = "0"
    elif tone.cond_estimate > PIVOT_LIMIT * 2:
        tone.ill = "1"
    if nstreams == 0:
        tone.ill = "0"
    return tone


def rayleigh(rng):
    return (rng.standard_normal((NUM_CHAINS, NUM_STREAMS))
            + 1j * rng.standard_normal((NUM_CHAINS, NUM_STREAMS))) / np.sqrt(2.0)


def respread(rng, cond):
    """Rayleigh H with its singular values log-spaced over the condition number."""
    u, _, vh = np.linalg.svd(rayleigh(rng), full_matrices=False)
    sv = np.sqrt(NUM_CHAINS) * cond ** (-np.arange(NUM_STREAMS) / (NUM_STREAMS - 1))
    return u @ np.diag(sv) @ vh


def equal_basis(rng, cond):
    """Rayleigh left basis and a 4-point DFT right basis with random phases, so that every right
    singular vector, the weak one included, has equal weight on the four streams."""
    left, _, _ = np.linalg.svd(rayleigh(rng), full_matrices=False)
    index = np.arange(NUM_STREAMS)
    right = np.exp(-2j * np.pi * np.outer(index, index) / NUM_STREAMS) / np.sqrt(NUM_STREAMS)
    right = right * np.exp(2j * np.pi * rng.random(NUM_STREAMS))[:, None]
    middle = cond ** -rng.uniform(0.2, 0.8, NUM_STREAMS - 2)
    sv = np.sqrt(NUM_CHAINS) * np.concatenate(([1.0], middle, [1.0 / cond]))
    return left @ np.diag(sv) @ right.conj().T


def snr_noise(snr_db):
    return 10.0 ** (-snr_db / 10.0)


def finish(tones, rng, dummy_every=0):
    out = []
    for n, tone in enumerate(tones):
        tone.tone = n % 4096
        tone.tag = int(rng.integers(16))
        tone.ctx = int(rng.integers(NUM_CTX_SLOTS))
        out.append(tone)
        if dummy_every and n % dummy_every == dummy_every - 1:
            dummy = Tone()
            dummy.dummy = 1
            dummy.eoj = 1
            dummy.ctx = int(rng.integers(NUM_CTX_SLOTS))
            dummy.blocks = tone.blocks
            dummy.nstreams = tone.nstreams
            dummy.bin = "dummy"
            dummy.ill = "0"
            out.append(dummy)
    if out:
        out[-1].eoj = 1
    return out


def case_random(rng, nstreams, count):
    tones = []
    for _ in range(count):
        tone = Tone()
        tone.bin = "rand_n%d" % nstreams
        fill_tone(tone, rayleigh(rng), snr_noise(rng.uniform(0, 40)), nstreams)
        tone.check_r = 2
        tones.append(tone)
    return finish(tones, rng, dummy_every=17)


def case_cond_bins(rng, count):
    tones = []
    for cond in COND_BINS:
        for snr in SNR_POINTS:
            for _ in range(count):
                tone = Tone()
                tone.bin = "cond%d_snr%d" % (cond, snr)
                fill_tone(tone, respread(rng, cond), snr_noise(snr), 4)
                if cond <= 100:
                    tone.check_r = 2
                if cond == 10:
                    tone.ill = "0"
                elif cond >= 1000:
                    tone.ill = "1"
                else:
                    tone.ill = "x"
                tones.append(tone)
    return finish(tones, rng)


def case_cond_equal_basis(rng, count, pool):
    """Evenly spread weak directions at condition numbers 1,000 and 10,000 at every SNR point, then
    the tones of a larger pool whose float estimate on the 16-bit P0 is lowest."""
    tones = []
    for cond in (1000, 10000):
        for snr in SNR_POINTS:
            for _ in range(count):
                tone = fill_tone(Tone(), equal_basis(rng, cond), snr_noise(snr), 4)
                tone.bin = "equal%d_snr%d" % (cond, snr)
                tone.ill = "1"
                tones.append(tone)

        # Keep the weakest estimates of the pool, at SNR points in turn
        drawn = [(equal_basis(rng, cond), snr_noise(SNR_POINTS[n % len(SNR_POINTS)])) for n in range(pool)]
        filled = [fill_tone(Tone(), h, noise, 4) for h, noise in drawn]
        filled.sort(key=lambda tone: tone.cond_estimate)
        for tone in filled[:count]:
            tone.bin = "equal%d_low" % cond
            tone.ill = "1"
            tones.append(tone)
    return finish(tones, rng)


def case_special(rng, count):
    tones = []
    for _ in range(count):
        # Two identical columns of H
        h = rayleigh(rng)
        h[:, 1] = h[:, 0]
        tone = fill_tone(Tone(), h, snr_noise(20), 4)
        tone.bin = "same_cols"
        tone.ill = "1"
        tones.append(tone)

        # Noise variance of zero
        tone = fill_tone(Tone(), rayleigh(rng), 0.0, 4)
        tone.bin = "zero_noise"
        tone.check_r = 2
        tones.append(tone)

        # One masked chain beside a full-scale chain
        h = rayleigh(rng) * 0.05
        h[0, :] = 0.0
        h[1, :] = np.exp(2j * np.pi * rng.random(4))
        tone = fill_tone(Tone(), h, snr_noise(30), 4)
        tone.bin = "masked_chain"
        tones.append(tone)
    return finish(tones, rng)


def case_det_floor(rng, count, nstreams=4):
    """Singular channels without noise: the floor must catch every one."""
    tones = []
    for _ in range(count):
        h = rayleigh(rng)
        h[:, nstreams - 1] = h[:, nstreams - 2]
        tone = fill_tone(Tone(), h, 0.0, nstreams)
        tone.bin = "det_floor"
        tone.floored = "1"
        tone.invalid = "0"
        tone.check_r = 0
        tone.ill = "1"
        tones.append(tone)
    return finish(tones, rng)


def case_cancelled_pivot(rng, count):
    """Columns 0 and 2 equal at full scale without noise or load: D - X B cancels the pivot
    of stream 2 in E, and the tone must leave floored."""
    tones = []
    for n in range(count):
        signs = np.sign(rng.standard_normal((NUM_CHAINS, NUM_STREAMS)))
        signs = signs + 1j * np.sign(rng.standard_normal((NUM_CHAINS, NUM_STREAMS)))
        h = signs * (1.0 - 2.0**-15)
        h[:, 2] = h[:, 0]
        load = CANCEL_LOADS[n % len(CANCEL_LOADS)]
        tone = fill_tone(Tone(), h, 0.0, 4, load_floor=load)
        tone.bin = "cancelled"
        tone.floored = "1"
        tone.invalid = "x"
        tone.check_r = 0
        tones.append(tone)
    return finish(tones, rng)


def schur_depth(h, load):
    """Smallest diagonal entry of E = D - C A^-1 B against the same entry of D, in float64."""
    hn, _ = normalize_h(h)
    p = hn.conj().T @ hn + load * np.eye(4)
    e = p[2:, 2:] - p[2:, :2] @ np.linalg.solve(p[:2, :2], p[:2, 2:])
    return min(e[k, k].real / p[2 + k, 2 + k].real for k in range(2))


def case_cancel_band(rng, count):
    """Columns 0 and 2 equal at full scale with the load set so that E falls one bit on either
    side of the cancelled-pivot threshold: the deeper tones must leave floored, the others not."""
    tones = []
    for n in range(count):
        signs = np.sign(rng.standard_normal((NUM_CHAINS, NUM_STREAMS)))
        signs = signs + 1j * np.sign(rng.standard_normal((NUM_CHAINS, NUM_STREAMS)))
        h = signs * (1.0 - 2.0**-15)
        h[:, 2] = h[:, 0]
        depth, floored = CANCEL_DEPTHS[n % len(CANCEL_DEPTHS)]

        # Bisect the load on a log scale until E sits at the depth
        low, high = -40.0, 0.0
        for _ in range(60):
            middle = 0.5 * (low + high)
            if schur_depth(h, 2.0**middle) < depth:
                low = middle
            else:
                high = middle
        tone = fill_tone(Tone(), h, 0.0, 4, load_floor=2.0**high)
        tone.bin = "cancel_band"
        tone.floored = floored
        tone.invalid = "x"
        tone.check_r = 0
        tones.append(tone)
    return finish(tones, rng)


def case_cond_chosen(rng):
    """Integer channels chosen against the estimate, at every SNR point and at high loads."""
    chosen = (("equal_cols", EQUAL_COLUMNS, "1"), ("cond10_two_weak", COND10_TWO_WEAK, "0"),
              ("cond101_searched", COND101_SEARCHED, "1"), ("cond1044_searched", COND1044_SEARCHED, "1"))
    tones = []
    for load in (LOAD_FLOOR,) + HIGH_LOADS:
        for snr in SNR_POINTS:
            for name, values, ill in chosen:
                tone = fill_tone(Tone(), integer_channel(values), snr_noise(snr), 4, load_floor=load)
                tone.bin = name
                tone.ill = ill
                tones.append(tone)
    return finish(tones, rng)


def case_exp_limits(rng, count, nstreams=4):
    tones = []
    offsets = (-120, -124, -126, -127, 122)
    for n in range(count):
        tone = Tone()
        offset = offsets[n % len(offsets)]
        fill_tone(tone, rayleigh(rng), snr_noise(20), nstreams, exp_offset=offset)
        exps = [tone.blocks[name][0] for name in ("a", "b", "d")]
        if min(exps) < EXP_MIN or max(exps) > EXP_MAX:
            continue
        peak = max(np.max(np.abs(tone.r_ref.real)), np.max(np.abs(tone.r_ref.imag)))
        r_exp = int(np.floor(np.log2(peak))) + 2
        if EXP_MIN + 2 <= r_exp <= EXP_MAX - 2:
            tone.invalid = "0"
        elif r_exp > EXP_MAX + 2 or r_exp < EXP_MIN - 2:
            tone.invalid = "1"
            tone.check_r = 0
        else:
            tone.invalid = "x"
            tone.check_r = 0
        tone.bin = "exp_limits"
        tones.append(tone)
    return finish(tones, rng)


def case_invalid(rng, count, nstreams=4):
    """Inputs without a positive pivot: a zero P and a negative diagonal."""
    tones = []
    for n in range(count):
        tone = Tone()
        tone.bin = "forced_invalid"
        if n % 2 == 0:
            p = np.zeros((4, 4), dtype=np.complex128)
        else:
            hn, _ = normalize_h(rayleigh(rng))
            p = hn.conj().T @ hn + 0.01 * np.eye(4)
            p[0, 0] = -p[0, 0]
        p = replace_unused(p, nstreams)
        tone.blocks, _, _ = make_blocks(p, p)
        tone.nstreams = nstreams
        tone.invalid = "1"
        tone.ill = "1"
        tone.check_r = 0
        # A negative determinant is raised to the zero floor, a zero one is not
        tone.floored = "0" if n % 2 == 0 else "1"
        tones.append(tone)
    return finish(tones, rng)


def case_ctx_floor(rng, count, floors, limits, streams=(4,)):
    """Random P whose context slot picks a saturating floor or none, and a zero limit or not.
    With several stream counts, each tone takes one of them at random."""
    tones = []
    for _ in range(count):
        tone = Tone()
        tone.bin = "ctx_floor"
        nstreams = streams[0] if len(streams) == 1 else int(rng.choice(streams))
        fill_tone(tone, rayleigh(rng), snr_noise(rng.uniform(0, 40)), nstreams)
        tones.append(tone)
    tones = finish(tones, rng)
    for tone in tones:
        if floors[tone.ctx]:
            tone.floored = "1"
            tone.check_r = 0
        if limits[tone.ctx] == 0 and not tone.dummy and tone.nstreams > 0:
            tone.ill = "1"
    return tones


def hex_field(value, width):
    return "%0*x" % ((width + 3) // 4, value & ((1 << width) - 1))


def write_case(root, name, seed, description, tones, floors, gap_prob=0, extra=None,
               limits=None):
    if SELECTED and name not in SELECTED:
        return
    folder = root / ("inv_" + name)
    folder.mkdir(parents=True, exist_ok=True)
    limit_codes = limits or [uf16_encode(PIVOT_LIMIT)] * NUM_CTX_SLOTS
    with open(folder / "meta.txt", "w") as meta:
        meta.write("seed=%s\n" % seed)
        meta.write("num_slots=%d\n" % len(tones))
        meta.write("gap_prob=%d\n" % gap_prob)
        meta.write("bin_limit_db=%.1f\n" % BIN_LIMIT_DB)
        for key, value in (extra or {}).items():
            meta.write("%s=%d\n" % (key, value))
        meta.write("description=%s\n" % description)
    with open(folder / "cfg.txt", "w") as cfg:
        cfg.write("# det_floor pivot_limit, one line per context slot\n")
        for slot in range(NUM_CTX_SLOTS):
            cfg.write("%04x %04x\n" % (floors[slot], limit_codes[slot]))
    with open(folder / "stim.txt", "w") as stim, open(folder / "expect.txt", "w") as exp:
        stim.write("# dummy eoj ctx nstreams tone tag reason a_exp a[4] b_exp b[8] d_exp d[4] "
                   "p0_exp p0[16]\n")
        exp.write("# bin ill det_floored invalid check_r (0 none, 1 tone, 2 tone and bin) "
                  "limit_db*100 R00 R11 R22 R33 "
                  "then re im of R01 R02 R03 R12 R13 R23, as IEEE double bits\n")
        for tone in tones:
            fields = [str(tone.dummy), str(tone.eoj), str(tone.ctx), str(tone.nstreams),
                      hex_field(tone.tone, 12), hex_field(tone.tag, 4), hex_field(tone.reason, 4)]
            for name, width in (("a", INV_W), ("b", INV_W), ("d", INV_W), ("p0", COND_W)):
                exponent, mant = tone.blocks[name]
                fields.append(hex_field(exponent, 8))
                fields += [hex_field(m, width) for m in mant]
            stim.write(" ".join(fields) + "\n")
            values = [tone.r_ref[k, k].real for k in range(4)]
            for i, j in PAIRS:
                values += [tone.r_ref[i, j].real, tone.r_ref[i, j].imag]
            bits = ["%016x" % struct.unpack("<Q", struct.pack("<d", v))[0] for v in values]
            exp.write("%s %s %s %s %d %d %s\n" % (
                tone.bin, tone.ill, tone.floored, tone.invalid, tone.check_r,
                int(round(tone.limit_db * 100)), " ".join(bits)))
    print("wrote %s: %d slots" % (folder, len(tones)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default="dv/tests/cases", help="folder for the case folders")
    parser.add_argument("--tones", type=int, default=40, help="tones per bin and SNR point")
    parser.add_argument("--only", nargs="*", default=[], help="case names to write, without the inv_ prefix")
    args = parser.parse_args()
    SELECTED.update(args.only)
    root = pathlib.Path(args.out)
    no_floor = [0] * NUM_CTX_SLOTS
    floor_code = uf16_encode(2.0**-20)
    # A floor of 2^20 lies far above any determinant, so it saturates
    high_floor = uf16_encode(2.0**20)
    ctx_floors = [high_floor, 0, high_floor, 0, 0]
    # A zero limit flags every tone of its context slot
    ctx_limits = [uf16_encode(PIVOT_LIMIT)] * NUM_CTX_SLOTS
    ctx_limits[1] = 0

    cases = (
        ("rayleigh_n4", 101, "random Hermitian P, 4 streams", lambda r: case_random(r, 4, 200),
         no_floor, 0),
        ("rayleigh_n3", 102, "random Hermitian P, 3 streams", lambda r: case_random(r, 3, 200),
         no_floor, 0),
        ("rayleigh_n2", 103, "random Hermitian P, 2 streams", lambda r: case_random(r, 2, 200),
         no_floor, 0),
        ("rayleigh_n1", 104, "random Hermitian P, 1 stream", lambda r: case_random(r, 1, 200),
         no_floor, 0),
        ("rayleigh_gaps", 105, "random P with idle cycles", lambda r: case_random(r, 4, 200),
         no_floor, 40),
        ("cond_bins", 106, "condition bins 10 to 10,000 at SNR 0 to 40 dB",
         lambda r: case_cond_bins(r, args.tones), no_floor, 0),
        ("special", 107, "identical columns, zero noise, masked chain",
         lambda r: case_special(r, 40), no_floor, 0),
        ("det_floor", 108, "singular channels with the determinant floor",
         lambda r: case_det_floor(r, 60), [floor_code] * NUM_CTX_SLOTS, 0),
        ("exp_limits", 109, "block exponents near the ends of their range",
         lambda r: case_exp_limits(r, 100), no_floor, 0),
        ("forced_invalid", 110, "zero P and a negative diagonal",
         lambda r: case_invalid(r, 20), no_floor, 0),
    )
    for name, seed, description, build, floors, gap_prob in cases:
        print("generating %s" % name)
        rng = np.random.default_rng(seed)
        write_case(root, name, seed, description, build(rng), floors, gap_prob)

    print("generating ctx_floor")
    rng = np.random.default_rng(111)
    tones = case_ctx_floor(rng, 200, ctx_floors, ctx_limits)
    saturating = sum(1 for tone in tones if ctx_floors[tone.ctx] and not tone.dummy)
    write_case(root, "ctx_floor", 111, "floor and pivot limit chosen by the context slot", tones,
               ctx_floors, extra={"sat_events": saturating}, limits=ctx_limits)

    print("generating soft_reset")
    rng = np.random.default_rng(112)
    write_case(root, "soft_reset", 112, "soft reset with slots in flight",
               case_random(rng, 4, 200), no_floor, extra={"soft_reset_slot": 120})

    # Cases of at most two streams, which the 2x2 build of NUM_STREAMS 2 runs too
    cases = (
        ("n2_gaps", 113, "random P of 2 streams with idle cycles",
         lambda r: case_random(r, 2, 200), no_floor, 40),
        ("n2_det_floor", 114, "singular 2-stream channels with the determinant floor",
         lambda r: case_det_floor(r, 60, nstreams=2), [floor_code] * NUM_CTX_SLOTS, 0),
        ("n2_exp_limits", 115, "2-stream block exponents near the ends of their range",
         lambda r: case_exp_limits(r, 100, nstreams=2), no_floor, 0),
        ("n2_forced_invalid", 116, "zero P and a negative diagonal at 2 streams",
         lambda r: case_invalid(r, 20, nstreams=2), no_floor, 0),
    )
    for name, seed, description, build, floors, gap_prob in cases:
        print("generating %s" % name)
        rng = np.random.default_rng(seed)
        write_case(root, name, seed, description, build(rng), floors, gap_prob)

    print("generating cancelled_pivot")
    rng = np.random.default_rng(119)
    write_case(root, "cancelled_pivot", 119, "columns 0 and 2 equal without noise, low load",
               case_cancelled_pivot(rng, 150), [RESET_FLOOR] * NUM_CTX_SLOTS)

    print("generating cancel_band")
    seed = "inv_cancel_band"
    rng = np.random.default_rng(zlib.crc32(seed.encode()))
    write_case(root, "cancel_band", seed, "columns 0 and 2 equal, E at 2^-17 and 2^-15 of D",
               case_cancel_band(rng, 60), [RESET_FLOOR] * NUM_CTX_SLOTS)

    # Seed from a readable name
    print("generating cond_equal_basis")
    seed = "inv_cond_equal_basis"
    rng = np.random.default_rng(zlib.crc32(seed.encode()))
    write_case(root, "cond_equal_basis", seed,
               "weak direction spread evenly over the streams at condition numbers 1,000 and 10,000",
               case_cond_equal_basis(rng, args.tones, 1000), no_floor)

    print("generating cond_chosen")
    seed = "inv_cond_chosen"
    rng = np.random.default_rng(zlib.crc32(seed.encode()))
    write_case(root, "cond_chosen", seed,
               "equal columns and channels chosen against the estimate, up to a load of 2^-8",
               case_cond_chosen(rng), no_floor)

    print("generating n2_ctx_floor")
    rng = np.random.default_rng(117)
    tones = case_ctx_floor(rng, 200, ctx_floors, ctx_limits, streams=(0, 1, 2))
    saturating = sum(1 for tone in tones if ctx_floors[tone.ctx] and not tone.dummy)
    write_case(root, "n2_ctx_floor", 117, "0 to 2 streams, floor and pivot limit by context slot",
               tones, ctx_floors, extra={"sat_events": saturating}, limits=ctx_limits)

    print("generating n2_soft_reset")
    rng = np.random.default_rng(118)
    write_case(root, "n2_soft_reset", 118, "soft reset with 2-stream slots in flight",
               case_random(rng, 2, 200), no_floor, extra={"soft_reset_slot": 120})
    return 0


if __name__ == "__main__":
    sys.exit(main())
