# Equalizer and demapper arithmetic

import math

import arith_wgen
from arith_common import lgm_recip
from fixed import bitlen, rnd, shift_by

REASON_ILL_COND = 1

# Ceiling of rho * llr_scale / 256 on ill-conditioned tones, 2^6
LLR_CEILING_EXP = 6

# Ceiling exponent of every tone by bits per symbol, floor(log2(2^11 / (a (1 + 4 a))))
CEILING_EXP = {1: 8, 2: 9, 3: 10, 4: 11, 5: 12, 6: 13, 7: 13, 8: 14, 9: 15, 10: 15, 11: 16, 12: 16}


def reason_is_erasure(reason):
    return reason > 1


def reason_merge(a, b):
    if a > 1 and b > 1:
        return min(a, b)
    if a > 1:
        return a
    if b > 1:
        return b
    return a | b


def axis_bits(bits):
    return (bits + 1) // 2, bits // 2


def constellation(bits):
    """Return (inv_a, a2_mant, a2_shift) for the given bits per symbol."""
    m_i, m_q = axis_bits(bits)
    count_q = 2 ** m_q if m_q else 1
    a_sq = 3.0 / (4 ** m_i + count_q ** 2 - 2)
    a = math.sqrt(a_sq)
    inv_a = int(math.floor(4096 / a + 0.5))
    a2_shift = math.ceil(-math.log2(a_sq))
    a2_mant = int(math.floor(a_sq * 2 ** (15 + a2_shift) + 0.5))
    return inv_a, a2_mant, a2_shift


CONSTELLATION = {bits: constellation(bits) for bits in range(1, 13)}


def equalize(y, phase, corr, scale, chain_active, weights, exponent, gain, sat_hits):
    """Return the Q12 unbiased estimates x[k] as (re, im) for the four streams.

    y holds eight (re, im) samples, weights[k][r] the 14-bit (re, im) mantissas and gain four 16-bit gain fields.
    """
    product = (phase[0] * corr[0] - phase[1] * corr[1], phase[0] * corr[1] + phase[1] * corr[0])
    rot = (_sat(rnd(product[0], 14), 18, sat_hits), _sat(rnd(product[1], 14), 18, sat_hits))

    v = []
    for r in range(8):
        if not chain_active[r]:
            v.append((0, 0))
            continue
        p = (y[r][0] * rot[0] - y[r][1] * rot[1], y[r][0] * rot[1] + y[r][1] * rot[0])
        z = (_sat(rnd(p[0], 15), 18, sat_hits), _sat(rnd(p[1], 15), 18, sat_hits))
        v.append((_sat(rnd(z[0] * scale[r], 15), 18, sat_hits), _sat(rnd(z[1] * scale[r], 15), 18, sat_hits)))

    out = []
    for k in range(4):
        acc_re = 0
        acc_im = 0
        for r in range(8):
            w = weights[k][r]
            acc_re += _sat(w[0] * v[r][0] - w[1] * v[r][1], 32, sat_hits)
            acc_im += _sat(w[0] * v[r][1] + w[1] * v[r][0], 32, sat_hits)
        delta = gain[k] >> arith_wgen.GAIN_SHIFT
        e_c = (gain[k] >> 7) & 0x1F
        m_c = 128 + (gain[k] & 0x7F)
        if e_c == 0:
            out.append((0, 0))
            continue

        # Form 1 + c as M * 2^(t - 16)
        if e_c <= 16:
            t = 0
            m = (1 << 16) + (m_c << (e_c - 8) if e_c >= 8 else m_c >> (8 - e_c))
        else:
            t = e_c - 16
            m = (m_c << 8) + (1 << (32 - e_c))

        # Scale by the tone exponent, the row shift and the gain at once
        shift = exponent + t - delta - 32
        out.append((_sat(shift_by(acc_re * m, shift), 16, sat_hits),
                    _sat(shift_by(acc_im * m, shift), 16, sat_hits)))
    return out


def derate_sinr(code, derate):
    """SINR code scaled by derate / 256, truncated, zero once its exponent would reach zero."""
    e_s = (code >> 7) & 0x1F
    if derate == 256 or e_s == 0:
        return code
    product = (128 + (code & 0x7F)) * derate
    if product == 0:
        return 0
    length = bitlen(product)
    exponent = e_s + length - 16
    if exponent <= 0:
        return 0
    return (exponent << 7) | ((product >> (length - 8)) - 128)


def _sat(value, width, sat_hits, unit="eq"):
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high:
        sat_hits.append(unit)
        return high
    if value < low:
        sat_hits.append(unit)
        return low
    return value


def axis_llrs(value, bits, inv_a, scale_c, shift):
    count = 1 << bits
    limit = (count - 1) << 10
    u = max(-limit, min(limit, rnd(value * inv_a, 14)))
    t = [u]
    for j in range(1, bits):
        t.append((1 << (bits - j + 10)) - abs(t[-1]))
    e = abs(abs(t[-1]) - (1 << 10))
    out = []
    for j in range(bits):
        q = (abs(t[j]) + (1 << 10)) ** 2 - e * e
        product = scale_c * q
        mag = product >> shift if shift >= 0 else product << -shift
        out.append(min(mag, 127) if t[j] <= 0 else -min(mag, 128))
    return out


def llr_scale(sinr_word, derate, llr_scale_reg, bits, ill_cond=False):
    e_s = (sinr_word >> 7) & 0x1F
    m_s = 128 + (sinr_word & 0x7F)
    _, a2_mant, a2_shift = CONSTELLATION[bits]
    scaled = m_s * derate * llr_scale_reg
    if e_s == 0 or scaled == 0:
        return None

    # Hold the stream at its ceiling, exactly
    ceiling = min(CEILING_EXP[bits], LLR_CEILING_EXP) if ill_cond else CEILING_EXP[bits]
    if bitlen(scaled) + e_s >= 35 + ceiling:
        scaled = 1 << 31
        e_s = ceiling + 3
    product = scaled * a2_mant
    length = bitlen(product)
    scale_c = product >> (length - 12) if length >= 12 else product << (12 - length)
    return scale_c, 81 + a2_shift - e_s - length


def demap(x_hat, sinr, reason, nstreams, bits, ill_derate, llr_scale_reg):
    """Return lanes[k][b] of signed LLRs for four streams."""
    lanes = [[0] * 12 for _ in range(4)]
    if reason_is_erasure(reason) or bits < 1:
        return lanes
    inv_a = CONSTELLATION[bits][0]
    m_i, m_q = axis_bits(bits)
    derate = ill_derate if reason == REASON_ILL_COND else 256
    for k in range(nstreams):
        scale = llr_scale(sinr[k], derate, llr_scale_reg, bits, reason == REASON_ILL_COND)
        if scale is None:
            continue
        values = axis_llrs(x_hat[k][0], m_i, inv_a, *scale)
        if m_q:
            values += axis_llrs(x_hat[k][1], m_q, inv_a, *scale)
        lanes[k][:bits] = values
    return lanes


class SinrSummary:
    def __init__(self):
        self.reset()

    def reset(self):
        self.sums = [0, 0, 0, 0]
        self.count = 0

    def add(self, sinr, reason, first):
        if not first or reason_is_erasure(reason):
            return
        for k in range(4):
            e_s = (sinr[k] >> 7) & 0x1F
            if e_s:
                self.sums[k] += (128 + (sinr[k] & 0x7F)) << (e_s - 1)
        self.count += 1

    def means(self, sat_hits):
        out = []
        for total in self.sums:
            if self.count == 0 or total == 0:
                out.append(0)
                continue
            normalized = self.count << (16 - bitlen(self.count))
            recip = lgm_recip(normalized, 16, 16, 10)
            mantissa = total << (16 - bitlen(total)) if bitlen(total) <= 16 else total >> (bitlen(total) - 16)
            product = mantissa * recip
            fraction = (product >> (bitlen(product) - 8)) - 128
            exponent = bitlen(product) + bitlen(total) - bitlen(self.count) - 38
            if exponent < 1:
                exponent, fraction = 1, 0
                sat_hits.append("demap")
            elif exponent > 31:
                exponent, fraction = 31, 127
                sat_hits.append("demap")
            out.append((exponent << 7) | fraction)
        return out
