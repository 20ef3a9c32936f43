# Weight generation arithmetic

from dataclasses import dataclass, field

from arith_common import lgm_recip
from fixed import rnd, sig

CODE_MAX = 4095
C_CODE_MIN = 128
C_CODE_MAX = 4095
GAIN_SHIFT = 12
PAIRS = ((0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3))
ROW_SHIFT_MAX = 9


@dataclass
class WeightWord:
    w: list = field(default_factory=lambda: [[(0, 0)] * 8 for _ in range(4)])
    exponent: int = 0
    gain: list = field(default_factory=lambda: [0] * 4)
    sinr: list = field(default_factory=lambda: [0] * 4)
    reason: int = 0
    ill_cond: bool = False
    det_floored: bool = False
    valid: bool = True
    saturated: bool = False
    row_shift: list = field(default_factory=lambda: [0] * 4)


def ufloat12_value(word):
    exponent = (word >> 7) & 0x1F
    return 0.0 if exponent == 0 else (1 + (word & 0x7F) / 128) * 2.0 ** (exponent - 11)


def c_value(code):
    # Value of a c code, (1 + f/128) * 2^(e - 17)
    exponent = (code >> 7) & 0x1F
    return 0.0 if exponent == 0 else (1 + (code & 0x7F) / 128) * 2.0 ** (exponent - 17)


def ufloat24(value):
    # Loading as mantissa and exponent, value = mantissa * 2^(exponent - 23)
    if value == 0:
        return 0, 0
    top = value.bit_length() - 1
    if top <= 23:
        return value << (23 - top), top - 30
    mantissa = rnd(value, top - 23)
    exponent = top - 30
    if mantissa == 1 << 24:
        mantissa = 1 << 23
        exponent += 1
    return mantissa, exponent


def leading_zeros(value, width):
    return width - value.bit_length()


def r_matrix(inv, sat_hits, na=4):
    r_mat = [[(0, 0)] * 4 for _ in range(4)]
    for k in range(4):
        r_mat[k][k] = (inv.diag[k], 0)
    for (row, col), (re, im) in zip(PAIRS, inv.off):
        r_mat[row][col] = (re, im)
        negated = -im
        if negated > (1 << 23) - 1:
            negated = (1 << 23) - 1
            # Report only a clip that lands in the row of an active stream
            if col < na:
                sat_hits.append("wgen")
        r_mat[col][row] = (re, negated)
    return r_mat


def stream_codes(diag, load_mant, load_exp, e_r, sat_hits):
    """Return (sinr code before the clamp, gain code) of one stream."""
    if diag <= 0 or load_mant == 0:
        return CODE_MAX, C_CODE_MIN

    # Normalized mantissas and their product
    ld = leading_zeros(diag, 24)
    lq = leading_zeros(load_mant, 24)
    p = (load_mant << lq) * (diag << ld)
    x = load_exp + e_r - lq - ld
    top = (p >> 47) & 1
    mm, em = (p >> 32, x + 2) if top else (p >> 31, x + 1)

    # MSE of one or more
    if x >= 0 or (x == -1 and top):
        sat_hits.append("wgen")
        return 0, C_CODE_MAX

    # One minus MSE on the full product, 40 fraction bits
    shift = 6 - x
    u = (1 << 40) - (p >> shift if shift < 48 else 0)
    lu = leading_zeros(u, 41)
    u16 = (u << lu) >> 25
    eu = 1 - lu

    rm = lgm_recip(mm, 16, 16, 10)
    ru = lgm_recip(u16, 16, 16, 10)

    # SINR from (1 - MSE) / MSE
    ps = u16 * rm
    if (ps >> 31) & 1:
        e = eu - em + 11
        f = (ps >> 24) & 0x7F
    else:
        e = eu - em + 10
        f = (ps >> 23) & 0x7F
    if e <= 0:
        sinr = 0
    elif e >= 32:
        sinr = CODE_MAX
    else:
        sinr = e * 128 + f
    return sinr, c_code(mm, em, ru, eu, sat_hits)


def c_code(mm, em, ru, eu, sat_hits):
    # c = MSE / (1 - MSE) from the 10-bit tops of mm and ru
    pc = (mm >> 6) * (max(ru, 1 << 15) >> 6)
    if (pc >> 19) & 1:
        e, f = em - eu + 17, (pc >> 12) & 0x7F
    else:
        e, f = em - eu + 16, (pc >> 11) & 0x7F
    if e >= 32:
        sat_hits.append("wgen")
        return C_CODE_MAX
    if e <= 0:
        return C_CODE_MIN
    return (e << 7) + f


def weights(inv, hn, tone_exp, s_used, nstreams, num_chains, sinr_min, sinr_max):
    """Weight word of one tone from R, the normalized H and the loading."""
    word = WeightWord()
    sat_hits = []
    na = nstreams
    if inv.invalid or na == 0:
        return word
    word.ill_cond = inv.ill_cond
    word.det_floored = inv.det_floored
    r_mat = r_matrix(inv, sat_hits, na)

    # G = R conj(H) with masked rows and columns
    parts = []
    products = [[(0, 0)] * 8 for _ in range(4)]
    for k in range(4):
        for r in range(8):
            g_re = 0
            g_im = 0
            if k < na and r < num_chains:
                for l in range(na):
                    rr, ri = r_mat[k][l]
                    hr, hi = hn[r][l]
                    g_re += rr * hr + ri * hi
                    g_im += ri * hr - rr * hi
            products[k][r] = (g_re, g_im)
            parts += [g_re, g_im]

    # Tone scale and row shifts
    if any(parts):
        c = min(43 - sig(v) for v in parts)
        for k in range(4):
            row = parts[16 * k:16 * k + 16]
            c_k = min(43 - sig(v) for v in row) if any(row) else 43
            word.row_shift[k] = min(c_k - c, ROW_SHIFT_MAX)

        def mantissa(value, shift):
            if shift <= 0:
                return value << -shift
            rounded = min(rnd(value, shift), 8191)
            # A part below -1/2 never rounds onto -1/2, which breaks the bit rule
            if rounded == -4096 and value < -(4096 << shift):
                rounded = -4097
            return rounded

        word.w = [[(mantissa(re, 29 - c - word.row_shift[k]), mantissa(im, 29 - c - word.row_shift[k]))
                   for re, im in products[k]] for k in range(4)]
        exponent = inv.exponent - tone_exp + 4 - c
        if exponent < -128 or exponent > 127:
            sat_hits.append("wgen")
            exponent = max(-128, min(127, exponent))
        word.exponent = exponent

    # SINR and gain per active stream
    load_mant, load_exp = ufloat24(s_used)
    for k in range(na):
        sinr, gain = stream_codes(inv.diag[k], load_mant, load_exp, inv.exponent, sat_hits)
        sinr = min(max(sinr, sinr_min), sinr_max)
        if inv.det_floored:
            sinr = sinr_min
        word.sinr[k] = sinr
        word.gain[k] = (word.row_shift[k] << GAIN_SHIFT) + gain
    word.saturated = bool(sat_hits)
    return word
