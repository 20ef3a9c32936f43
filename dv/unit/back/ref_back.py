#!/usr/bin/env python3
# Equalizer and demapper reference
import math
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from arith_back import reason_is_erasure, reason_merge  # noqa: E402

REASON_OK = 0
REASON_ILL_COND = 1
REASON_FLUSH = 2
REASON_DESC_ERROR = 3
REASON_EST_MISSING = 5
REASON_NO_RU = 7

# Reasons with which a tone reads no weight word
REASONS_NO_READ = (3, 4, 5)

MAX_CHAINS = 8
MAX_STREAMS = 4

# Ceiling of SINR times LLR_SCALE / 256 on ill-conditioned tones, as a power of two
LLR_CEILING_EXP = 6

# Ceiling exponent of every tone by n
CEILING_EXP = {1: 8, 2: 9, 3: 10, 4: 11, 5: 12, 6: 13, 7: 13, 8: 14, 9: 15, 10: 15, 11: 16, 12: 16}

# n: (m_i, m_q, inv_a, a2_mant, a2_shift)
AXIS_TABLE = {
    1: (1, 0, 4096, 32768, 0),
    2: (1, 1, 5793, 32768, 1),
    3: (2, 1, 10033, 43691, 3),
    4: (2, 2, 12953, 52429, 4),
    5: (3, 2, 20886, 40330, 5),
    6: (3, 3, 26545, 49932, 6),
    7: (4, 3, 42171, 39569, 7),
    8: (4, 4, 53405, 49345, 8),
    9: (5, 4, 84540, 39383, 9),
    10: (5, 5, 106968, 49200, 10),
    11: (6, 5, 169180, 39337, 11),
    12: (6, 6, 214014, 49164, 12),
}


def rnd(x, k):
    return (x + (1 << (k - 1))) >> k


def shift(x, d):
    return x << d if d >= 0 else rnd(x, -d)


def bitlen(x):
    return x.bit_length()


class Sat:
    """Collects saturation events of one tone."""

    def __init__(self):
        self.hit = False

    def clip(self, x, width):
        low = -(1 << (width - 1))
        high = (1 << (width - 1)) - 1
        if x > high:
            self.hit = True
            return high
        if x < low:
            self.hit = True
            return low
        return x


def float12_value(code):
    e = code >> 7
    f = code & 0x7F
    if e == 0:
        return 0.0
    return (1 + f / 128) * 2.0 ** (e - 11)


def float12_encode(value):
    """Nearest 12-bit float, clamped to the representable range."""
    if value <= 0:
        return 0
    e = math.floor(math.log2(value)) + 11
    f = round((value / 2.0 ** (e - 11) - 1) * 128)
    if f == 128:
        f = 0
        e += 1
    if e < 1:
        return 1 << 7
    if e > 31:
        return (31 << 7) | 127
    return (e << 7) | f


def recip16(x):
    """lgm_recip with IW = OW = 16 and SEEDW = 10."""
    assert 1 << 15 <= x < 1 << 16
    index = (x >> 5) & 0x3FF
    denominator = (1 << 11) + 2 * index + 1
    seed = ((1 << 25) + denominator) // (2 * denominator)
    product = x * seed
    corr = (((1 << 29) - product + (1 << 9)) >> 10) & ((1 << 19) - 1)
    result = (seed * corr + (1 << 14)) >> 15
    return min(result, (1 << 16) - 1)


# Equalizer


def derate_sinr(code, derate):
    """SINR code lowered by a derate of 0 to 256, 256 being one."""
    e_s = code >> 7
    if derate == 256 or e_s == 0:
        return code
    product = (128 + (code & 0x7F)) * derate
    if product == 0:
        return 0
    n = product.bit_length()
    mantissa = product >> (n - 8)
    exponent = e_s + n - 16
    if exponent <= 0:
        return 0
    return (exponent << 7) | (mantissa - 128)


def gain_factor(gain):
    """Row shift delta, exponent t and factor M of a gain field, with M * 2^(t - 16) = 1 + c."""
    delta = gain >> 12
    e_c = (gain >> 7) & 0x1F
    m_c = 128 + (gain & 0x7F)
    if e_c == 0:
        return delta, 0, 0
    if e_c <= 16:
        return delta, 0, (1 << 16) + ((m_c << e_c) >> 8)
    return delta, e_c - 16, (m_c << 8) + (1 << (32 - e_c))


def scale_xhat(acc_re, acc_im, exponent, gain, sat):
    """Tone exponent, row shift and unbiasing gain in one scaling of the exact product."""
    delta, t, factor = gain_factor(gain)
    if factor == 0:
        return 0, 0
    d = exponent + t - delta - 32
    return sat.clip(shift(acc_re * factor, d), 16), sat.clip(shift(acc_im * factor, d), 16)


def equalize(job, word, invalid, tag, num_chains=8, num_streams=4):
    """Returns (reason, x_hat list of (i, q), sinr list, saturated)."""
    sat = Sat()

    # Rotation factor
    pc, ps = job["phase"]
    cr, ci = job["corr"]
    rot_re = sat.clip(rnd(pc * cr - ps * ci, 14), 18)
    rot_im = sat.clip(rnd(pc * ci + ps * cr, 14), 18)

    # Rotation, mask, whitening
    v = []
    for r in range(MAX_CHAINS):
        if r >= num_chains or not (tag["chain_mask"] >> r) & 1:
            v.append((0, 0))
            continue
        yi, yq = job["y"][r]
        zr = sat.clip(rnd(yi * rot_re - yq * rot_im, 15), 18)
        zi = sat.clip(rnd(yi * rot_im + yq * rot_re, 15), 18)
        scale = tag["scale"][r]
        v.append((sat.clip(rnd(zr * scale, 15), 18), sat.clip(rnd(zi * scale, 15), 18)))

    # Reasons
    word_reason = REASON_EST_MISSING if (invalid or not word["valid"]) else word["reason"]
    if word["ill_cond"]:
        word_reason = reason_merge(word_reason, REASON_ILL_COND)
    reason = reason_merge(job["reason"], word_reason)

    exponent = word["exponent"]
    x_hat = []
    sinr = []
    for k in range(MAX_STREAMS):
        if k >= num_streams:
            x_hat.append((0, 0))
            sinr.append(0)
            continue
        acc_re = 0
        acc_im = 0
        for r in range(num_chains):
            wi, wq = word["w"][8 * k + r]
            vi, vq = v[r]
            acc_re += sat.clip(wi * vi - wq * vq, 32)
            acc_im += sat.clip(wi * vq + wq * vi, 32)
        xr, xi = scale_xhat(acc_re, acc_im, exponent, word["gain"][k], sat)
        if reason_is_erasure(reason) or k >= job["nstreams"]:
            xr = xi = 0
            sinr.append(0)
        else:
            sinr.append(derate_sinr(word["sinr"][k], job.get("derate", 256)))
        x_hat.append((xr, xi))
    return reason, x_hat, sinr, sat.hit


# Demapper


def fold_axis(x, m, inv_a):
    """Returns the list of (t_j, Q_j) of an axis with m bits."""
    limit = ((1 << m) - 1) << 10
    u = max(-limit, min(limit, rnd(x * inv_a, 14)))
    t = [u]
    for j in range(1, m):
        t.append((1 << (m - j + 10)) - abs(t[-1]))
    eps = abs(abs(t[-1]) - (1 << 10))
    out = []
    for tj in t:
        q = (abs(tj) + (1 << 10)) ** 2 - eps * eps
        h = abs(tj) >> 11
        assert q == (h + 1) * (abs(tj) - (h << 10)) << 12, "metric identity"
        out.append((tj, q))
    return out


def ceiling_exp(n, ill):
    return min(CEILING_EXP[n], LLR_CEILING_EXP) if ill else CEILING_EXP[n]


def llr_scale_factor(sinr, ill, cfg, n):
    """Returns (C, sh, held at the ceiling) or None when the stream's LLRs are zero."""
    e_s = sinr >> 7
    if e_s == 0:
        return None
    m_s = 128 + (sinr & 0x7F)
    g = cfg["ill_derate"] if ill else 256
    a2_mant, a2_shift = AXIS_TABLE[n][3], AXIS_TABLE[n][4]
    x = m_s * g * cfg["llr_scale"]
    if x == 0:
        return None

    # Hold the stream at the ceiling of its n, the lower one on a flagged tone
    ce = ceiling_exp(n, ill)
    held = bitlen(x) + e_s >= 35 + ce
    if held:
        x = 1 << 31
        e_s = ce + 3
    p = x * a2_mant
    length = bitlen(p)
    c = p >> (length - 12)
    sh = 81 + a2_shift - e_s - length
    return c, sh, held


def llr_value(c, sh, q, t):
    product = c * q
    mag = product >> sh if sh >= 0 else product << -sh
    if t > 0:
        return -min(mag, 128)
    return min(mag, 127)


def demap(tone, cfg, num_streams=4, ceilings=None):
    """Returns (tdata int, tuser int, tlast), and counts the streams held at the ceiling by reason."""
    n = min(tone["bits_m1"], 11) + 1
    no_ru = tone["nstreams"] == 0 or tone["reason"] == REASON_DESC_ERROR
    m_i, m_q, inv_a = AXIS_TABLE[n][0], AXIS_TABLE[n][1], AXIS_TABLE[n][2]
    ill = tone["reason"] == REASON_ILL_COND
    tdata = 0
    if not no_ru and not reason_is_erasure(tone["reason"]):
        for k in range(min(num_streams, tone["nstreams"])):
            scale = llr_scale_factor(tone["sinr"][k], ill, cfg, n)
            if scale is None:
                continue
            c, sh, held = scale
            if held and ceilings is not None:
                ceilings[tone["reason"]] += 1
            xr, xi = tone["x_hat"][k]
            lanes = [llr_value(c, sh, q, t) for t, q in fold_axis(xr, m_i, inv_a)]
            if m_q:
                lanes += [llr_value(c, sh, q, t) for t, q in fold_axis(xi, m_q, inv_a)]
            for b, value in enumerate(lanes):
                tdata |= (value & 0xFF) << (96 * k + 8 * b)
    if no_ru:
        ru = mask = bits = 0
    else:
        ru = tone["ru"]
        mask = ((1 << tone["nstreams"]) - 1) & ((1 << num_streams) - 1)
        bits = n
    tuser = (ru | mask << 4 | tone["reason"] << 8 | bits << 12 | tone["tag"] << 16
             | tone["symbol"] << 20 | tone["tone"] << 32)
    return tdata, tuser, tone["last"]


class Summary:
    """Per-RU SINR summary of symbol 0."""

    def __init__(self, num_streams=4):
        self.num_streams = num_streams
        self.restart()
        self.sat_count = 0

    def restart(self):
        self.sums = [0] * MAX_STREAMS
        self.count = 0

    def mean(self, total):
        if self.count == 0 or total == 0:
            return 0
        count_len = bitlen(self.count)
        r = recip16(self.count << (16 - count_len))
        sum_len = bitlen(total)
        mant = total >> (sum_len - 16) if sum_len >= 16 else total << (16 - sum_len)
        ratio = mant * r
        ratio_len = bitlen(ratio)
        f = (ratio >> (ratio_len - 8)) - 128
        e = ratio_len + sum_len - count_len - 38
        if e < 1:
            self.sat_count += 1
            return 1 << 7
        if e > 31:
            self.sat_count += 1
            return (31 << 7) | 127
        return (e << 7) | f

    def tone(self, tone):
        """Returns the summary beat (tdata, tlast) closed by this tone, if any."""
        beat = None
        if tone["sinr_first"] and not reason_is_erasure(tone["reason"]):
            for k in range(min(self.num_streams, MAX_STREAMS)):
                code = tone["sinr"][k]
                if code >> 7:
                    self.sums[k] += (128 + (code & 0x7F)) << ((code >> 7) - 1)
            self.count += 1
        if tone["sinr_first"] and tone["ru_last"] and tone["reason"] != REASON_DESC_ERROR:
            data = tone["tag"] | tone["ru"] << 4
            for k in range(MAX_STREAMS):
                data |= self.mean(self.sums[k]) << (8 + 12 * k)
            beat = (data, tone["pkt_last_ru"])
        if tone["ru_last"] or tone["last"]:
            self.restart()
        return beat


def selftest():
    """Checks the folded metric against a direct max-log search, and the ceiling table."""
    import random

    # Derive each ceiling exponent from the spacing, floor(log2(2^11 / (a (1 + 4 a))))
    for n in range(1, 13):
        m_i, m_q = AXIS_TABLE[n][:2]
        a = math.sqrt(3 / (4 ** m_i + 4 ** m_q - 2))
        assert CEILING_EXP[n] == math.floor(math.log2(2 ** 11 / (a * (1 + 4 * a)))), n
    print("ref_back: ceiling exponents match the spacing of every constellation")

    rng = random.Random(7)
    for n in range(1, 13):
        m_i, m_q, inv_a = AXIS_TABLE[n][:3]
        for m in {m_i, m_q} - {0}:
            points = [2 * i - (1 << m) + 1 for i in range(1 << m)]
            labels = [i ^ (i >> 1) for i in range(1 << m)]
            for _ in range(300):
                x = rng.randrange(-(1 << 14), 1 << 14)
                folded = fold_axis(x, m, inv_a)
                limit = ((1 << m) - 1) << 10
                u = max(-limit, min(limit, rnd(x * inv_a, 14)))
                for j, (t, q) in enumerate(folded):
                    bit = m - 1 - j
                    d0 = min((u - (p << 10)) ** 2 for p, lab in zip(points, labels) if not (lab >> bit) & 1)
                    d1 = min((u - (p << 10)) ** 2 for p, lab in zip(points, labels) if (lab >> bit) & 1)
                    assert d1 - d0 == (q if t <= 0 else -q), (n, m, x, j)
    print("ref_back: metric matches the direct max-log search")


if __name__ == "__main__":
    selftest()
