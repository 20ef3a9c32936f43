# Block inversion arithmetic

from dataclasses import dataclass
from fractions import Fraction

from arith_common import lgm_recip
from fixed import sig, uf16_fields

INV_W = 24
COND_W = 16
SEED_W = 10
# Cancelled-pivot threshold of E, in bits below D
CANCEL_BITS = 16


@dataclass
class Block:
    """Hermitian (h11, h22, h12) or general (k[0..3]) 2x2 block."""
    parts: list
    exp: int
    zero: bool
    hermitian: bool

    def entry(self, row, col):
        if self.hermitian:
            h11, h22, re, im = self.parts
            if row == col:
                return (h11 if row == 0 else h22, 0)
            return (re, im) if row == 0 else (re, -im)
        index = 2 * (2 * row + col)
        return self.parts[index], self.parts[index + 1]


def norm(values, in_width, in_frac, exponent, width, hermitian):
    if all(v == 0 for v in values):
        return Block([0] * len(values), 0, True, hermitian)
    redundant = min(in_width - sig(v) for v in values)
    shift = redundant + width - 1 - in_width
    mant = [v << shift if shift >= 0 else v >> -shift for v in values]
    return Block(mant, exponent + in_width - in_frac - redundant, False, hermitian)


def cmul(a, b):
    return a[0] * b[0] - a[1] * b[1], a[0] * b[1] + a[1] * b[0]


def conj(a):
    return a[0], -a[1]


def cadd(a, b):
    return a[0] + b[0], a[1] + b[1]


def inv2(block, floor_word, width):
    """Return (inverse, rc, sr, floored, invalid, saturated)."""
    h11, h22, re, im = block.parts
    e = block.exp
    det = h11 * h22 - (re * re + im * im)

    # Determinant floor in the units of det
    ef, ff = uf16_fields(floor_word)
    saturated = False
    if ef == 0:
        fl = 0
    else:
        s = ef + 2 * width - 44 - 2 * e
        if s > 2 * width - 13:
            fl = (1 << (2 * width - 2)) - 1
            saturated = True
        elif s >= 0:
            fl = (1024 + ff) << s
        else:
            fl = (1024 + ff) >> -s
    floored = fl > det
    dd = max(det, fl)
    invalid = h11 <= 0 or h22 <= 0 or dd <= 0

    # Reciprocal of the normalized determinant
    if dd > 0:
        lz = (2 * width - 2) - dd.bit_length()
        x = (dd << lz) >> (width - 2)
    else:
        lz = 0
        x = 1 << (width - 1)
    rc = lgm_recip(x, width, width, SEED_W)

    values = [h22 * rc, h11 * rc, -re * rc, -im * rc]
    inverse = norm(values, 2 * width, 2 * width - 2, lz - e, width, True)
    return inverse, rc, lz - 2 * e, floored, invalid, saturated


def adjugate(block):
    h11, h22, re, im = block.parts
    return Block([h22, h11, -re, -im], block.exp, block.zero, True)


def scale(k_blk, rc, sr, width):
    return norm([p * rc for p in k_blk.parts], 2 * width, 2 * width - 2, k_blk.exp + sr, width, False)


def kg(k_blk, g_blk, sign, width):
    # M = sign * K^H G with G Hermitian
    g11 = (g_blk.parts[0], 0)
    g22 = (g_blk.parts[1], 0)
    g12 = (g_blk.parts[2], g_blk.parts[3])
    values = []
    for i in range(2):
        k0 = k_blk.entry(0, i)
        k1 = k_blk.entry(1, i)
        m0 = cadd(cmul(g11, conj(k0)), conj(cmul(g12, k1)))
        m1 = cadd(cmul(g12, conj(k0)), cmul(g22, conj(k1)))
        values += [sign * m0[0], sign * m0[1], sign * m1[0], sign * m1[1]]
    return norm(values, 2 * width, 2 * width - 2, k_blk.exp + g_blk.exp, width, False)


def hp(u_blk, v_blk, width):
    # Hermitian part of U V
    u = [[u_blk.entry(i, j) for j in range(2)] for i in range(2)]
    v = [[v_blk.entry(i, j) for j in range(2)] for i in range(2)]
    h11 = cadd(cmul(u[0][0], v[0][0]), cmul(u[0][1], v[1][0]))[0]
    h22 = cadd(cmul(u[1][0], v[0][1]), cmul(u[1][1], v[1][1]))[0]
    h12 = cadd(cmul(u[0][0], v[0][1]), cmul(u[0][1], v[1][1]))
    return norm([h11, h22, h12[0], h12[1]], 2 * width, 2 * width - 2, u_blk.exp + v_blk.exp, width, True)


def sub(p_blk, q_blk, width):
    if p_blk.zero and q_blk.zero:
        return Block([0, 0, 0, 0], 0, True, True)
    if p_blk.zero:
        em = q_blk.exp
    elif q_blk.zero:
        em = p_blk.exp
    else:
        em = max(p_blk.exp, q_blk.exp)
    dp = 0 if p_blk.zero else min(em - p_blk.exp, 2 * width)
    dq = 0 if q_blk.zero else min(em - q_blk.exp, 2 * width)
    values = [((p << width) >> dp) - ((q << width) >> dq) for p, q in zip(p_blk.parts, q_blk.parts)]
    return norm(values, 2 * width + 1, 2 * width - 1, em, width, True)


def herm_input(mant, exponent, width):
    return norm(mant, width, width - 1, exponent, width, True)


def general_input(mant, exponent, width):
    return norm(mant, width, width - 1, exponent, width, False)


@dataclass
class InvResult:
    diag: list
    off: list
    exponent: int
    ill_cond: bool
    det_floored: bool
    invalid: bool
    saturated: bool
    sat_causes: tuple = ()


def to_float16(mant, exponent):
    """Float (u, x) of a positive integer below 2^17 with value mant * 2^(exponent - 15)."""
    bits = mant.bit_length()
    u = mant << (16 - bits) if bits <= 16 else mant >> (bits - 16)
    return u, exponent - 15 + bits


def cancelled(e_blk, d_blk):
    """Diagonal entries of E that fell below 2^-CANCEL_BITS of the same entries of D."""
    shift = e_blk.exp - d_blk.exp + CANCEL_BITS
    flags = []
    for e_mant, d_mant in zip(e_blk.parts[:2], d_blk.parts[:2]):
        if shift >= 0:
            below = e_mant << shift < d_mant
        else:
            below = e_mant < d_mant << -shift
        flags.append(d_mant > 0 and below)
    return flags


def block_inverse(a_blk, b_blk, d_blk, floor_word, width):
    """Run the block method and return its blocks and flags."""
    ai, rc_a, sr_a, floored_a, invalid_a, sat_a = inv2(a_blk, floor_word, width)
    x = scale(kg(b_blk, adjugate(a_blk), 1, width), rc_a, sr_a, width)
    e = sub(d_blk, hp(x, b_blk, width), width)
    ei, rc_e, sr_e, floored_e, invalid_e, sat_e = inv2(e, floor_word, width)
    z = scale(kg(x, adjugate(e), -1, width), rc_e, sr_e, width)
    f = sub(ai, hp(z, x, width), width)
    return {"ai": ai, "x": x, "e": e, "ei": ei, "z": z, "f": f,
            "floored": floored_a or floored_e, "invalid_a": invalid_a, "invalid_e": invalid_e,
            "saturated": sat_a or sat_e, "sat_a": sat_a, "sat_e": sat_e}


def cond_terms(p0, nstreams):
    """Estimate as (u_p * u_g, x_p + x_g) with value u_p u_g 2^(x_p + x_g - 32), None for a bad tone."""
    w = COND_W
    diag = p0["diag"]
    off = p0["off"]
    a0 = herm_input([diag[0], diag[1], off[0][0], off[0][1]], 0, w)
    b0 = general_input([off[1][0], off[1][1], off[2][0], off[2][1],
                        off[3][0], off[3][1], off[4][0], off[4][1]], 0, w)
    d0 = herm_input([diag[2], diag[3], off[5][0], off[5][1]], 0, w)
    parts = block_inverse(a0, b0, d0, 0, w)
    f0 = parts["f"]
    s0i = parts["ei"]
    active = [k < nstreams for k in range(4)]

    # Bad tones
    g = [f0.parts[0], f0.parts[1], s0i.parts[0], s0i.parts[1]]
    bad = any(active[k] and diag[k] <= 0 for k in range(4))
    bad = bad or parts["invalid_a"] or (active[2] and parts["invalid_e"])
    bad = bad or any(active[k] and g[k] <= 0 for k in range(4))
    if bad:
        return None

    # Trace of P0 from the raw mantissas
    trace_p = sum(diag[k] for k in range(4) if active[k])

    # Trace of the inverse under the larger block exponent
    g_f = g[0] + g[1] if active[1] else g[0]
    trace_g, exp_g = g_f, f0.exp
    if active[2]:
        g_s = g[2] + g[3] if active[3] else g[2]
        exp_g = max(f0.exp, s0i.exp)
        trace_g = (g_f >> min(exp_g - f0.exp, 16)) + (g_s >> min(exp_g - s0i.exp, 16))
    u_p, x_p = to_float16(trace_p, 0)
    u_g, x_g = to_float16(trace_g, exp_g)
    return u_p * u_g, x_p + x_g


def cond_estimate(p0, nstreams):
    """Estimate as an exact fraction, None for a bad tone."""
    terms = cond_terms(p0, nstreams)
    if terms is None:
        return None
    return Fraction(terms[0]) * Fraction(2) ** (terms[1] - 32)


def cond_flag(p0, nstreams, pivot_limit):
    """Ill-conditioned flag from the traces of P0 and of its inverse."""
    if nstreams == 0:
        return False
    terms = cond_terms(p0, nstreams)
    if terms is None:
        return True
    limit_exp, limit_frac = uf16_fields(pivot_limit)
    if limit_exp == 0:
        return True

    # Compare u_p u_g 2^(x_p + x_g - 32) with (1024 + fL) 2^(eL - 42)
    product, exponent = terms
    delta = exponent + 10 - limit_exp
    right = 1024 + limit_frac
    if delta >= 0:
        return (product << delta) >= right
    return product >= (right << -delta)


def inv4(blocks, nstreams, det_floor, pivot_limit):
    w = INV_W
    a = blocks["a"]
    b = blocks["b"]
    d = blocks["d"]
    an = herm_input([a["h11"], a["h22"], a["h12"][0], a["h12"][1]], a["exp"], w)
    bn = general_input([part for entry in b["k"] for part in entry], b["exp"], w)
    dn = herm_input([d["h11"], d["h22"], d["h12"][0], d["h12"][1]], d["exp"], w)

    # Strassen-type block inverse
    parts = block_inverse(an, bn, dn, det_floor, w)
    f, z, ei = parts["f"], parts["z"], parts["ei"]

    # Flag a pivot of E cancelled against D, on this path only
    floored = parts["floored"] or any(cancelled(parts["e"], dn))

    # Assemble R under the largest exponent
    live = [blk for blk in (f, z, ei) if not blk.zero]
    e_r = max((blk.exp for blk in live), default=0)

    def align(blk):
        if blk.zero:
            return list(blk.parts)
        return [p >> min(e_r - blk.exp, w) for p in blk.parts]

    fa, za, ea = align(f), align(z), align(ei)
    diag = [fa[0], fa[1], ea[0], ea[1]]
    off = [(fa[2], fa[3]), (za[0], za[1]), (za[2], za[3]), (za[4], za[5]), (za[6], za[7]), (ea[2], ea[3])]

    saturated = parts["saturated"]
    causes = [name for name in ("floor_a", "floor_e") if parts["sat_" + name[-1]]]
    invalid = parts["invalid_a"] or parts["invalid_e"]
    if e_r < -128 or e_r > 127:
        e_r = max(-128, min(127, e_r))
        saturated = True
        invalid = True
        causes.append("exponent")
    ill = cond_flag(blocks["p0"], nstreams, pivot_limit)
    if invalid:
        diag = [0, 0, 0, 0]
        off = [(0, 0)] * 6
        e_r = 0
    return InvResult(diag, off, e_r, ill, floored, invalid, saturated, tuple(causes))
