# Ingest and Gram arithmetic

import math
from dataclasses import dataclass

from fixed import bf_shift, rnd, sig

LOAD_LIMIT = (1 << 42) - 1
FLOOR_DEFAULT = (1, 15)

# Whitening tables, exact nearest integers
SQ = [0] + [int(math.floor(math.sqrt(m) * 4096 + 0.5)) for m in range(1, 256)]
RS = [0] + [int(math.floor(32768 / math.sqrt(m) + 0.5)) for m in range(1, 256)]


def lin(mantissa, exponent):
    return mantissa << (30 - 2 * exponent)


@dataclass
class Whitening:
    scale: list
    eff: list
    s_ref: int


def whitening(noise_vars, active, noise_floor):
    """noise_vars and noise_floor are (mantissa, exponent) pairs."""
    floor = noise_floor if noise_floor[0] != 0 else FLOOR_DEFAULT
    eff = []
    for chain, (mantissa, exponent) in enumerate(noise_vars):
        if not active[chain]:
            eff.append((0, 0))
        elif lin(mantissa, exponent) >= lin(*floor):
            eff.append((mantissa, exponent))
        else:
            eff.append(floor)

    # Pick the lowest-numbered chain at the minimum as reference
    ref = floor
    found = False
    for chain in range(len(eff)):
        if active[chain] and (not found or lin(*eff[chain]) < lin(*ref)):
            ref = eff[chain]
            found = True
    s_ref = lin(*ref)

    scale = []
    for chain in range(len(eff)):
        if not active[chain]:
            scale.append(0)
        elif lin(*eff[chain]) == s_ref:
            scale.append(32768)
        else:
            shift = 12 + ref[1] - eff[chain][1]
            scale.append(min(32768, rnd(SQ[ref[0]] * RS[eff[chain][0]], shift)))
    return Whitening(scale, eff, s_ref)


def ru_lookup(ru_table, tone, num_rus):
    """Return (ru, entry) of the valid entry covering the tone, or (None, None)."""
    for index in range(num_rus):
        entry = ru_table[index]
        if entry["valid"] and entry["start"] <= tone <= entry["start"] + entry["length_m1"]:
            return index, entry
    return None, None


def normalize_tone(h_white, nstreams):
    chains = len(h_white)
    masked = [[h_white[r][s] if s < nstreams else (0, 0) for s in range(4)] for r in range(chains)]
    flat = [part for row in masked for entry in row for part in entry]
    shift = bf_shift(flat, 16)
    if shift >= 0:
        hn = [[(re << shift, im << shift) for re, im in row] for row in masked]
        tone_exp = -shift
    else:
        hn = [[(re >> 1, im >> 1) for re, im in row] for row in masked]
        tone_exp = 1
    return hn, tone_exp


def block_round(values, width):
    # Round a set to width bits with one guard bit, then normalize
    top = max(sig(v) for v in values)
    k = max(0, top - (width - 1))
    rounded = [rnd(v, k) for v in values]
    shift = bf_shift(rounded, width)
    if shift >= 0:
        mant = [v << shift for v in rounded]
    else:
        mant = [v >> 1 for v in rounded]
    bias = 7 if width == 24 else 15
    return mant, k - shift - bias


def gram_tone(hn, tone_exp, nstreams, s_ref, load_floor, sat_hits):
    """Return the rounded blocks and s_used for one tone."""
    hn = [[hn[r][s] if s < nstreams else (0, 0) for s in range(4)] for r in range(len(hn))]

    # Exact Gram entries in units of 2^-30
    diag = [sum(hn[r][k][0] ** 2 + hn[r][k][1] ** 2 for r in range(len(hn))) for k in range(4)]
    off = {}
    for k in range(4):
        for l in range(k + 1, 4):
            re = sum(hn[r][k][0] * hn[r][l][0] + hn[r][k][1] * hn[r][l][1] for r in range(len(hn)))
            im = sum(hn[r][k][0] * hn[r][l][1] - hn[r][k][1] * hn[r][l][0] for r in range(len(hn)))
            off[k, l] = (re, im)

    # Loading for this tone
    shift = 8 + 2 * tone_exp
    if shift >= 0:
        s_t = rnd(s_ref, shift)
    else:
        s_t = s_ref << -shift
        if s_t > LOAD_LIMIT:
            s_t = LOAD_LIMIT
            sat_hits.append("gram_load")
    s_used = max(s_t, load_floor)
    p_diag = []
    for k in range(4):
        value = diag[k] + s_used
        if value > LOAD_LIMIT:
            value = LOAD_LIMIT
            sat_hits.append("gram_diag")
        p_diag.append(value)
    p0_diag = list(diag)

    # Replace unused diagonals by the largest active one
    if 1 <= nstreams <= 3:
        top = max(p_diag[:nstreams])
        top0 = max(p0_diag[:nstreams])
        for k in range(nstreams, 4):
            p_diag[k] = top
            p0_diag[k] = top0

    a_mant, a_exp = block_round([p_diag[0], p_diag[1], off[0, 1][0], off[0, 1][1]], 24)
    b_vals = []
    for i in range(2):
        for j in range(2):
            b_vals += [off[i, 2 + j][0], off[i, 2 + j][1]]
    b_mant, b_exp = block_round(b_vals, 24)
    d_mant, d_exp = block_round([p_diag[2], p_diag[3], off[2, 3][0], off[2, 3][1]], 24)
    p0_vals = list(p0_diag)
    for pair in ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)):
        p0_vals += [off[pair][0], off[pair][1]]
    p0_mant, p0_exp = block_round(p0_vals, 16)

    blocks = {
        "a": {"h11": a_mant[0], "h22": a_mant[1], "h12": (a_mant[2], a_mant[3]), "exp": a_exp},
        "b": {"k": [(b_mant[2 * n], b_mant[2 * n + 1]) for n in range(4)], "exp": b_exp},
        "d": {"h11": d_mant[0], "h22": d_mant[1], "h12": (d_mant[2], d_mant[3]), "exp": d_exp},
        "p0": {"diag": p0_mant[:4], "off": [(p0_mant[4 + 2 * j], p0_mant[5 + 2 * j]) for j in range(6)],
               "exp": p0_exp},
    }
    return blocks, s_used
