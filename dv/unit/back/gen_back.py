#!/usr/bin/env python3
# Stimulus and expected beats for the back-end testbench
import argparse
import math
import os
import random

import numpy as np

import ref_back as ref

JOB_W = 380
WORD_W = 1024
TAG_W = 256
CFG_W = 212


def pack(fields):
    """Packs (value, width) pairs, first pair at the MSB."""
    value = 0
    for field, width in fields:
        value = (value << width) | (field & ((1 << width) - 1))
    return value


def pack_job(job):
    y = 0
    for r in reversed(range(8)):
        yi, yq = job["y"][r]
        y = (y << 32) | ((yq & 0xFFFF) << 16) | (yi & 0xFFFF)
    return pack([
        (job["last"], 1), (job["sinr_first"], 1), (job["ru_last"], 1), (job["pkt_last_ru"], 1),
        (job["reason"], 4), (job["ctx"], 3), (job["bank"], 1), (job["ru"], 4),
        (job["nstreams"], 3), (job["bits_m1"], 4), (job["tag"], 4), (job["symbol"], 12),
        (job["tone"], 12), (job["phase"][1], 16), (job["phase"][0], 16), (job["corr"][1], 16),
        (job["corr"][0], 16), (job["derate"], 9), (y, 256)])


def pack_word(word):
    w = 0
    for index in reversed(range(32)):
        wi, wq = word["w"][index]
        w = (w << 28) | ((wq & 0x3FFF) << 14) | (wi & 0x3FFF)
    gain = 0
    sinr = 0
    for k in reversed(range(4)):
        gain = (gain << 16) | word["gain"][k]
        sinr = (sinr << 12) | word["sinr"][k]
    return pack([(0, 1), (word["valid"], 1), (0, 1), (word["ill_cond"], 1),
                 (word["reason"], 4), (word["exponent"], 8), (gain, 64), (sinr, 48), (w, 896)])


def pack_tag(tag):
    scale = 0
    for r in reversed(range(8)):
        scale = (scale << 16) | tag["scale"][r]
    return pack([(1, 1), (0, 4), (0, 13), (tag["chain_mask"], 8), (0, 2), (0, 2), (0, 2),
                 (scale, 128), (0, 96)])


def pack_cfg(cfg):
    return pack([(0, 164), (cfg["ill_derate"], 8), (cfg["llr_scale"], 16), (0, 24)])


def zero_word(reason=0, valid=1):
    return {"valid": valid, "ill_cond": 0, "reason": reason, "exponent": 0,
            "gain": [0] * 4, "sinr": [0] * 4, "w": [(0, 0)] * 32}


def q(value, bits, frac):
    limit = 1 << (bits - 1)
    return max(-limit, min(limit - 1, int(round(value * (1 << frac)))))


# Tone exponents of the scaling case, from one end of the word's range to the other
SCALING_EXPONENTS = [-128, -30, -8, -3, 0, 4, 9, 14, 19, 24, 29, 33, 60, 127]
SCALING_KINDS = ["tie_pos", "tie_neg", "sat_pos", "sat_neg", "top_tie", "bottom_tie"]
SCALE_OFFSET = 32
# Largest product mantissa whose rounded result stays within 16 bits at a tie
TIE_LIMIT = 65533


def scaling_reach(chains):
    """Largest |acc| that scaling_row can reach with this many chains."""
    return (chains - 1) * 8191 * 2 ** 15 if chains > 1 else 40955


def scaling_target(rng, exponent, gain, kind, reach):
    """acc and c fraction for one stream of the scaling case, or None when the kind is out of reach.

    gain holds the row shift and the c exponent, and the fraction is searched for a factor M
    that allows the kind.
    """
    if (gain >> 7) & 0x1F == 0:
        return rng.randrange(-reach, reach + 1), rng.randrange(128)
    fractions = rng.sample(range(128), 128)
    if kind in ("sat_pos", "sat_neg"):
        sign = 1 if kind == "sat_pos" else -1
        return sign * rng.randrange(reach // 2, reach + 1), fractions[0]
    for fraction in fractions:
        delta, t, factor = ref.gain_factor(gain | fraction)
        d = exponent + t - delta - SCALE_OFFSET
        if kind in ("tie_pos", "tie_neg"):
            if d >= 0:
                return None
            n = -d

            # Put the odd part of M times an odd q above n - 1 zero bits of the product
            zeros = (factor & -factor).bit_length() - 1
            odd = factor >> zeros
            if zeros > n - 1:
                continue
            base = 1 << (n - 1 - zeros)
            q_max = min(reach // base, TIE_LIMIT // odd)
            if q_max < 1:
                continue
            q = rng.randrange(1, q_max + 1) | 1
            if q > q_max:
                q -= 2
            sign = 1 if kind == "tie_pos" else -1
            return sign * q * base, fraction

        # A tie that rounds onto the clip limit, above it at the top and exactly on it at the bottom
        if d < 0:
            n = -d
            product = 65535 << (n - 1) if kind == "top_tie" else -(65537 << (n - 1))
        elif d <= 8:
            product = 1 << (15 - d) if kind == "top_tie" else -(1 << (15 - d))
        else:
            return None
        if product % factor == 0 and abs(product // factor) <= reach:
            return product // factor, fraction
    return None


def split_coarse(total, chains):
    """Splits total over chains parts of -8192 to 8191."""
    parts = []
    for _ in range(chains):
        part = max(-8192, min(8191, total))
        parts.append(part)
        total -= part
    assert total == 0
    return parts


def scaling_row(acc_re, acc_im, chains):
    """Weights of one stream that give exactly acc_re and about acc_im from the scaling samples.

    Every chain but the last sees -32768 and the last sees 1 - 4j, so acc_re is -2^15 times the
    coarse sum of real weights plus the last chain's real weight plus 4 times its imaginary one.
    """
    coarse = chains - 1
    fine_re = acc_re - (acc_re + 2 ** 14) // 2 ** 15 * 2 ** 15 if coarse else acc_re
    w_q = (fine_re + 2) // 4
    w_i = fine_re - 4 * w_q
    fine_im = w_q - 4 * w_i
    row = [(0, 0)] * 8
    if coarse:
        sum_re = (fine_re - acc_re) // 2 ** 15
        sum_im = -((acc_im - fine_im + 2 ** 14) // 2 ** 15)
        sum_im = max(-8192 * coarse, min(8191 * coarse, sum_im))
        for r, parts in enumerate(zip(split_coarse(sum_re, coarse), split_coarse(sum_im, coarse))):
            row[r] = parts
    row[chains - 1] = (w_i, w_q)
    return row


def scaling_samples(chains):
    return [(-32768, 0)] * (chains - 1) + [(1, -4)] + [(0, 0)] * (8 - chains)


# Samples and word fields that make x_hat equal the weight sum w_0 + 8192 w_1 exactly
# The c code of one (e_c = 17, f_c = 0) is the one whose M is a power of two, 2^16 with t = 1.
DIRECT_SAMPLES = [(1, 0), (8192, 0)] + [(0, 0)] * 6
DIRECT_GAIN = 17 << 7
DIRECT_EXPONENT = SCALE_OFFSET - 16 - 1


def direct_weights(x_i, x_q):
    """Weights of chains 0 and 1 that give the symbol estimate x_i + j x_q under DIRECT_SAMPLES."""
    high_i = (x_i + 4096) // 8192
    high_q = (x_q + 4096) // 8192
    return [(x_i - 8192 * high_i, x_q - 8192 * high_q), (high_i, high_q)] + [(0, 0)] * 6


def c_code(mse):
    """c code of the unbiasing gain 1 / (1 - MSE), c = MSE / (1 - MSE) truncated to 7 fraction bits."""
    c = mse / (1 - mse) if mse < 1 else math.inf
    if c <= 0:
        return 128
    if c == math.inf:
        return 4095
    e = math.floor(math.log2(c)) + 17
    if e <= 0:
        return 128
    if e >= 32:
        return 4095
    return (e << 7) | min(127, int((c / 2.0 ** (e - 17) - 1) * 128))


def ceiling_first(cfg, n, ill):
    """First SINR code that takes the LLR ceiling of n bits per symbol under a context, or None."""
    derate = cfg["ill_derate"] if ill else 256
    ceiling = ref.ceiling_exp(n, ill)
    for code in range(128, 4096):
        x = (128 + (code & 0x7F)) * derate * cfg["llr_scale"]
        if x and x.bit_length() + (code >> 7) >= 35 + ceiling:
            return code
    return None


def ceiling_codes(cfg, n, ill):
    """The code below the first that takes the ceiling, the first, the one above and the largest."""
    first = ceiling_first(cfg, n, ill)
    if first is None:
        return [0x200, 4093, 4094, 4095]
    return [max(128, first - 1), first, min(4095, first + 1), 4095]


class Builder:
    """Builds packets of jobs with weight words that match their channels."""

    def __init__(self, seed, chains, streams):
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        self.derate_rng = random.Random(f"derate_{seed}")
        self.chains = chains
        self.streams = streams
        self.jobs = []
        self.tags = []
        for _ in range(2):
            mask = (1 << chains) - 1
            if chains > 2 and self.rng.random() < 0.5:
                mask &= ~(1 << self.rng.randrange(chains))
            scales = [self.rng.choice([32768, self.rng.randrange(9000, 32768)]) for _ in range(8)]
            self.tags.append({"chain_mask": mask, "scale": scales})
        self.cfgs = []
        for ctx in range(5):
            self.cfgs.append({"llr_scale": self.rng.choice([256, 256, 128, 512, 77, 1000]),
                              "ill_derate": self.rng.choice([64, 128, 200, 255, 0])})
        self.cfgs[0] = {"llr_scale": 256, "ill_derate": 128}
        self.bit_errors = 0
        self.bit_count = 0
        self.scaling_missed = {}

    def mmse_word(self, h, tag, snr_db, nstreams, ill):
        """Float MMSE weights for the whitened channel, quantized into a word."""
        scale = np.array([tag["scale"][r] / 32768 for r in range(self.chains)])
        mask = np.array([(tag["chain_mask"] >> r) & 1 for r in range(self.chains)])
        hw = (scale * mask)[:, None] * h[:, :nstreams]
        s_ref = float(np.mean(np.abs(h) ** 2)) * 10 ** (-snr_db / 10)
        gram = hw.conj().T @ hw + s_ref * np.eye(nstreams)
        inverse = np.linalg.inv(gram)
        g = inverse @ hw.conj().T
        mse = s_ref * np.real(np.diag(inverse))
        word = zero_word()
        peak = max(np.max(np.abs(g.real)), np.max(np.abs(g.imag)))
        exponent = math.floor(math.log2(peak)) + 1
        exponent = max(-128, min(127, exponent))
        for k in range(nstreams):
            # Shift each row up to its own peak, by at most 9 bits, and carry the shift in its gain
            row_peak = max(np.max(np.abs(g[k].real)), np.max(np.abs(g[k].imag)), 2.0 ** (exponent - 20))
            delta = max(0, min(9, exponent - (math.floor(math.log2(row_peak)) + 1)))
            for r in range(self.chains):
                word["w"][8 * k + r] = (q(g[k, r].real * 2.0 ** (delta - exponent), 14, 13),
                                        q(g[k, r].imag * 2.0 ** (delta - exponent), 14, 13))
            word["sinr"][k] = ref.float12_encode(1 / mse[k] - 1)
            word["gain"][k] = (delta << 12) | c_code(mse[k])
        word["exponent"] = exponent
        word["ill_cond"] = ill
        return word, s_ref

    def random_word(self):
        """Arbitrary word fields to reach the clipping paths."""
        word = zero_word()
        word["exponent"] = self.rng.choice([-20, -3, 0, 5, 9, 14, 30, 120, -128])
        word["w"] = [(self.rng.randrange(-8192, 8192), self.rng.randrange(-8192, 8192))
                     for _ in range(32)]
        word["gain"] = [self.rng.randrange(0, 65536) for _ in range(4)]
        word["sinr"] = [self.rng.randrange(0, 4096) for _ in range(4)]
        word["ill_cond"] = self.rng.random() < 0.3
        return word

    def corner_value(self):
        """A 16-bit code near a rounding tie or the ends of the range, or any code."""
        if self.rng.random() < 0.6:
            return self.rng.choice([-32768, -32767, -16384, -8192, -1, 0, 1, 8192, 16383, 16384,
                                    32767])
        return self.rng.randrange(-32768, 32768)

    def packet(self, tag, ctx, bank, tones, symbols, rus, snr_db, phase_id=0, reason=0,
               stress=False, missing=0.0, cut=None, corners=False, derate=None, ill_share=0.15,
               sinr_codes=None):
        """rus: list of (start, length, nstreams, bits) in increasing tone order.

        sinr_codes, when given, replaces the SINR code of every stream with one drawn from it.
        """
        # Derate one packet in two, as a reuse packet that passed the detector
        if derate is None:
            derate = 256 if self.derate_rng.random() < 0.5 else self.derate_rng.randrange(16, 256)
        cover = {}
        for index, (start, length, nstreams, bits) in enumerate(rus):
            for t in range(start, start + length):
                cover[t] = (index, nstreams, bits, t == start + length - 1)
        last_ru = max(range(len(rus)), key=lambda i: rus[i][0]) if rus else -1
        channels = {}
        words = {}
        bank_tag = self.tags[bank]
        for t in range(tones):
            h = (self.np_rng.standard_normal((self.chains, 4))
                 + 1j * self.np_rng.standard_normal((self.chains, 4))) * 0.09
            channels[t] = h
            if t in cover:
                _, nstreams, bits, _ = cover[t]
                ill = self.rng.random() < ill_share
                if stress and self.rng.random() < 0.5:
                    words[t] = (self.random_word(), 0.0)
                else:
                    words[t] = self.mmse_word(h, bank_tag, snr_db, min(nstreams, self.streams), ill)
                if sinr_codes:
                    for k in range(min(nstreams, self.streams)):
                        words[t][0]["sinr"][k] = self.rng.choice(sinr_codes)
            else:
                words[t] = (zero_word(ref.REASON_NO_RU), 0.0)
        corr_angle = self.rng.uniform(-math.pi, math.pi)
        corr_mag = self.rng.uniform(0.8, 1.2)
        corr = (q(corr_mag * math.cos(corr_angle), 16, 14), q(corr_mag * math.sin(corr_angle), 16, 14))
        for symbol in range(symbols):
            theta = self.rng.uniform(-math.pi, math.pi)
            phase = (q(math.cos(theta), 16, 15), q(math.sin(theta), 16, 15))
            if corners:
                phase = (self.corner_value(), self.corner_value())
                corr = (self.corner_value(), self.corner_value())
                # The one factor that saturates, 2 in Q15 on the imaginary part
                if self.rng.random() < 0.1:
                    phase, corr = (-32768, -32768), (-32768, -32768)
            rotation = complex(phase[0] / 32768, phase[1] / 32768) * complex(corr[0] / 16384, corr[1] / 16384)
            sent_tones = cut if (cut is not None and symbol == symbols - 1) else tones
            for t in range(sent_tones):
                index, nstreams, bits, ru_end = cover.get(t, (0, 0, 1, False))
                word, s_ref = words[t]
                invalid = self.rng.random() < missing
                job = {"last": int(symbol == symbols - 1 and t == sent_tones - 1),
                       "sinr_first": int(symbol == 0), "ru_last": int(symbol == 0 and ru_end),
                       "pkt_last_ru": int(symbol == 0 and ru_end and index == last_ru),
                       "reason": reason if t in cover or reason else 0,
                       "ctx": ctx, "bank": bank, "ru": index if t in cover else 0,
                       "nstreams": nstreams if t in cover else 0,
                       "bits_m1": bits - 1, "tag": tag, "symbol": symbol, "tone": t,
                       "phase": phase, "corr": corr, "derate": derate, "phase_id": phase_id}
                # Transmit Gray PAM symbols through the channel
                y = np.zeros(self.chains, dtype=complex)
                sent = []
                if t in cover:
                    m_i, m_q = (bits + 1) // 2, bits // 2
                    spacing = math.sqrt(3 / ((1 << m_i) ** 2 + (1 << m_q) ** 2 - 2))
                    x = []
                    for k in range(nstreams):
                        i_index = self.rng.randrange(1 << m_i)
                        q_index = self.rng.randrange(1 << m_q)
                        sent.append((i_index ^ (i_index >> 1), q_index ^ (q_index >> 1), m_i, m_q))
                        x.append(complex(spacing * (2 * i_index - (1 << m_i) + 1),
                                         spacing * (2 * q_index - (1 << m_q) + 1)))
                    y = channels[t][:, :nstreams] @ np.array(x)
                    scale = np.array([bank_tag["scale"][r] / 32768 for r in range(self.chains)])
                    sigma = np.sqrt(s_ref / 2) / np.maximum(scale, 1e-3)
                    y = y + sigma * (self.np_rng.standard_normal(self.chains)
                                     + 1j * self.np_rng.standard_normal(self.chains))
                y = y / rotation if rotation else y
                samples = [(q(y[r].real, 16, 15), q(y[r].imag, 16, 15)) if r < self.chains else (0, 0)
                           for r in range(8)]
                if stress:
                    samples = [(self.rng.randrange(-32768, 32768), self.rng.randrange(-32768, 32768))
                               for _ in range(8)]
                job["y"] = samples
                job["word"] = word
                job["invalid"] = int(invalid)
                # Send a tone erased before equalization as the sequencer does, with zero samples
                # and rotation, and let it read no word
                if job["reason"] in ref.REASONS_NO_READ:
                    job["y"] = [(0, 0)] * 8
                    job["phase"] = (0, 0)
                    job["corr"] = (0, 0)
                    job["word"] = zero_word(valid=0)
                    job["invalid"] = 0
                job["sent"] = sent if not stress else []
                self.jobs.append(job)

    def scaling_packet(self, tag, ctx, bank, exponent, streams_plan):
        """One packet of directed tones for the combined scaling.

        streams_plan lists (gain, kind) per stream in tone order, with gain holding the row shift
        and the c exponent. Each tone has unit rotation,
        unit whitening and full chain masks, so v_r is y_r exactly.
        """
        reach = scaling_reach(self.chains)
        tones = [streams_plan[i:i + self.streams] for i in range(0, len(streams_plan), self.streams)]
        for t, plan in enumerate(tones):
            word = zero_word()
            word["exponent"] = exponent
            for k, (gain, kind) in enumerate(plan):
                target = scaling_target(self.rng, exponent, gain, kind, reach)
                if target is None:
                    target = (self.rng.randrange(-reach, reach + 1), self.rng.randrange(128))
                    self.scaling_missed[kind] = self.scaling_missed.get(kind, 0) + 1
                acc, fraction = target
                row = scaling_row(acc, -acc, self.chains)
                word["w"][8 * k:8 * k + 8] = row
                word["gain"][k] = gain | fraction
                word["sinr"][k] = self.rng.randrange(0x300, 0xC00)

                # Check the construction against the exact sum
                samples = scaling_samples(self.chains)
                got = sum(wi * yi - wq * yq for (wi, wq), (yi, yq) in zip(row, samples))
                assert got == acc, (acc, got)
            job = {"last": int(t == len(tones) - 1), "sinr_first": 1,
                   "ru_last": int(t == len(tones) - 1), "pkt_last_ru": int(t == len(tones) - 1),
                   "reason": 0, "ctx": ctx, "bank": bank, "ru": 0, "nstreams": self.streams,
                   "bits_m1": t % 12, "tag": tag, "symbol": 0, "tone": t,
                   "phase": (-32768, 0), "corr": (-16384, 0), "derate": 256, "phase_id": 0,
                   "y": scaling_samples(self.chains), "word": word, "invalid": 0, "sent": []}
            self.jobs.append(job)

    def ceiling_packet(self, tag, ctx, bank, rus):
        """One packet of directed tones around the LLR ceiling.

        rus lists (bits, tones) in tone order, and tones lists (ill, codes) with one SINR code per
        stream. Each axis of every stream lies a short way from a random decision boundary, where
        its LLR is small enough to show the scale.
        """
        t = 0
        for index, (bits, tones) in enumerate(rus):
            n = min(bits, 12)
            m_i, m_q, inv_a = ref.AXIS_TABLE[n][:3]
            spacing = 4096 / inv_a
            for position, (ill, codes) in enumerate(tones):
                ceiling = ref.ceiling_exp(n, ill)
                reach = max(16, min(1000, int(120 / (2.0 ** (ceiling - 8) * spacing * spacing))))
                word = zero_word()
                word["exponent"] = DIRECT_EXPONENT
                word["ill_cond"] = int(ill)
                for k in range(self.streams):
                    axis = []
                    for m in (m_i, m_q):
                        boundary = 2 * self.rng.randrange(-(1 << max(m - 1, 0)) + 1, 1 << max(m - 1, 0))
                        u = boundary * 1024 + self.rng.randrange(-reach, reach + 1)
                        axis.append(int(round(u * 4 * spacing)))
                    word["w"][8 * k:8 * k + 8] = direct_weights(*axis)
                    word["gain"][k] = DIRECT_GAIN
                    word["sinr"][k] = codes[k]
                last_tone = position == len(tones) - 1
                job = {"last": int(index == len(rus) - 1 and last_tone), "sinr_first": 1,
                       "ru_last": int(last_tone), "pkt_last_ru": int(index == len(rus) - 1 and last_tone),
                       "reason": 0, "ctx": ctx, "bank": bank, "ru": index, "nstreams": self.streams,
                       "bits_m1": bits - 1, "tag": tag, "symbol": 0, "tone": t,
                       "phase": (-32768, 0), "corr": (-16384, 0), "derate": 256, "phase_id": 0,
                       "y": DIRECT_SAMPLES, "word": word, "invalid": 0, "sent": []}
                self.jobs.append(job)
                t += 1

    def scaling_report(self):
        """Counts the ties, clips and shifts that the scaling tones reach, from the reference."""
        ties = set()
        clips = {1: 0, -1: 0}
        gains = set()
        zero_gain = 0
        bottom = 0
        for job in self.jobs:
            word = job["word"]
            for k in range(self.streams):
                delta, t, factor = ref.gain_factor(word["gain"][k])
                gains.add((word["gain"][k] >> 7) & 0x1F)
                samples = job["y"]
                for part in (0, 1):
                    acc = 0
                    for r in range(self.chains):
                        (wi, wq), (yi, yq) = word["w"][8 * k + r], samples[r]
                        acc += wi * yi - wq * yq if part == 0 else wi * yq + wq * yi
                    if factor == 0:
                        zero_gain += 1
                        continue
                    product = acc * factor
                    d = word["exponent"] + t - delta - SCALE_OFFSET
                    sat = ref.Sat()
                    sat.clip(ref.shift(product, d), 16)
                    if d < 0 and product % (1 << -d) == 1 << (-d - 1):
                        ties.add((-d, 1 if product > 0 else -1, sat.hit))
                        bottom += int(ref.shift(product, d) == -32768)
                    if sat.hit:
                        clips[1 if product > 0 else -1] += 1
        return ties, clips, gains, zero_gain, bottom

    def expected(self):
        """Runs the reference over the jobs, one summary per phase."""
        out = {0: {"eq": [], "llr": [], "sinr": []}, 1: {"eq": [], "llr": [], "sinr": []}}
        summaries = {0: ref.Summary(self.streams), 1: ref.Summary(self.streams)}
        erasures = [0] * 16
        self.ceilings = [0] * 16
        self.sat_tones = 0
        for job in self.jobs:
            phase = out[job["phase_id"]]
            reason, x_hat, sinr, saturated = ref.equalize(job, job["word"], job["invalid"],
                                                 self.tags[job["bank"]], self.chains, self.streams)
            self.sat_tones += int(saturated)
            tone = dict(job, reason=reason, x_hat=x_hat, sinr=sinr)
            eq_value = reason
            for k in reversed(range(4)):
                eq_value = (eq_value << 12) | sinr[k]
            for k in reversed(range(4)):
                eq_value = (eq_value << 32) | ((x_hat[k][1] & 0xFFFF) << 16) | (x_hat[k][0] & 0xFFFF)
            phase["eq"].append(eq_value)
            tdata, tuser, tlast = ref.demap(tone, self.cfgs[job["ctx"]], self.streams, self.ceilings)
            phase["llr"].append((tlast << 428) | (tuser << 384) | tdata)
            if ref.reason_is_erasure(reason):
                erasures[reason] += 1
            beat = summaries[job["phase_id"]].tone(tone)
            if beat is not None:
                phase["sinr"].append((beat[1] << 64) | beat[0])
            self.check_bits(job, tdata, reason)
        self.summary_sat = summaries[0].sat_count + summaries[1].sat_count
        return out, erasures

    def check_bits(self, job, tdata, reason):
        if not job["sent"] or ref.reason_is_erasure(reason):
            return
        for k, (label_i, label_q, m_i, m_q) in enumerate(job["sent"]):
            if k >= self.streams:
                break
            bits = [(label_i >> (m_i - 1 - j)) & 1 for j in range(m_i)]
            bits += [(label_q >> (m_q - 1 - j)) & 1 for j in range(m_q)]
            for b, bit in enumerate(bits):
                lane = (tdata >> (96 * k + 8 * b)) & 0xFF
                value = lane - 256 if lane & 0x80 else lane
                if value == 0:
                    continue
                self.bit_count += 1
                self.bit_errors += int((value < 0) != bool(bit))


def write_hex(path, values, width):
    digits = (width + 3) // 4
    with open(path, "w") as handle:
        for value in values:
            handle.write(f"{value & ((1 << width) - 1):0{digits}x}\n")


def build_case(name, seed, chains, streams):
    b = Builder(seed, chains, streams)
    opts = {"ready": 100, "sinr_ready": 100, "reset_after": -1, "max_dropped": 0, "admit": 85,
            "check_rate": 0}
    if name == "all_bits":
        opts.update(ready=70, sinr_ready=60)
        tag = 0
        for bits in range(1, 13):
            ns = 1 + (bits - 1) % streams
            rus = [(0, 5, ns, bits), (5, 4, max(1, ns - 1), 13 - bits), (10, 5, streams, bits)]
            b.packet(tag, bits % 4, bits % 2, 16, 2, rus, snr_db=8 + 2 * bits)
            tag = (tag + 1) % 16
    elif name == "erasures":
        opts.update(ready=50, sinr_ready=80)
        b.packet(1, 0, 0, 12, 2, [(0, 12, streams, 4)], 20, missing=0.3)
        b.packet(2, 1, 1, 8, 2, [(0, 8, streams, 6)], 20, reason=ref.REASON_DESC_ERROR)
        b.packet(3, 2, 0, 10, 1, [(2, 5, streams, 2)], 15)
        b.packet(4, 3, 1, 9, 2, [(0, 9, streams, 8)], 25, reason=ref.REASON_FLUSH)
        b.packet(5, 0, 0, 6, 2, [(0, 3, 1, 1), (3, 3, 2, 12)], 35)
        b.packet(6, 1, 1, 10, 1, [(0, 4, streams, 3), (4, 6, streams, 5)], 25, cut=7)
        b.packet(7, 2, 1, 10, 1, [(0, 10, streams, 3)], 25)
    elif name == "stress":
        opts.update(ready=40, sinr_ready=30, max_dropped=10 ** 6)
        for tag in range(6):
            rus = [(t, 1, 1 + t % streams, 1 + (t + tag) % 12) for t in range(12)]
            b.packet(tag, tag % 4, tag % 2, 12, 2, rus, 20, stress=True)
    elif name == "rotation":
        opts.update(ready=80, sinr_ready=50, max_dropped=10 ** 6)
        for tag in range(8):
            rus = [(0, 3, streams, 4), (3, 3, 1, 1 + tag)]
            b.packet(tag, tag % 4, tag % 2, 6, 12, rus, 20, stress=True, corners=True)
    elif name == "derate":
        opts.update(ready=70, sinr_ready=100, max_dropped=10 ** 6)
        derates = [0, 1, 2, 3, 7, 15, 16, 31, 64, 127, 128, 129, 200, 254, 255, 256]
        for tag, derate in enumerate(derates):
            rus = [(0, 4, streams, 4), (4, 4, 1, 2 + tag % 11)]
            b.packet(tag, tag % 5, tag % 2, 8, 1, rus, 25, stress=tag % 2 == 1, derate=derate)
    elif name == "ceiling":
        opts.update(ready=80, sinr_ready=100, max_dropped=10 ** 6)
        b.cfgs = [{"llr_scale": 256, "ill_derate": 64}, {"llr_scale": 256, "ill_derate": 255},
                  {"llr_scale": 512, "ill_derate": 64}, {"llr_scale": 77, "ill_derate": 255},
                  {"llr_scale": 65535, "ill_derate": 128}]

        # Mostly flagged tones at both reset-like derates over the SNR range, MMSE words
        tag = 0
        for snr in (12, 22, 30, 36, 40):
            for ctx in (0, 1):
                rus = [(0, 5, streams, 2 + tag % 7), (5, 5, max(1, streams - 1), 4)]
                b.packet(tag, ctx, tag % 2, 10, 1, rus, snr, derate=256 if tag % 3 else None, ill_share=0.8)
                tag += 1

        # SINR codes at the ceiling and one code either side, in every context
        for ctx in range(5):
            rus = [(0, 5, streams, 1 + 3 * ctx), (5, 5, streams, 2 + 2 * ctx)]
            codes = {0x200, 4095}
            for _, _, _, bits in rus:
                for ill in (False, True):
                    first = ceiling_first(b.cfgs[ctx], min(bits, 12), ill)
                    if first is not None:
                        codes |= {max(128, first - 2), max(128, first - 1), first, min(4095, first + 1)}
            b.packet(tag, ctx, tag % 2, 10, 1, rus, 34, derate=256, ill_share=0.7,
                     sinr_codes=sorted(codes))
            tag += 1
    elif name == "ceiling_bits":
        opts.update(ready=75, sinr_ready=100, max_dropped=10 ** 6)
        b.tags = [{"chain_mask": (1 << chains) - 1, "scale": [32768] * 8} for _ in range(2)]
        b.cfgs = [{"llr_scale": 65535, "ill_derate": 255}, {"llr_scale": 65535, "ill_derate": 1},
                  {"llr_scale": 1, "ill_derate": 255}, {"llr_scale": 0, "ill_derate": 255},
                  {"llr_scale": 65535, "ill_derate": 0}]

        # Every bits_m1 with both reasons, codes just below, at and above the first at the ceiling
        for ctx, cfg in enumerate(b.cfgs):
            rus = []
            for bits in range(1, 17):
                tones = []
                for ill in (False, True):
                    codes = ceiling_codes(cfg, min(bits, 12), ill)
                    for start in range(0, len(codes), streams):
                        part = codes[start:start + streams]
                        tones.append((ill, part + [0] * (4 - len(part))))
                rus.append((bits, tones))
            b.ceiling_packet(ctx, ctx, ctx % 2, rus)
    elif name == "scaling":
        opts.update(ready=90, sinr_ready=100, max_dropped=10 ** 6)
        b.tags = [{"chain_mask": (1 << chains) - 1, "scale": [32768] * 8} for _ in range(2)]
        for tag, exponent in enumerate(SCALING_EXPONENTS):
            # Every c exponent with every kind, the row shift turning over all 16 values
            plan = [(((e_c + 5 * i + tag) % 16) << 12 | e_c << 7, kind)
                    for e_c in range(1, 32) for i, kind in enumerate(SCALING_KINDS)]
            plan += [(tag << 12, kind) for kind in SCALING_KINDS]
            b.scaling_packet(tag % 16, tag % 5, tag % 2, exponent, plan)
    elif name == "soft_reset":
        opts.update(ready=60, sinr_ready=100, reset_after=40)
        b.packet(6, 0, 0, 16, 4, [(0, 16, streams, 6)], 30, phase_id=0)
        b.packet(7, 1, 1, 16, 4, [(0, 16, streams, 10)], 38, phase_id=0)
        b.packet(8, 2, 0, 12, 2, [(0, 6, streams, 3), (6, 6, 1, 11)], 38, phase_id=1)
    elif name == "soft_reset_ru":
        opts.update(ready=50, sinr_ready=100, reset_after=2)
        b.packet(9, 0, 1, 200, 1, [(0, 4, streams, 5), (4, 196, streams, 7)], 30, phase_id=0)
        b.packet(10, 1, 0, 8, 2, [(0, 8, streams, 9)], 35, phase_id=1)
    elif name == "rate":
        opts.update(admit=100, check_rate=1)
        for tag in range(3):
            b.packet(tag, tag, tag % 2, 300, 1, [(0, 150, streams, 4), (150, 150, 1, 8)], 25)
    else:
        raise SystemExit(f"gen_back: unknown case {name}")
    expected, erasures = b.expected()
    return b, opts, expected, erasures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", default="back")
    parser.add_argument("--chains", type=int, default=8)
    parser.add_argument("--streams", type=int, default=4)
    args = parser.parse_args()

    seed = sum((i + 1) * ord(c) for i, c in enumerate(f"{args.seed}_{args.case}"))
    b, opts, expected, erasures = build_case(args.case, seed, args.chains, args.streams)
    os.makedirs(args.out, exist_ok=True)

    # Write the stimulus and the expected beats
    jobs = b.jobs
    write_hex(os.path.join(args.out, "jobs.hex"), [pack_job(j) for j in jobs], JOB_W)
    write_hex(os.path.join(args.out, "words.hex"), [pack_word(j["word"]) for j in jobs], WORD_W)
    write_hex(os.path.join(args.out, "ctl.hex"), [j["invalid"] | j["phase_id"] << 1 for j in jobs], 4)
    write_hex(os.path.join(args.out, "tags.hex"), [pack_tag(t) for t in b.tags], TAG_W)
    write_hex(os.path.join(args.out, "cfg.hex"), [pack_cfg(c) for c in b.cfgs], CFG_W)
    for phase in (0, 1):
        write_hex(os.path.join(args.out, f"eq_exp{phase}.hex"), expected[phase]["eq"] or [0], 180)
        write_hex(os.path.join(args.out, f"llr_exp{phase}.hex"), expected[phase]["llr"] or [0], 429)
        write_hex(os.path.join(args.out, f"sinr_exp{phase}.hex"), expected[phase]["sinr"] or [0], 65)

    plusargs = [f"+dir={args.out}", f"+jobs={len(jobs)}",
                f"+llr0={len(expected[0]['llr'])}", f"+llr1={len(expected[1]['llr'])}",
                f"+sinr0={len(expected[0]['sinr'])}", f"+sinr1={len(expected[1]['sinr'])}",
                f"+ready={opts['ready']}", f"+sinr_ready={opts['sinr_ready']}",
                f"+reset_after={opts['reset_after']}", f"+max_dropped={opts['max_dropped']}",
                f"+admit={opts['admit']}", f"+check_rate={opts['check_rate']}",
                f"+seed={seed & 0x7FFFFFFF}"]
    if opts["reset_after"] < 0:
        plusargs += [f"+erasure_{r}={erasures[r]}" for r in range(16)]
        plusargs += [f"+eq_sat={b.sat_tones}", f"+demap_sat={b.summary_sat}"]
        plusargs += [f"+ceiling_0={b.ceilings[0]}", f"+ceiling_1={b.ceilings[1]}"]
    with open(os.path.join(args.out, "plusargs.txt"), "w") as handle:
        handle.write("\n".join(plusargs) + "\n")

    if args.case == "scaling":
        ties, clips, gains, zero_gain, bottom = b.scaling_report()
        tie_shifts = sorted({n for n, _, hit in ties if not hit})
        print(f"gen_back: scaling: ties without a clip at right shifts {tie_shifts[0]} to "
              f"{tie_shifts[-1]} ({len(tie_shifts)} shifts), {clips[1]} positive and {clips[-1]} "
              f"negative clips, {bottom} ties onto -32768, c exponents {min(gains)} to "
              f"{max(gains)}, {zero_gain} parts "
              f"with a zero gain, cases out of reach and drawn at random instead {b.scaling_missed or 'none'}")
        signed_ties = {(n, sign) for n, sign, hit in ties if not hit}
        if any((n, sign) not in signed_ties for n in range(2, 31) for sign in (1, -1)) \
                or not clips[1] or not clips[-1]:
            print("gen_back: FAIL, the scaling case lost ties or clips")
            return 1
        if not bottom or not any(hit and sign > 0 for _, sign, hit in ties):
            print("gen_back: FAIL, no tie rounds onto the clip")
            return 1
    if args.case == "ceiling_bits":
        missing = [(n, ill) for n in range(1, 13) for ill in (0, 1)
                   if all(ceiling_first(cfg, n, ill) is None for cfg in b.cfgs)]
        print(f"gen_back: ceiling_bits: {b.ceilings[0]} streams at the ceiling with reason 0 and "
              f"{b.ceilings[1]} with reason 1, pairs of n and reason that no context brings to the "
              f"ceiling {missing or 'none'}")
        if missing or not b.ceilings[0] or not b.ceilings[1]:
            print("gen_back: FAIL, the ceiling_bits case misses the ceiling")
            return 1
    ber = b.bit_errors / b.bit_count if b.bit_count else 0.0
    print(f"gen_back: {args.case}: {len(jobs)} tones, {len(expected[0]['llr'])}+"
          f"{len(expected[1]['llr'])} LLR beats, {len(expected[0]['sinr'])}+"
          f"{len(expected[1]['sinr'])} SINR beats, hard-decision error rate {ber:.4f}")
    if ber > 0.05:
        print("gen_back: FAIL, the reference LLRs do not decode the sent bits")
        return 1
    return 0


if __name__ == "__main__":
    raise SystemExit(main())
