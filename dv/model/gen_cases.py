#!/usr/bin/env python3
# Expected-value case generator

import argparse
import os
import shutil
import sys

import numpy as np

import lgm_model as lm
from channels import (COLLINEAR_FULL_SCALE, COLLINEAR_FULL_SCALE_SAMPLE, COND10_TWO_WEAK, COND101_SEARCHED,
                      COND1044_SEARCHED, COND_BINS, COPY_FULL_SCALE, COPY_FULL_SCALE_SAMPLE, EQUAL_COLUMNS,
                      EQUAL_COLUMNS_FULL_SCALE, EQUAL_COLUMNS_FULL_SCALE_SAMPLE, SNR_POINTS, TRIPLE_FULL_SCALE,
                      TRIPLE_FULL_SCALE_SAMPLE, decode_noise, encode_noise, integer_channel, quantize_q15, rayleigh, respread, rng_for,
                      spread_weak)

CASE_ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "tests", "cases")

E2E = lm.Config(num_chains=2, num_streams=2, max_tones=4096, num_rus=1, wbuf_tones=4096)
FULL = lm.Config(num_chains=8, num_streams=4, max_tones=4096, num_rus=16, wbuf_tones=4096)
SMALL = lm.Config(num_chains=2, num_streams=2, max_tones=16, num_rus=2, wbuf_tones=16)
ODD3 = lm.Config(num_chains=4, num_streams=3, max_tones=32, num_rus=4, wbuf_tones=32)
ODD1 = lm.Config(num_chains=3, num_streams=1, max_tones=16, num_rus=2, wbuf_tones=16)
ONE = lm.Config(num_chains=1, num_streams=1, max_tones=16, num_rus=2, wbuf_tones=16)
WIDE2 = lm.Config(num_chains=8, num_streams=2, max_tones=32, num_rus=4, wbuf_tones=32)
PNR = lm.Config(num_chains=8, num_streams=4, max_tones=4096, num_rus=16, wbuf_tones=1024)

ID_VALUE = 0x4C474D31
ACCURACY_PIVOT_LIMIT = lm.REG_RESET[lm.REG_PIVOT_LIMIT]
SNR_BITS = {0: 2, 10: 4, 20: 6, 30: 8, 40: 10}
# Every fourth accuracy channel has its weak direction spread evenly over the streams
SPREAD_EVERY = 4
# Evenly spread 8x4 channels that the earlier largest-diagonal estimate put near or below 1,000,
# at an RMS entry of 2^-4
EQUAL_BASIS_NAMED = {
    1000: [f"cond1000_equal_basis_8x4_{index}" for index in (5071, 5987, 5074, 2941)],
    10000: [f"cond10000_equal_basis_8x4_{index}" for index in (4301, 4322, 2569, 2048)],
}


def qam_symbols(rng, count, bits):
    bits_i = (bits + 1) // 2
    bits_q = bits // 2
    points_q = 2 ** bits_q if bits_q else 1
    spacing = np.sqrt(3.0 / (4 ** bits_i + points_q ** 2 - 2))
    real = spacing * (2 * rng.integers(0, 2 ** bits_i, count) - 2 ** bits_i + 1)
    imag = spacing * (2 * rng.integers(0, points_q, count) - points_q + 1) if bits_q else np.zeros(count)
    return real + 1j * imag


def to_q15(values):
    q = quantize_q15(np.asarray(values))
    return [(int(round(v.real * 32768)), int(round(v.imag * 32768))) for v in np.atleast_1d(q)]


class Case:
    def __init__(self, name, config, description, ready_prob=100, sinr_ready_prob=100, gap_prob=0):
        self.name = name
        self.config = config
        self.description = description
        self.meta = {
            "seed": name,
            "num_chains": config.num_chains,
            "num_streams": config.num_streams,
            "max_tones": config.max_tones,
            "num_rus": config.num_rus,
            "wbuf_tones": config.wbuf_tones,
            "ready_prob": ready_prob,
            "sinr_ready_prob": sinr_ready_prob,
            "gap_prob": gap_prob,
        }
        self.rng = rng_for(name)
        self.apb = [("R", 0x000, ID_VALUE), ("W", lm.REG_CTRL, 1)]
        self.descs = []
        self.chest = []
        self.data = []
        self.sizes = []
        self.deferred = []
        self.between = []
        self.leaves = []

    def write(self, addr, value):
        self.apb.append(("W", addr, value))

    def write_after(self, index, addr, value, bound=True):
        """Write once descriptor index is accepted, after its first estimate beat when bound."""
        self.deferred.append((index, bound, addr, value))

    def write_between(self, index, addr, value):
        """Write once descriptor index is accepted, holding the next descriptor until it completes."""
        self.between.append((index, addr, value))

    def leave_after(self, index, packet, offset, hold=0):
        """Accept descriptor index offset cycles after packet, whose tag it repeats, leaves flight."""
        self.leaves.append((index, packet, offset, hold))

    def ru(self, table, entry, start, length, streams, bits):
        self.write(lm.REG_RU_BASE + 0x40 * table + 4 * entry, lm.ru_entry_word(start, length, streams, bits))

    def packet(self, tag, channels, noise, bits, symbols=2, chain_mask=None, ru_sel=0, tone_count=None,
               phase=False, streams=None, chest_last_at=None, noise_codes=None, policy=0, nw_code=0):
        """channels: (tones, chains, streams) complex, already on the Q15 grid. bits: bits per symbol of the
        data, or a list of them per tone."""
        config = self.config
        tones, chains, stream_count = channels.shape
        streams = stream_count if streams is None else streams
        per_tone = streams if isinstance(streams, list) else [streams] * tones
        chain_mask = (1 << chains) - 1 if chain_mask is None else chain_mask
        tone_count = tones if tone_count is None else tone_count
        codes = noise_codes if noise_codes is not None else [encode_noise(v) for v in noise]
        codes = list(codes) + [(0, 0)] * (8 - len(codes))
        self.descs.append(lm.pack_desc(tone_count, chain_mask, codes, ru_sel=ru_sel, policy=policy,
                                       nw_code=nw_code, tag=tag))
        chest_before = len(self.chest)
        data_before = len(self.data)

        # Estimate beats
        last_at = tones - 1 if chest_last_at is None else chest_last_at
        for tone in range(min(tones, last_at + 1)):
            h = [[(0, 0)] * 4 for _ in range(8)]
            for r in range(chains):
                h[r][:stream_count] = to_q15(channels[tone, r, :])
            self.chest.append((tone | (tag << 12), int(tone == last_at), lm.pack_chest(h)))

        # Data beats from random symbols and per-chain noise
        variances = np.array([decode_noise(*c) for c in codes[:chains]])
        for symbol in range(symbols):
            angle = self.rng.uniform(-np.pi, np.pi) if phase else 0.0
            cos = int(np.floor(np.cos(angle) * 32767 + 0.5))
            sin = int(np.floor(np.sin(angle) * 32767 + 0.5))
            rotation = complex(cos, sin) / 32768
            for tone in range(tones):
                x = np.zeros(stream_count, dtype=complex)
                depth = bits[tone] if isinstance(bits, list) else bits
                x[:per_tone[tone]] = qam_symbols(self.rng, per_tone[tone], depth)
                noise_draw = (self.rng.standard_normal(chains) + 1j * self.rng.standard_normal(chains))
                y = channels[tone] @ x + noise_draw * np.sqrt(variances / 2)
                y = y / rotation
                samples = to_q15(y) + [(0, 0)] * (8 - chains)
                self.data.append((lm.data_tuser(tone, symbol, tag, cos, sin),
                                  int(symbol == symbols - 1 and tone == tones - 1), lm.pack_data(samples)))
        self.sizes.append((len(self.chest) - chest_before, len(self.data) - data_before))

    def script(self):
        """Return the register accesses with a send step before every deferred write."""
        lines = list(self.apb)
        sent = [0, 0, 0]
        for index, bound, addr, value in sorted(self.deferred, key=lambda w: (w[0], w[1])):
            # Send up to descriptor index, with its beats only once it is bound
            packets = index + 1 if bound else index
            want = [index + 1, sum(c for c, _ in self.sizes[:packets]), sum(d for _, d in self.sizes[:packets])]
            if want != sent:
                lines.append(("S",) + tuple(w - s for w, s in zip(want, sent)))
                sent = want
            lines.append(("W", addr, value))
        return lines

    def run_model(self):
        model = lm.Model(self.config)

        # Let a timed descriptor repeat the tag of a packet that has left
        if self.leaves:
            model.in_use_depth = 0
            model.in_use_planned = {index for index, _, offset, _ in self.leaves if offset == 0}
        for op, addr, value in self.apb:
            if op == "W":
                model.apb_write(addr, value)
        writes = self.deferred + [(index, False, addr, value) for index, addr, value in self.between]
        outputs = model.run(self.descs, self.chest, self.data, writes=writes)
        self.model = model
        return outputs

    def emit(self, root):
        folder = os.path.join(root, self.name)
        if os.path.isdir(folder):
            shutil.rmtree(folder)
        os.makedirs(folder)
        outputs = self.run_model()
        self.meta.setdefault("generator", "dv/model/gen_cases.py")
        self.meta["description"] = self.description

        with open(os.path.join(folder, "meta.txt"), "w") as f:
            for key, value in self.meta.items():
                f.write(f"{key}={value}\n")
        with open(os.path.join(folder, "apb.txt"), "w") as f:
            for line in self.script():
                if line[0] == "S":
                    f.write("S {} {} {}\n".format(*line[1:]))
                else:
                    f.write(f"{line[0]} {line[1]:03x} {line[2]:08x}\n")
            for index, addr, value in self.between:
                f.write(f"D {index:04x} {addr:03x} {value:08x}\n")
        with open(os.path.join(folder, "desc.hex"), "w") as f:
            for desc in self.descs:
                f.write(f"{desc:032x}\n")
        with open(os.path.join(folder, "chest.hex"), "w") as f:
            for tuser, last, tdata in self.chest:
                f.write(f"{tuser:04x} {last} {tdata:0256x}\n")
        with open(os.path.join(folder, "data.hex"), "w") as f:
            for tuser, last, tdata in self.data:
                f.write(f"{tuser:015x} {last} {tdata:064x}\n")
        with open(os.path.join(folder, "llr_exp.hex"), "w") as f:
            for tuser, last, tdata in outputs.llr:
                f.write(f"{tuser:011x} {last} {tdata:096x}\n")
        with open(os.path.join(folder, "sinr_exp.hex"), "w") as f:
            for last, tdata in outputs.sinr:
                f.write(f"{last} {tdata:016x}\n")
        with open(os.path.join(folder, "eq_exp.hex"), "w") as f:
            f.write("# tag symbol tone reason x_hat sinr\n")
            for tag, symbol, tone, reason, x_hat, sinr in outputs.eq:
                packed_x = 0
                packed_s = 0
                for k in range(4):
                    packed_x |= ((x_hat[k][0] & 0xFFFF) | ((x_hat[k][1] & 0xFFFF) << 16)) << (32 * k)
                    packed_s |= sinr[k] << (12 * k)
                f.write(f"{tag:01x} {symbol:03x} {tone:03x} {reason:01x} {packed_x:032x} {packed_s:012x}\n")

        # List each timed descriptor with the last LLR, estimate and data beats of the packet it follows
        if self.leaves:
            closing = [position for position, (_, last, _) in enumerate(outputs.llr) if last]
            if len(closing) != len(self.descs):
                raise SystemExit(f"gen_cases: {self.name}: {len(closing)} closing LLR beats for "
                                 f"{len(self.descs)} packets")
            with open(os.path.join(folder, "tag_leave.txt"), "w") as f:
                f.write("# descriptor, packet whose tag it repeats, offset from that packet's leave cycle, "
                        "sink held, the packet's last LLR, estimate and data beats\n")
                for index, packet, offset, hold in self.leaves:
                    chest_last = sum(c for c, _ in self.sizes[:packet + 1]) - 1
                    data_last = sum(d for _, d in self.sizes[:packet + 1]) - 1
                    f.write(f"{index} {packet} {offset} {hold} {closing[packet]} {chest_last} {data_last}\n")
        with open(os.path.join(folder, "counters_exp.txt"), "w") as f:
            for addr in counter_list():
                if addr in outputs.uncertain:
                    continue
                value = outputs.counters.get(addr, 0)
                if addr in outputs.spread:
                    f.write(f"{addr:03x} {value:08x} {value + outputs.spread[addr]:08x}\n")
                else:
                    f.write(f"{addr:03x} {value:08x}\n")
        return outputs


def counter_list():
    # Counters whose meaning is independent of timing
    addrs = [lm.CNT_PACKETS, lm.CNT_TONES_OUT]
    addrs += [lm.CNT_ERASURES + 4 * n for n in range(8)]
    addrs += [lm.CNT_MALFORMED + 4 * n for n in range(13)]
    addrs += [lm.CNT_CHEST_DROPPED, lm.CNT_DATA_DROPPED, lm.CNT_TRIPS, lm.CNT_ILL_COND, lm.CNT_INV_INVALID]
    addrs += [lm.CNT_BANK_READ_INVALID] + [lm.CNT_SAT + 4 * n for n in range(7)]
    return addrs


def small_channels(rng, tones, chains=2, streams=2, rms=2.0 ** -3):
    h = (rng.standard_normal((tones, chains, streams)) + 1j * rng.standard_normal((tones, chains, streams)))
    return quantize_q15(h * rms / np.sqrt(2))


def snr_noise(channels, snr_db):
    power = np.mean(np.sum(np.abs(channels) ** 2, axis=2))
    return [power / 10 ** (snr_db / 10)] * channels.shape[1]


def drift(rng):
    """Draw the small gain and phase step of one packet on a steady channel."""
    gain = 1.0 + 0.05 * rng.uniform(-1, 1)
    return gain, np.exp(1j * rng.uniform(-0.3, 0.3))


def drifted(rng, base):
    gain, turn = drift(rng)
    return quantize_q15(base * gain * turn)


def e2e_cases():
    cases = []

    # Back-to-back recompute packets
    case = Case("recompute_back_to_back", E2E, "Three recompute packets back to back, 16 tones, 16-QAM")
    case.ru(0, 0, 0, 16, 2, 4)
    for tag in (1, 2, 3):
        h = small_channels(case.rng, 16)
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=2, phase=True)
    cases.append(case)

    # Every bits-per-symbol value, four tables per case
    for group, first in enumerate((1, 5, 9)):
        case = Case(f"bits_{first}_to_{first + 3}", E2E,
                    f"Bits per symbol {first} to {first + 3}, one table each, 16 tones at 35 dB")
        for table in range(4):
            case.ru(table, 0, 0, 16, 2, first + table)
        for table in range(4):
            h = small_channels(case.rng, 16)
            case.packet(1 + table, h, snr_noise(h, 35), first + table, symbols=1, ru_sel=table)
        cases.append(case)

    # Tone counts
    case = Case("tone_counts_1_2_7_64", E2E, "Tone counts 1, 2, 7 and 64, one table each")
    for table, tones in enumerate((1, 2, 7, 64)):
        case.ru(table, 0, 0, tones, 2, 4)
    for table, tones in enumerate((1, 2, 7, 64)):
        h = small_channels(case.rng, tones)
        case.packet(5 + table, h, snr_noise(h, 20), 4, symbols=2, ru_sel=table)
    cases.append(case)

    case = Case("tone_count_256", E2E, "One packet of 256 tones and two symbols, 64-QAM")
    case.ru(0, 0, 0, 256, 2, 6)
    h = small_channels(case.rng, 256)
    case.packet(9, h, snr_noise(h, 30), 6, symbols=2, phase=True)
    cases.append(case)

    # Backpressure
    case = Case("random_tready", E2E, "Three 64-tone packets with random TREADY and source gaps",
                ready_prob=40, sinr_ready_prob=30, gap_prob=30)
    case.ru(0, 0, 0, 64, 2, 6)
    for tag in (4, 5, 6):
        h = small_channels(case.rng, 64)
        case.packet(tag, h, snr_noise(h, 25), 6, symbols=3, phase=True)
    cases.append(case)

    # Malformed descriptors, each followed by a clean packet
    bad = [
        ("desc_tone_count_zero", dict(tone_count=0), "tone count 0"),
        ("desc_tone_count_large", dict(tone_count=5000), "tone count above MAX_TONES"),
        ("desc_chain_mask_zero", dict(chain_mask=0), "chain mask zero"),
        ("desc_chain_mask_outside", dict(chain_mask=0x0C), "chain mask with only chains at and above NUM_CHAINS"),
        ("desc_policy_reserved", dict(policy=3), "reserved policy 3"),
        ("desc_ru_streams_over_chains", dict(chain_mask=0x1, ru_sel=1), "RU of 2 streams with one active chain"),
        ("desc_ru_streams_over_build", dict(ru_sel=2), "RU of 3 streams in a 2-stream build"),
        ("desc_ru_past_count", dict(ru_sel=3), "RU that runs past the tone count"),
    ]
    for name, fields, text in bad:
        case = Case(name, E2E, f"Malformed descriptor ({text}) between two clean packets, whose data leave "
                               "with reason 3")
        case.ru(0, 0, 0, 8, 2, 4)
        case.ru(1, 0, 0, 8, 2, 4)
        case.ru(2, 0, 0, 8, 3, 4)
        case.ru(3, 0, 0, 12, 2, 4)
        h = small_channels(case.rng, 8)
        case.packet(1, h, snr_noise(h, 25), 4, symbols=1)
        h = small_channels(case.rng, 8)
        args = dict(fields)
        tone_count = args.pop("tone_count", None)
        case.packet(2, h, snr_noise(h, 25), 4, symbols=1, tone_count=tone_count, **args)
        h = small_channels(case.rng, 8)
        case.packet(3, h, snr_noise(h, 25), 4, symbols=1)
        case.meta["recovery_tag"] = 3
        cases.append(case)

    # Tag in use: the second descriptor repeats the tag of a long first packet
    case = Case("desc_tag_in_use", E2E, "Second descriptor reuses the tag of a 256-tone packet still in flight. "
                                        "The outcome depends on timing, because the first packet must not have "
                                        "drained when the second descriptor is accepted")
    case.ru(0, 0, 0, 256, 2, 4)
    case.ru(1, 0, 0, 8, 2, 4)
    h = small_channels(case.rng, 256)
    case.packet(7, h, snr_noise(h, 25), 4, symbols=2)
    h = small_channels(case.rng, 8)
    case.packet(7, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1)
    h = small_channels(case.rng, 8)
    case.packet(8, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1)
    case.meta["recovery_tag"] = 8
    cases.append(case)

    # Early estimate TLAST, then a clean packet
    case = Case("chest_tlast_early", E2E, "Estimate TLAST on tone 9 of 16, so tones 10 to 15 leave with "
                                          "reason 5, then a clean packet")
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    case.packet(1, h, snr_noise(h, 25), 4, symbols=2, chest_last_at=9)
    h = small_channels(case.rng, 16)
    case.packet(2, h, snr_noise(h, 25), 4, symbols=2)
    case.meta["recovery_tag"] = 2
    cases.append(case)

    # Two identical columns
    case = Case("identical_columns", E2E, "Both streams see the same channel column, so P0 is singular "
                                          "and every tone is flagged ill-conditioned")
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    h[:, :, 1] = h[:, :, 0]
    case.packet(1, h, snr_noise(h, 20), 4, symbols=2)
    cases.append(case)

    # Zero noise variance
    case = Case("noise_zero", E2E, "Noise variance zero on both chains, raised to the noise floor, "
                                   "and data without noise")
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    case.packet(1, h, [0.0, 0.0], 4, symbols=2, noise_codes=[(0, 0), (0, 0)])
    cases.append(case)

    # Masked chain beside a full-scale chain
    case = Case("masked_chain_full_scale", E2E, "Chain 1 masked with live samples while chain 0 runs at "
                                                "full scale, one stream")
    case.ru(0, 0, 0, 16, 1, 2)
    h = small_channels(case.rng, 16, streams=2)
    h[:, 0, 0] = quantize_q15(0.99 * np.exp(1j * case.rng.uniform(-np.pi, np.pi, 16)) / np.sqrt(2))
    h[:, 0, 1] = 0
    case.packet(1, h, snr_noise(h, 30), 2, symbols=2, chain_mask=0x1, streams=1)
    cases.append(case)

    # Unequal noise across chains exercises whitening
    case = Case("whitening_unequal_noise", E2E, "Chain 1 has 12 dB more noise than chain 0")
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    noise = snr_noise(h, 25)
    case.packet(1, h, [noise[0], noise[1] * 16], 4, symbols=2)
    cases.append(case)
    cases += framing_cases()
    cases += reuse_cases()
    return cases


def retag_index(beat, index):
    tuser, last, tdata = beat
    return ((tuser & ~0xFFF) | index, last, tdata)


def set_last(beat, last):
    return (beat[0], int(last), beat[2])


def framing_cases():
    cases = []

    def clean_pair(name, text):
        case = Case(name, E2E, text)
        case.ru(0, 0, 0, 8, 2, 4)
        for tag in (1, 2):
            h = small_channels(case.rng, 8)
            case.packet(tag, h, snr_noise(h, 25), 4, symbols=2)
        case.meta["recovery_tag"] = 2
        return case

    # Estimate index out of order on one tone
    case = clean_pair("chest_index_order", "Estimate beat 3 of packet 1 carries index 6, so tone 3 leaves "
                                           "with reason 6")
    case.chest[3] = retag_index(case.chest[3], 6)
    cases.append(case)

    # Estimate index past the tone count
    case = clean_pair("chest_index_range", "Estimate beat 5 of packet 1 carries index 12 of 8 tones")
    case.chest[5] = retag_index(case.chest[5], 12)
    cases.append(case)

    # Extra estimate beats before TLAST
    case = clean_pair("chest_extra_beats", "Packet 1 sends three estimate beats after its eighth tone, "
                                           "TLAST on the last extra beat")
    extra = [set_last(retag_index(case.chest[7], 8 + n), n == 2) for n in range(3)]
    case.chest[7] = set_last(case.chest[7], False)
    case.chest[8:8] = extra
    cases.append(case)

    # Estimate TLAST missing, all tones sent
    case = clean_pair("chest_tlast_missing", "Packet 1 sends all estimates without TLAST and is closed by "
                                             "packet 2's tag")
    case.chest[7] = set_last(case.chest[7], False)
    cases.append(case)

    # Estimate TLAST missing, tones short
    case = clean_pair("chest_closed_short", "Packet 1 sends five of eight estimates without TLAST, so "
                                            "tones 5 to 7 leave with reason 5")
    del case.chest[5:8]
    cases.append(case)

    # Data TLAST early
    case = clean_pair("data_tlast_early", "Packet 1 data TLAST on symbol 1 tone 3, which ends the packet")
    del case.data[12:16]
    case.data[11] = set_last(case.data[11], True)
    cases.append(case)

    # Data TLAST missing
    case = clean_pair("data_tlast_missing", "Packet 1 data without TLAST, closed by packet 2's tag, so its "
                                            "last received tone carries TLAST")
    case.data[15] = set_last(case.data[15], False)
    cases.append(case)

    # Data index wrong on one beat
    case = clean_pair("data_index_error", "Packet 1 data beat of symbol 0 tone 4 carries tone 5, so it "
                                          "leaves with reason 4 and the expected index")
    case.data[4] = retag_index(case.data[4], 5)
    cases.append(case)

    # Beats with a tag of no packet
    case = clean_pair("unknown_tag_beats", "One estimate beat and one data beat with tag 9 between the two "
                                           "packets are dropped and counted")
    case.chest.insert(8, (0 | (9 << 12), 1, case.chest[0][2]))
    case.data.insert(16, (lm.data_tuser(0, 0, 9, 32767, 0), 1, case.data[0][2]))
    del case.meta["recovery_tag"]
    cases.append(case)
    return cases


def reuse_cases():
    cases = []
    plans = {
        "short_delay_static": (1, 0, 6, None, None, "Short delay, Nw = 2, six packets on one channel with a "
                                                    "small gain and phase step per packet"),
        "short_delay_jump": (1, 0, 6, 3, "jump", "Short delay, Nw = 2, the channel changes at tag 3, window "
                                                 "packet Nw, which trips and uses the bank it computed with "
                                                 "correction one, and tag 4 computes again"),
        "short_delay_phase_flip": (1, 1, 6, 3, "flip", "Short delay, Nw = 4, the phase turns by 180 degrees at "
                                                       "tag 3, which the correction undoes without a trip"),
        "short_delay_gain_step": (1, 1, 6, 3, "gain", "Short delay, Nw = 4, the gain doubles at tag 3, so "
                                                      "|alpha|^2 = 4 leaves the gain window and trips"),
        "short_delay_noise_rise": (1, 1, 6, 3, "noise", "Short delay, Nw = 4, the noise variance rises 6 dB at "
                                                        "tag 3 and leaves the SNR window, which trips"),
        "long_delay_static": (2, 1, 10, None, None, "Long delay, Nw = 4, ten packets on one channel with small "
                                                    "gain and phase steps, where window packet 2 stores H for "
                                                    "the next window"),
        "long_delay_jump": (2, 1, 8, 4, "jump", "Long delay, Nw = 4, the channel changes at tag 4 inside the "
                                                "first window"),
    }
    for name, (policy, nw_code, count, step_tag, kind, text) in plans.items():
        case = Case(name, E2E, text)
        case.ru(0, 0, 0, 32, 2, 4)
        base = small_channels(case.rng, 32)
        noise = snr_noise(base, 25)
        for tag in range(1, count + 1):
            gain, turn = drift(case.rng)
            level = noise
            if tag == step_tag and kind == "jump":
                base = small_channels(case.rng, 32)
            elif tag == step_tag and kind == "flip":
                turn = -turn
            elif tag == step_tag and kind == "gain":
                gain = 2.0
            elif tag == step_tag and kind == "noise":
                level = [4 * value for value in noise]
            h = quantize_q15(base * gain * turn)
            case.packet(tag, h, level, 4, symbols=1, policy=policy, nw_code=nw_code)
        cases.append(case)
    return cases


def full_cases():
    cases = []

    # RUs of one to four streams and an uncovered tail
    for snr in (0, 40):
        case = Case(f"ru_streams_mixed_snr{snr}", FULL, f"8x4 packet of 68 tones at {snr} dB with RUs of 1, 2, "
                                                        "3 and 4 streams over 16 tones each, and tones 64 to 67 "
                                                        "have no RU")
        for ru in range(4):
            case.ru(0, ru, 16 * ru, 16, ru + 1, 4)
        h = np.stack([quantize_q15(rayleigh(case.rng) * 2.0 ** -4) for _ in range(68)])
        streams = [min(tone // 16, 3) + 1 for tone in range(68)]
        case.packet(1, h, snr_noise(h, snr), 4, symbols=2, phase=True, streams=streams)
        cases.append(case)

    # Trip on the first packet of a window whose bank was built by window packet Nw
    for tones in (6, 32):
        case = Case(f"short_delay_trip_after_handover_{tones}_tones", FULL,
                    f"8x4 short delay, Nw = 2, five {tones}-tone packets. Tag 3 builds the bank of the next "
                    "window, and the channel changes at tag 4, its first packet, which trips and leaves with "
                    "reason 8. Tag 5 computes again")
        half = tones // 2
        case.ru(0, 0, 0, half, 4, 4)
        case.ru(0, 1, half, tones - half, 2, 6)
        base = np.stack([quantize_q15(rayleigh(case.rng) * 2.0 ** -4) for _ in range(tones)])
        for tag in range(1, 6):
            if tag == 4:
                base = np.stack([quantize_q15(rayleigh(case.rng) * 2.0 ** -4) for _ in range(tones)])
            turn = np.exp(1j * case.rng.uniform(-0.2, 0.2))
            h = quantize_q15(base * turn)
            streams = [4] * half + [2] * (tones - half)
            case.packet(tag, h, snr_noise(h, 25), 4, symbols=1, policy=1, nw_code=0, streams=streams)
        cases.append(case)

    # Two overlapping RU entries
    case = Case("desc_ru_overlap", FULL, "8x4 descriptor whose RU table has two overlapping entries, "
                                         "between two clean packets")
    case.ru(0, 0, 0, 16, 4, 4)
    case.ru(1, 0, 0, 10, 2, 4)
    case.ru(1, 1, 8, 8, 2, 4)
    for tag, table in ((1, 0), (2, 1), (3, 0)):
        h = np.stack([quantize_q15(rayleigh(case.rng) * 2.0 ** -4) for _ in range(16)])
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=1, ru_sel=table)
    case.meta["recovery_tag"] = 3
    cases.append(case)
    return cases


def full_channels(rng, tones):
    return np.stack([quantize_q15(rayleigh(rng) * 2.0 ** -4) for _ in range(tones)])


def config_channels(rng, config, tones):
    return small_channels(rng, tones) if config is E2E else full_channels(rng, tones)


def held_swap_cases():
    cases = []

    # Estimate TLAST on tone N-2, then a clean packet bound while the LLR sink holds the first
    for config, name, tones in ((E2E, "chest_tlast_early_held", 16), (FULL, "chest_tlast_early_held_8x4", 32)):
        case = Case(name, config, f"Estimate TLAST on tone {tones - 2} of {tones}, so tone {tones - 1} leaves "
                                  "with reason 5, then a clean packet whose first estimate beat is sent only "
                                  "while the LLR sink holds a beat of the first packet with TREADY low, and "
                                  "TREADY stays low until the clean packet's bank is written")
        if config is E2E:
            case.ru(0, 0, 0, tones, 2, 4)
            channels = [small_channels(case.rng, tones) for _ in range(2)]
            streams = None
        else:
            for ru in range(4):
                case.ru(0, ru, 8 * ru, 8, 4 - ru, 4 + ru)
            channels = [full_channels(case.rng, tones) for _ in range(2)]
            streams = [4 - tone // 8 for tone in range(tones)]
        case.packet(1, channels[0], snr_noise(channels[0], 25), 4, symbols=2, chest_last_at=tones - 2,
                    streams=streams)
        case.packet(2, channels[1], snr_noise(channels[1], 25), 4, symbols=2, streams=streams)
        case.meta["llr_hold_tag"] = 1
        case.meta["chest_hold_tag"] = 2
        case.meta["llr_hold_cycles"] = 1500
        case.meta["recovery_tag"] = 2
        cases.append(case)
    return cases


def waiting_beat_cases():
    cases = []

    # A short estimate packet closed by a later beat that waits with TREADY low for a bank
    for config, name in ((E2E, "chest_closed_by_waiting_beat"), (FULL, "chest_closed_by_waiting_beat_8x4")):
        case = Case(name, config, "Tag 1 sends 64 tones and 8 symbols, and the LLR sink holds its first beat. "
                                  "Tag 2 sends estimates of tones 0 to 8 of 16 without TLAST. Tag 3's first "
                                  "estimate beat is then presented while both banks are taken, so it waits "
                                  "with TREADY low, closes tag 2 at once, and tag 2's tones 9 to 15 leave with "
                                  "reason 5")
        if config is E2E:
            case.ru(0, 0, 0, 64, 2, 4)
            case.ru(1, 0, 0, 16, 2, 4)
            channels = [small_channels(case.rng, tones) for tones in (64, 16, 16)]
            streams = [None, None, None]
        else:
            for ru in range(4):
                case.ru(0, ru, 16 * ru, 16, 4 - ru, 4 + ru)
            case.ru(1, 0, 0, 8, 4, 4)
            case.ru(1, 1, 8, 8, 2, 6)
            channels = [full_channels(case.rng, tones) for tones in (64, 16, 16)]
            streams = [[4 - tone // 16 for tone in range(64)], [4] * 8 + [2] * 8, [4] * 8 + [2] * 8]
        for tag, (h, ru_sel, symbols) in enumerate(zip(channels, (0, 1, 1), (8, 2, 2)), start=1):
            case.packet(tag, h, snr_noise(h, 25), 4, symbols=symbols, ru_sel=ru_sel, streams=streams[tag - 1])
        del case.chest[64 + 9:64 + 16]
        case.meta["llr_hold_tag"] = 1
        case.meta["chest_wait_tag"] = 3
        case.meta["llr_hold_cycles"] = 3000
        cases.append(case)
    return cases


def inv_invalid_cases():
    cases = []

    # Zero loading lets a zero or rank-deficient Gram matrix reach the inversion
    for config, name, tones in ((E2E, "inv_invalid_zero_load", 16), (FULL, "inv_invalid_zero_load_8x4", 16)):
        case = Case(name, config, "LOAD_FLOOR, DET_FLOOR and NOISE_FLOOR zero with zero noise variance: tones "
                                  "0 to 3 have a zero channel and tones 4 to 7 two identical columns, so "
                                  "their inversion is invalid, then a clean packet")
        case.write(lm.REG_LOAD_FLOOR, 0)
        case.write(lm.REG_DET_FLOOR, 0)
        case.write(lm.REG_NOISE_FLOOR, 0)
        streams = 2 if config is E2E else 4
        case.ru(0, 0, 0, tones, streams, 4)
        chains = config.num_chains
        h = config_channels(case.rng, config, tones)
        clean = config_channels(case.rng, config, tones)
        h[0:4] = 0
        h[4:8, :, 1] = h[4:8, :, 0]
        case.packet(1, h, [0.0] * chains, 4, symbols=2, noise_codes=[(0, 0)] * chains)
        case.packet(2, clean, snr_noise(clean, 25), 4, symbols=1)
        cases.append(case)
    return cases


def cond_equal_basis_cases():
    cases = []

    # Weak direction spread evenly over the streams at condition numbers 1,000 and 10,000
    for config, name in ((E2E, "cond_equal_basis"), (FULL, "cond_equal_basis_8x4")):
        chains, streams = config.num_chains, config.num_streams
        case = Case(name, config, f"Two 32-tone packets at 10 and 40 dB on {chains}x{streams} channels whose "
                                  "right singular vectors have equal weight on every stream, tones 0 to 15 at "
                                  "condition number 1,000 and tones 16 to 31 at 10,000, with PIVOT_LIMIT at its "
                                  "reset value. Every tone must leave flagged ill-conditioned")
        rms = 1.0 if config is E2E else 0.5
        case.ru(0, 0, 0, 32, streams, 4)
        for tag, snr in ((1, 10), (2, 40)):
            tones = []
            for cond in (1000, 10000):
                # Start each half of the 8x4 packet with the named channels
                named = EQUAL_BASIS_NAMED[cond] if config is FULL else []
                tones += [spread_weak(rng_for(seed), cond) for seed in named]
                tones += [spread_weak(case.rng, cond, chains, streams) for _ in range(16 - len(named))]
            h = np.stack([quantize_q15(tone * rms) for tone in tones])
            case.packet(tag, h, snr_noise(h, snr), 4, symbols=1, phase=True)
        cases.append(case)
    return cases


def high_load_cases():
    cases = []

    # Equal columns under a load floor near the loading of a 27 dB tone
    case = Case("equal_columns_high_load_8x4", FULL, "LOAD_FLOOR at 0x00080000 and two 16-tone packets at 27 and "
                                                     "10 dB. Columns 0 and 2 are equal on tone 0 and tones 4 to 15, "
                                                     "so every one of them must leave flagged ill-conditioned. "
                                                     "Tones 1 to 3 carry channels chosen against the condition "
                                                     "estimate at condition numbers 10, 100.8 and 1,044")
    case.write(lm.REG_LOAD_FLOOR, 0x00080000)
    case.ru(0, 0, 0, 16, 4, 4)
    chosen = [integer_channel(values) for values in (EQUAL_COLUMNS, COND10_TWO_WEAK, COND101_SEARCHED,
                                                     COND1044_SEARCHED)]
    for tag, snr in ((1, 27), (2, 10)):
        drawn = []
        for _ in range(12):
            h = rayleigh(case.rng) * 2.0 ** -3
            h[:, 2] = h[:, 0]
            drawn.append(quantize_q15(h))
        h = np.stack(chosen + drawn)
        case.packet(tag, h, snr_noise(h, snr), 4, symbols=2)
    cases.append(case)
    return cases


def ru_write_cases():
    cases = []

    # A table write inside a short-delay window makes the live bank stale
    for config, name in ((E2E, "ru_write_in_window"), (FULL, "ru_write_in_window_8x4")):
        case = Case(name, config, "Short delay, Nw = 4, on one channel. The RU table is rewritten with "
                                  "other streams and bits once packet 2 is accepted and before its first "
                                  "estimate beat, so packet 2 computes its own weights on the old table, "
                                  "packet 3 computes on the new one and opens a new window, and packets 4 "
                                  "to 6 reuse that bank")
        tones = 32
        old_streams = 2 if config is E2E else 4
        new_streams = 1 if config is E2E else 2
        case.ru(0, 0, 0, tones, old_streams, 4)
        base = config_channels(case.rng, config, tones)
        noise = snr_noise(base, 25)
        for tag in range(1, 7):
            case.packet(tag, drifted(case.rng, base), noise, 4 if tag <= 2 else 6, symbols=1, policy=1,
                        nw_code=1, streams=old_streams if tag <= 2 else new_streams)
        case.write_after(1, lm.REG_RU_BASE, lm.ru_entry_word(0, tones, new_streams, 6), bound=False)
        cases.append(case)

    # Rewriting the same value 256 times still ends reuse, because no count is kept
    case = Case("ru_write_same_value", E2E, "Short delay, Nw = 4, on one channel. RU entry 0 of the "
                                            "window's table is written 256 times with its own value after "
                                            "packet 2 is bound, so packet 3 computes its own weights and "
                                            "opens a new window that packets 4 to 6 reuse")
    tones = 32
    case.ru(0, 0, 0, tones, 2, 4)
    base = small_channels(case.rng, tones)
    noise = snr_noise(base, 25)
    for tag in range(1, 7):
        case.packet(tag, drifted(case.rng, base), noise, 4, symbols=1, policy=1, nw_code=1)
    for _ in range(256):
        case.write_after(1, lm.REG_RU_BASE, lm.ru_entry_word(0, tones, 2, 4))
    cases.append(case)

    # A write to another table leaves the window alone
    case = Case("ru_write_other_table", E2E, "Short delay, Nw = 4, on one channel. Table 1 is written "
                                             "after packet 2 is bound, which leaves the window on table 0 "
                                             "running, so packets 2 to 5 reuse the first bank")
    case.ru(0, 0, 0, tones, 2, 4)
    base = small_channels(case.rng, tones)
    noise = snr_noise(base, 25)
    for tag in range(1, 7):
        case.packet(tag, drifted(case.rng, base), noise, 4, symbols=1, policy=1, nw_code=1)
    case.write_after(1, lm.REG_RU_BASE + 0x40, lm.ru_entry_word(0, tones, 1, 2))
    cases.append(case)
    return cases


def full_scale(case, first, seed_scale=1.0):
    """Replace the data of the beats from index first on by samples at full scale."""
    rng = case.rng
    for index in range(first, len(case.data)):
        tuser, last, _ = case.data[index]
        parts = rng.choice([-32768, -32767, 32767], size=(8, 2)) * seed_scale
        samples = [(int(re), int(im)) for re, im in parts]
        case.data[index] = (tuser, last, lm.pack_data(samples))


def counter_cases():
    cases = []

    # Full-scale samples on every chain over RUs of every bits per symbol
    case = Case("sat_full_scale_8x4", FULL, "8x4, 12 RUs of 4 tones with 1 to 12 bits per symbol "
                                                       "and 1 to 4 streams on a weak channel, and every data "
                                                       "sample at full scale on every chain, so the equalizer "
                                                       "saturates, then a clean packet", ready_prob=60,
                gap_prob=20)
    for ru in range(12):
        case.ru(0, ru, 4 * ru, 4, ru % 4 + 1, ru + 1)
    streams = [tone // 4 % 4 + 1 for tone in range(48)]
    h = full_channels(case.rng, 48) * 2.0 ** -3
    before = len(case.data)
    case.packet(1, quantize_q15(h), snr_noise(h, 30), 4, symbols=2, phase=True, streams=streams)
    full_scale(case, before)
    h = full_channels(case.rng, 48)
    case.packet(2, h, snr_noise(h, 30), 4, symbols=1, phase=True, streams=streams)
    cases.append(case)

    # One tiny tone under a large noise variance saturates the loading and the loaded diagonal
    case = Case("sat_gram_loading_one_tone", E2E, "A 1-tone packet whose channel entries are one LSB under a "
                                                  "noise variance of 2^-8, so its loading and loaded diagonal "
                                                  "saturate once each, between two clean packets")
    case.ru(0, 0, 0, 1, 2, 2)
    case.ru(1, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    case.packet(1, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1)
    tiny = np.array([[[1 + 1j, -1 + 0j], [0 + 1j, 1 - 1j]]]) / 32768
    case.packet(2, tiny, [2.0 ** -8] * 2, 2, symbols=2)
    h = small_channels(case.rng, 16)
    case.packet(3, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1)
    cases.append(case)

    # A gain drop inside a wide gain window saturates the correction
    case = Case("sat_track_gain_drop", E2E, "Short delay, Nw = 4, with gain_min at 0.1. The channel amplitude "
                                            "and noise drop to 0.45 and 0.2 from tag 3 on, so tags 3 to 5 "
                                            "pass the detector with a correction above 2 that saturates, and "
                                            "tag 6 reuses the bank that tag 5 computed")
    case.write(lm.REG_GAIN_WINDOW, 0x20000199)
    case.ru(0, 0, 0, 32, 2, 4)
    base = small_channels(case.rng, 32)
    noise = snr_noise(base, 25)
    for tag in range(1, 7):
        scale = 1.0 if tag < 3 else 0.45
        turn = np.exp(1j * case.rng.uniform(-0.3, 0.3))
        case.packet(tag, quantize_q15(base * scale * turn), [n * scale ** 2 for n in noise], 4, symbols=1,
                    policy=1, nw_code=1)
    cases.append(case)

    # Weak streams 0 and 1 saturate only the determinant floor of block A
    case = Case("sat_inv_floor_a_8x4", FULL, "8x4, 16 tones at 40 dB whose streams 0 and 1 are 48 dB below "
                                             "streams 2 and 3, so the determinant floor of block A saturates "
                                             "on every tone and that of block E on none")
    case.ru(0, 0, 0, 16, 4, 2)
    h = full_channels(case.rng, 16)
    h[:, :, :2] *= 2.0 ** -8
    case.packet(1, quantize_q15(h), snr_noise(h, 40), 2, symbols=2, phase=True)
    cases.append(case)

    # A stream that is mostly below 2^-10 pulls the SINR summary under its range
    case = Case("sinr_summary_low_clamp", E2E, "SINR clamp 0 to 4095 at 0 dB, with stream 1 30 dB below stream "
                                               "0 on odd tones and 54 dB below on even tones, so stream 1's mean "
                                               "SINR is below the 12-bit range and clamps")
    case.write(lm.REG_SINR_CLAMP, 0x0FFF0000)
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    h[:, :, 1] *= 2.0 ** -5
    h[::2, :, 1] *= 2.0 ** -4
    case.packet(1, quantize_q15(h), snr_noise(h, 0), 4, symbols=1)
    cases.append(case)

    # A packet closed before its first estimate reads only past its watermark
    case = Case("chest_closed_at_once", E2E, "Packet 1 sends no estimate beat and is closed at once by packet "
                                             "2's first beat, so both symbols of its 8 tones read past "
                                             "watermark 0 and leave with reason 5")
    case.ru(0, 0, 0, 8, 2, 4)
    h = small_channels(case.rng, 8)
    case.packet(1, h, snr_noise(h, 25), 4, symbols=2)
    del case.chest[:]
    h = small_channels(case.rng, 8)
    case.packet(2, h, snr_noise(h, 25), 4, symbols=2)
    case.meta["recovery_tag"] = 2
    cases.append(case)

    # Long-delay builds aborted by channel jumps while the sink is mostly stalled
    case = Case("long_delay_abort_tready", E2E, "Long delay, Nw = 4, LD_INTERVAL 12, 64 tones, with the LLR "
                                                "sink 15 % ready and 30 % source gaps. The channel jumps at "
                                                "tag 4, after tag 3 stored its estimates, and at tag 9, the "
                                                "first packet of the window built by tag 7", ready_prob=15,
                sinr_ready_prob=50, gap_prob=30)
    case.write(lm.REG_LD_INTERVAL, 12)
    case.ru(0, 0, 0, 64, 2, 6)
    base = small_channels(case.rng, 64)
    noise = snr_noise(base, 25)
    for tag in range(1, 11):
        if tag in (4, 9):
            base = small_channels(case.rng, 64)
        turn = np.exp(1j * case.rng.uniform(-0.2, 0.2))
        case.packet(tag, quantize_q15(base * turn), noise, 6, symbols=1, policy=2, nw_code=1)
    cases.append(case)

    # A long-delay store with a framing error, which gets no background build
    case = Case("long_delay_unclean_store", E2E, "Long delay, Nw = 4, 32 tones on one channel, PIVOT_LIMIT 0 "
                                                 "so that every inverted tone counts in CNT_ILL_COND. Tag 3, "
                                                 "window packet 2, sends all its estimates without TLAST and is "
                                                 "closed by tag 4's first beat, so its stored bank is not clean "
                                                 "and is never built. Tag 6 computes and opens a new window "
                                                 "whose store, tag 8, is built in full, so CNT_ILL_COND ends "
                                                 "at 96")
    case.write(lm.REG_PIVOT_LIMIT, 0)
    case.ru(0, 0, 0, 32, 2, 4)
    base = small_channels(case.rng, 32)
    noise = snr_noise(base, 25)
    for tag in range(1, 9):
        turn = np.exp(1j * case.rng.uniform(-0.2, 0.2))
        case.packet(tag, quantize_q15(base * turn), noise, 4, symbols=1, policy=2, nw_code=1)
    case.chest[3 * 32 - 1] = set_last(case.chest[3 * 32 - 1], False)
    case.meta["recovery_tag"] = 4
    cases.append(case)

    # Short-delay handover while the LLR sink holds a beat of the packet before it
    case = Case("short_delay_handover_held", E2E, "Short delay, Nw = 2, on one channel. Tag 3 computes the "
                                                  "next bank while it reuses the live one, and its estimates "
                                                  "are sent only while the LLR sink holds a beat of tag 2, so "
                                                  "both banks are taken under held backpressure. Tag 4 "
                                                  "reuses the new bank and tag 5 computes again")
    case.ru(0, 0, 0, 32, 2, 4)
    base = small_channels(case.rng, 32)
    noise = snr_noise(base, 25)
    for tag in range(1, 6):
        turn = np.exp(1j * case.rng.uniform(-0.2, 0.2))
        case.packet(tag, quantize_q15(base * turn), noise, 4, symbols=2, policy=1 if tag < 5 else 0, nw_code=0)
    case.meta["llr_hold_tag"] = 2
    case.meta["chest_hold_tag"] = 3
    case.meta["llr_hold_cycles"] = 1500
    cases.append(case)
    return cases


def ended_tag_cases():
    cases = []

    # A beat with the tag of a packet whose stream has ended, then a clean packet
    for config, suffix in ((E2E, ""), (FULL, "_8x4")):
        for stream in ("chest", "data"):
            text = "estimate" if stream == "chest" else "data"
            case = Case(f"{stream}_ended_tag_beat{suffix}", config,
                        f"One {text} beat with tag 1 after packet 1's {text} TLAST, with no later descriptor "
                        "of tag 1, is dropped and counted, then a clean packet")
            streams = config.num_streams
            case.ru(0, 0, 0, 16, streams, 4)
            for tag in (1, 2):
                h = small_channels(case.rng, 16) if config is E2E else full_channels(case.rng, 16)
                case.packet(tag, h, snr_noise(h, 25), 4, symbols=2)
            if stream == "chest":
                case.chest.insert(16, (5 | (1 << 12), 1, case.chest[5][2]))
            else:
                case.data.insert(32, (lm.data_tuser(5, 1, 1, 32767, 0), 1, case.data[5][2]))
            cases.append(case)
    return cases


def closed_after_samples_cases():
    cases = []

    # A reuse packet closed by the next tag after its last sampled tone is still complete
    tones = 130
    stride = tones >> 6
    sent = 63 * stride + 1
    plans = ((E2E, "short_delay_closed_after_samples", 1, 3), (FULL, "long_delay_closed_after_samples_8x4", 2, 4))
    for config, name, policy, cut_tag in plans:
        mode = "Short" if policy == 1 else "Long"
        case = Case(name, config, f"{mode} delay, Nw = 4, {tones}-tone packets on one channel. Tag {cut_tag} sends "
                                  f"estimates of tones 0 to {sent - 1} without TLAST and is closed by tag "
                                  f"{cut_tag + 1}'s first beat. Its 64 sampled tones (stride {stride}, last "
                                  f"{63 * stride}) were all taken, so its detector job is complete and passes, "
                                  f"tones {sent} to {tones - 1} leave with reason 5 and the window goes on")
        streams = config.num_streams
        case.ru(0, 0, 0, tones, streams, 4)
        base = config_channels(case.rng, config, tones)
        noise = snr_noise(base, 25)
        for tag in range(1, 7):
            chest_last_at = sent - 1 if tag == cut_tag else None
            case.packet(tag, drifted(case.rng, base), noise, 4, symbols=1, policy=policy, nw_code=1,
                        chest_last_at=chest_last_at)
        cut = (cut_tag - 1) * tones + sent - 1
        case.chest[cut] = set_last(case.chest[cut], False)
        case.meta["recovery_tag"] = cut_tag + 1
        cases.append(case)
    return cases


def small_cases():
    cases = []

    # Recompute packets over both RUs and an uncovered tail
    case = Case("small_recompute", SMALL, "Small build, two recompute packets of 16 tones and two symbols. "
                                          "RU 0 has 2 streams on tones 0 to 7, RU 1 one stream of 64-QAM on "
                                          "tones 8 to 13, and tones 14 and 15 have no RU")
    case.ru(0, 0, 0, 8, 2, 4)
    case.ru(0, 1, 8, 6, 1, 6)
    streams = [2] * 8 + [1] * 6 + [0] * 2
    for tag in (1, 2):
        h = small_channels(case.rng, 16)
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=2, phase=True, streams=streams)
    cases.append(case)

    # Recompute packets under sink backpressure and source gaps
    case = Case("small_backpressure", SMALL, "Small build, two recompute packets of 16 tones and three symbols "
                                             "with the RU layout of small_recompute, the LLR sink 30 % ready, "
                                             "the SINR sink 40 % ready and 30 % source gaps", ready_prob=30,
                sinr_ready_prob=40, gap_prob=30)
    case.ru(0, 0, 0, 8, 2, 4)
    case.ru(0, 1, 8, 6, 1, 6)
    for tag in (3, 4):
        h = small_channels(case.rng, 16)
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=3, phase=True, streams=streams)
    cases.append(case)

    # Short-delay window that hands over to the bank of window packet Nw
    case = Case("small_short_delay", SMALL, "Small build, short delay with Nw = 2 on one channel with a small "
                                            "gain and phase step per packet. Tag 1 computes, tags 2 and 3 "
                                            "reuse its bank, tag 3 also computes the next bank, and tag 4 "
                                            "reuses that one")
    case.ru(1, 0, 0, 16, 2, 4)
    base = small_channels(case.rng, 16)
    noise = snr_noise(base, 25)
    for tag in range(1, 5):
        case.packet(tag, drifted(case.rng, base), noise, 4, symbols=2, phase=True, ru_sel=1, policy=1,
                    nw_code=0)
    cases.append(case)

    # Tone count above MAX_TONES, then a clean packet
    case = Case("small_malformed", SMALL, "Small build, a descriptor with tone count 17 of MAX_TONES 16, whose "
                                          "data leave with reason 3, then a clean packet")
    case.ru(0, 0, 0, 16, 2, 4)
    h = small_channels(case.rng, 16)
    case.packet(1, h, snr_noise(h, 25), 4, symbols=1, tone_count=17)
    h = small_channels(case.rng, 16)
    case.packet(2, h, snr_noise(h, 25), 4, symbols=2)
    case.meta["recovery_tag"] = 2
    cases.append(case)

    # Name the command that rewrites these folders
    for case in cases:
        case.meta["generator"] = "dv/model/gen_cases.py --only small_ --skip-accuracy"
    return cases


# RU layouts of the odd builds: (start, length, streams, bits), tones past the last RU uncovered
ODD_BUILDS = {
    "odd3": (ODD3, ((0, 12, 3, 4), (12, 8, 2, 6), (20, 8, 1, 2), (28, 2, 3, 8))),
    "odd1": (ODD1, ((0, 10, 1, 4), (10, 4, 1, 6))),
}


def odd_cases():
    cases = []
    for build, (config, layout) in ODD_BUILDS.items():
        cases += sized_build_cases(build, config, layout)

    # Name the command that rewrites these folders
    for case in cases:
        case.meta["generator"] = "dv/model/gen_cases.py --only odd --skip-accuracy"
    return cases


# RU layouts of the builds at the edges of the parameter range
EDGE_BUILDS = {
    "one": (ONE, ((0, 10, 1, 4), (10, 4, 1, 6))),
    "wide2": (WIDE2, ((0, 12, 2, 4), (12, 8, 1, 6), (20, 8, 2, 2), (28, 2, 1, 8))),
}


def edge_cases():
    cases = []
    for build, (config, layout) in EDGE_BUILDS.items():
        built = sized_build_cases(build, config, layout)
        if build == "wide2":
            built.append(wide2_stream_limits_case(layout))

        # Name the command that rewrites these folders
        for case in built:
            case.meta["generator"] = f"dv/model/gen_cases.py --only {build}_ --skip-accuracy"
        cases += built
    return cases


def wide2_stream_limits_case(layout):
    # Alternate clean packets with RUs at and past the stream limits of 8 chains and 2 streams
    config = WIDE2
    tones = config.max_tones
    plan = [0] * tones
    for start, length, count, _ in layout:
        plan[start:start + length] = [count] * length
    case = Case("wide2_desc_stream_limits", config,
                "Build of 8 chains, 2 streams, 32 tones and 4 RUs. An RU of 4 streams with all 8 chains "
                "active and an RU of 2 streams with only chain 7 active are descriptor errors. Clean "
                "packets around them use every chain, and one uses 2-stream RUs on chains 0 and 7 only")
    for entry, (start, length, count, bits) in enumerate(layout):
        case.ru(0, entry, start, length, count, bits)
    case.ru(1, 0, 0, 16, 4, 4)
    case.ru(2, 0, 0, 16, 2, 4)
    packets = ((1, 0xFF, 0, plan), (2, 0xFF, 1, 4), (3, 0x81, 2, [2] * 16 + [0] * 16), (4, 0x80, 2, 2),
               (5, 0xFF, 0, plan))
    for tag, mask, ru_sel, streams in packets:
        h = small_channels(case.rng, tones, chains=8, streams=2)
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=1, chain_mask=mask, ru_sel=ru_sel,
                    streams=streams if isinstance(streams, list) else None)
    case.meta["recovery_tag"] = 5
    return case


def sized_build_cases(build, config, layout):
    cases = []
    tones = config.max_tones
    chains = config.num_chains
    streams = config.num_streams
    size = f"{chains} chains, {streams} stream{'s' if streams > 1 else ''}, {tones} tones and {config.num_rus} RUs"
    full_mask = (1 << chains) - 1

    def channels(rng, count=tones):
        return small_channels(rng, count, chains=chains, streams=streams)

    def tone_streams(entries):
        plan = [0] * tones
        for start, length, count, _ in entries:
            plan[start:start + length] = [count] * length
        return plan

    def table(case, index, entries):
        for entry, (start, length, count, bits) in enumerate(entries):
            case.ru(index, entry, start, length, count, bits)

    plan = tone_streams(layout)

    # Recompute packets over every RU and the uncovered tail
    case = Case(f"{build}_recompute", config, f"Build of {size}, two recompute packets of two symbols with "
                                              "common-phase rotation over RUs of "
                + ", ".join(str(count) for _, _, count, _ in layout) + " streams and an uncovered tail")
    table(case, 0, layout)
    for tag in (1, 2):
        h = channels(case.rng)
        case.packet(tag, h, snr_noise(h, 25), 4, symbols=2, phase=True, streams=plan)
    cases.append(case)

    # Bits per symbol 1 to 12 over the RUs of every table
    per_table = len(layout)
    packets = -(-12 // per_table)
    case = Case(f"{build}_bits_mixed", config, f"Build of {size}, bits per symbol 1 to 12 spread over the RUs "
                                               f"of {packets} packets at 35 dB, one table each")
    tables = []
    for packet in range(packets):
        bits = [min(12, per_table * packet + entry + 1) for entry in range(per_table)]
        tables.append([(start, length, count, bits[entry]) for entry, (start, length, count, _) in enumerate(layout)])
    for packet, entries in enumerate(tables[:4]):
        table(case, packet, entries)
    for packet, entries in enumerate(tables):
        if packet >= 4:
            # Rewrite a table once the packet before has been accepted
            for entry, (start, length, count, bits) in enumerate(entries):
                case.write_after(packet - 1, lm.REG_RU_BASE + 0x40 * (packet % 4) + 4 * entry,
                                 lm.ru_entry_word(start, length, count, bits), bound=False)
        h = channels(case.rng)
        case.packet(1 + packet, h, snr_noise(h, 35), 4, symbols=1, ru_sel=packet % 4, streams=plan)
    cases.append(case)

    # Short-delay windows with a handover and a channel jump
    case = Case(f"{build}_short_delay", config, f"Build of {size}, short delay with Nw = 2 and a small gain and "
                                                "phase step per packet. Tag 3 computes the next bank, tag 4 "
                                                "sees a new channel and trips, and tags 5 and 6 open a new "
                                                "window")
    table(case, 1, layout)
    base = channels(case.rng)
    noise = snr_noise(base, 25)
    for tag in range(1, 7):
        if tag == 4:
            base = channels(case.rng)
        case.packet(tag, drifted(case.rng, base), noise, 4, symbols=2, phase=True, ru_sel=1,
                    policy=1, nw_code=0, streams=plan)
    cases.append(case)

    # Long-delay windows, tripped by the noise of the last built chain alone
    case = Case(f"{build}_long_delay", config, f"Build of {size}, long delay with Nw = 4 on one channel with "
                                               "small gain and phase steps. Tags 3 and 7 store H for the next "
                                               f"window, and at tag 9 the noise of chain {chains - 1} alone "
                                               "rises 6 dB, which trips and discards the build of tag 7")
    table(case, 2, layout)
    base = channels(case.rng)
    noise = snr_noise(base, 25)
    for tag in range(1, 11):
        level = list(noise)
        if tag == 9:
            level[chains - 1] *= 4
        case.packet(tag, drifted(case.rng, base), level, 4, symbols=1, ru_sel=2, policy=2, nw_code=1,
                    streams=plan)
    cases.append(case)

    # One stream more than the build, with every chain active
    case = Case(f"{build}_desc_streams_over_build", config,
                f"Build of {size}, a descriptor whose table has an RU of {streams + 1} streams with all "
                f"{chains} chains active, between two clean packets, so its data leave with reason 3")
    table(case, 0, layout)
    case.ru(1, 0, 0, 8, streams + 1, 4)
    h = channels(case.rng)
    case.packet(1, h, snr_noise(h, 25), 4, symbols=1, streams=plan)
    h = channels(case.rng)
    case.packet(2, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1, chain_mask=full_mask)
    h = channels(case.rng)
    case.packet(3, h, snr_noise(h, 25), 4, symbols=1, streams=plan)
    case.meta["recovery_tag"] = 3
    cases.append(case)

    # Chain mask with only the chains outside the build
    if chains < 8:
        case = Case(f"{build}_desc_chain_mask_outside", config,
                    f"Build of {size}, a descriptor whose chain mask sets only chains {chains} to 7, between two "
                    "clean packets, so its data leave with reason 3")
        table(case, 0, layout)
        for tag, mask in ((1, full_mask), (2, 0xFF & ~full_mask), (3, full_mask)):
            h = channels(case.rng)
            case.packet(tag, h, snr_noise(h, 25), 4, symbols=1, chain_mask=mask, streams=plan)
        case.meta["recovery_tag"] = 3
        cases.append(case)

    # One built chain masked while its lane carries live samples near full scale
    if chains > 1:
        masked = 1
        case = Case(f"{build}_chain_masked", config, f"Build of {size}, chain {masked} masked while its estimates "
                                                     "and data run near full scale, then a packet with every "
                                                     "chain")
        table(case, 0, layout)
        h = channels(case.rng)
        h[:, masked, :] = quantize_q15(0.9 * np.exp(1j * case.rng.uniform(-np.pi, np.pi, (tones, streams))))
        before = len(case.data)
        case.packet(1, h, snr_noise(h, 25), 4, symbols=2, phase=True, chain_mask=full_mask & ~(1 << masked),
                    streams=plan)
        for index in range(before, len(case.data)):
            tuser, last, tdata = case.data[index]
            samples = lm.unpack_data(tdata)
            samples[masked] = tuple(int(v) for v in case.rng.choice([-32768, 32767], 2))
            case.data[index] = (tuser, last, lm.pack_data(samples))
        h = channels(case.rng)
        case.packet(2, h, snr_noise(h, 25), 4, symbols=2, phase=True, streams=plan)
        cases.append(case)

    # Live values on every lane outside the build
    lanes = f"every stream lane at and above {streams}"
    if chains < 8:
        lanes = f"every chain lane at and above {chains} and " + lanes
    case = Case(f"{build}_unbuilt_lanes", config, f"Build of {size}, {lanes} of the estimates and the data "
                                                  "carries live values, with every chain-mask bit set, which the "
                                                  "block must ignore")
    table(case, 0, layout)
    for tag in (1, 2):
        h = channels(case.rng)
        live = (case.rng.standard_normal((tones, 8, 4)) + 1j * case.rng.standard_normal((tones, 8, 4))) * 0.3
        wide = quantize_q15(live)
        wide[:, :chains, :streams] = h
        case.packet(tag, wide, snr_noise(h, 25) + [2.0 ** -4] * (8 - chains), 4, symbols=2, phase=True,
                    chain_mask=0xFF, streams=plan)
    cases.append(case)

    # Backpressure on the LLR and SINR sinks with source gaps
    case = Case(f"{build}_backpressure", config, f"Build of {size}, three recompute packets of three symbols "
                                                 "with the LLR sink 30 % ready, the SINR sink 40 % ready and "
                                                 "30 % source gaps", ready_prob=30, sinr_ready_prob=40,
                gap_prob=30)
    table(case, 3, layout)
    for tag in (4, 5, 6):
        h = channels(case.rng)
        case.packet(tag, h, snr_noise(h, 25), 6, symbols=3, phase=True, ru_sel=3, streams=plan)
    cases.append(case)
    return cases


def accuracy_cases(tones):
    cases = []
    for cond in COND_BINS:
        for snr in SNR_POINTS:
            name = f"acc_cond{cond}_snr{snr}"
            bits = SNR_BITS[snr]
            case = Case(name, FULL, f"Accuracy run, 8x4 channels respread to condition number {cond} "
                                    f"at {snr} dB, {bits} bits per symbol, pivot limit at its reset value, "
                                    f"every {SPREAD_EVERY}th channel with its weak direction spread evenly "
                                    "over the streams")
            case.meta["cond"] = cond
            case.meta["snr"] = snr
            case.meta["bits"] = bits
            case.meta["spread_every"] = SPREAD_EVERY
            case.write(lm.REG_PIVOT_LIMIT, ACCURACY_PIVOT_LIMIT)
            case.ru(0, 0, 0, tones, 4, bits)
            rng = case.rng
            spread_rng = rng_for(f"{name}_spread_weak")
            channels = []
            for index in range(tones):
                # Draw the respread channel every time so that the channels kept stay as they were
                h = respread(rayleigh(rng), cond, index % 2 == 1)
                if index % SPREAD_EVERY == SPREAD_EVERY - 1:
                    h = spread_weak(spread_rng, cond)
                channels.append(quantize_q15(h / 2))
            h = np.stack(channels)
            case.packet(1, h, snr_noise(h, snr), bits, symbols=1, phase=True)
            cases.append(case)
    return cases

def slot_reuse_cases():
    cases = []

    # A packet that leaves before its weights are written must not lend its slot to the next one
    for config, suffix in ((E2E, ""), (FULL, "_8x4")):
        case = Case(f"slot_reuse_during_build{suffix}", config,
                    "Short delay, Nw = 16. Tag 1 opens the window with 64 tones of estimates and sends no data, "
                    "so tag 2's first data beat closes it. Tags 2 to 4 reuse its bank and fill the four "
                    "contexts, and SINR_CLAMP drops sinr_max to 1.0 before tag 5 is accepted into the slot "
                    "that tag 1 leaves. Tags 2 to 4 must see weights clamped with tag 1's limits")
        streams = config.num_streams
        case.ru(0, 0, 0, 64, streams, 4)
        case.ru(1, 0, 0, 8, streams, 4)
        channels = small_channels if config is E2E else full_channels
        base = channels(case.rng, 64)
        noise = snr_noise(base, 25)
        for tag in range(1, 5):
            case.packet(tag, base, noise, 4, symbols=1, policy=1, nw_code=3)
        del case.data[:64]
        h = channels(case.rng, 8)
        case.packet(5, h, snr_noise(h, 25), 4, symbols=1, ru_sel=1)
        case.write_between(3, lm.REG_SINR_CLAMP, (0x580 << 16) | 0x200)
        cases.append(case)
    return cases


def window_run(name, config, text, policy, nw_code, count, tones=32, symbols=2, jumps=(), early=None,
               ld_interval=None, pivot_zero=False, ready_prob=100):
    """Packets of one policy on one channel with small gain and phase steps. jumps: packets (from 0) that
    see a new channel. early: {packet: tone} with the estimate TLAST on that tone."""
    case = Case(name, config, text, ready_prob=ready_prob)
    if ld_interval is not None:
        case.write(lm.REG_LD_INTERVAL, ld_interval)
    if pivot_zero:
        case.write(lm.REG_PIVOT_LIMIT, 0)
    if config is E2E:
        case.ru(0, 0, 0, tones, 2, 4)
        channels = lambda: small_channels(case.rng, tones)
        streams = None
    else:
        half = tones // 2
        case.ru(0, 0, 0, half, 4, 4)
        case.ru(0, 1, half, tones - half, 2, 6)
        channels = lambda: full_channels(case.rng, tones)
        streams = [4] * half + [2] * (tones - half)
    base = channels()
    noise = snr_noise(base, 25)
    policies = policy if isinstance(policy, list) else [policy] * count
    for index in range(count):
        if index in jumps:
            base = channels()
        case.packet(1 + index % 15, drifted(case.rng, base), noise, 4, symbols=symbols,
                    policy=policies[index], nw_code=nw_code, streams=streams,
                    chest_last_at=(early or {}).get(index))
    return case


def long_delay_window_cases():
    cases = []

    # Back-to-back windows at Nw = 2 and 16
    cases.append(window_run(
        "long_delay_nw2_windows", E2E,
        "Long delay, Nw = 2, LD_INTERVAL 2, nine 32-tone packets of two symbols on one channel with the LLR "
        "sink 25 % ready, so that estimates run ahead of data. Tags 3, 5 and 7 store their estimates as "
        "window packet 2, and each bank is built after the store and taken by the next window's first "
        "packet (tags 4, 6 and 8)", 2, 0, 9, ld_interval=2, ready_prob=25))
    cases.append(window_run(
        "long_delay_nw2_windows_8x4", FULL,
        "8x4 long delay, Nw = 2, LD_INTERVAL 40, nine 32-tone packets of two symbols on one channel. Each "
        "build of 32 tones at 40 cycles per tone is late for the next window's first packet (tags 4, 6 and "
        "8), which waits for it", 2, 0, 9, ld_interval=40))
    cases.append(window_run(
        "long_delay_nw16_windows", E2E,
        "Long delay, Nw = 16, LD_INTERVAL 200, 35 packets of 16 tones and two symbols on one channel with "
        "the LLR sink 30 % ready. Tag 3 stores its estimates as window packet 2 and the build runs at one "
        "tone per 200 cycles across the window. Packet 18 (tag 3 again) opens the second window on that "
        "bank, and packet 19 stores for the third", 2, 3, 35, tones=16, ld_interval=200, ready_prob=30))
    cases.append(window_run(
        "long_delay_nw16_windows_8x4", FULL,
        "8x4 long delay, Nw = 16, LD_INTERVAL 0 (16 cycles per tone), 35 packets of 16 tones and two "
        "symbols on one channel. The build stored by window packet 2 is done long before packet 18 opens "
        "the second window on it", 2, 3, 35, tones=16, ld_interval=0))

    # Channel jumps at the significant positions of a window
    cases.append(window_run(
        "long_delay_jump_before_store", E2E,
        "Long delay, Nw = 4, ten 32-tone packets. The channel changes at tag 2, window packet 1, before any "
        "store, which trips and leaves with reason 8. Tag 3 computes on the new channel and opens a window "
        "whose packet 2 (tag 5) stores for tag 8", 2, 1, 10, jumps=(1,)))
    cases.append(window_run(
        "long_delay_jump_at_store_8x4", FULL,
        "8x4 long delay, Nw = 4, ten 32-tone packets. The channel changes at tag 3, window packet 2, which "
        "trips while it stores its estimates, so the store is discarded and tag 4 computes and opens a new "
        "window", 2, 1, 10, jumps=(2,)))
    cases.append(window_run(
        "long_delay_jump_during_build_8x4", FULL,
        "8x4 long delay, Nw = 16, LD_INTERVAL 255, 24 packets of 16 tones. Tag 3 stores, and the channel "
        "changes at tag 10, window packet 9, while the build of 4,080 cycles runs, so it trips and the "
        "build is discarded. Tag 11 computes and opens a new window", 2, 3, 24, tones=16, symbols=1,
        jumps=(9,), ld_interval=255))
    cases.append(window_run(
        "long_delay_jump_last_packet", E2E,
        "Long delay, Nw = 4, ten 32-tone packets. The channel changes at tag 5, the window's last packet, "
        "after the build of tag 3's store, which trips and frees the built bank unused. Tag 6 computes and "
        "opens a new window", 2, 1, 10, jumps=(4,)))

    # Early estimate TLAST on the packet that would open a window
    cases.append(window_run(
        "opener_tlast_early_recompute_8x4", FULL,
        "8x4 recompute, PIVOT_LIMIT 0, four 32-tone packets. Tag 1 ends its estimates with TLAST on tone 20, "
        "so its tones 21 to 31 leave with reason 5, and tags 2 to 4 compute their own banks in full",
        0, 0, 4, early={0: 20}, pivot_zero=True))
    for config, suffix in ((E2E, ""), (FULL, "_8x4")):
        size = "" if config is E2E else "8x4 "
        cases.append(window_run(
            f"opener_tlast_early_short_delay{suffix}", config,
            f"{size}Short delay, Nw = 2, PIVOT_LIMIT 0, six 32-tone packets. Tag 1 computes with its estimate "
            "TLAST on tone 20, so its bank is not clean and serves only tag 1. Tag 2 falls back to compute-now "
            "and opens the window, tags 3 and 4 reuse its bank, and tag 4 also computes the bank that tags 5 "
            "and 6 reuse", 1, 0, 6, early={0: 20}, pivot_zero=True))
        cases.append(window_run(
            f"opener_tlast_early_long_delay{suffix}", config,
            f"{size}Long delay, Nw = 4, PIVOT_LIMIT 0, nine 32-tone packets. Tag 1 computes with its estimate "
            "TLAST on tone 20, so its bank is not clean and serves only tag 1. Tag 2 falls back to compute-now "
            "and opens the window, and tags 4 and 8 store the banks of the next windows",
            2, 1, 9, early={0: 20}, pivot_zero=True))

        # Early estimate TLAST on the long-delay store, after its last sampled tone
        cases.append(window_run(
            f"long_delay_store_tlast_early{suffix}", config,
            f"{size}Long delay, Nw = 4, PIVOT_LIMIT 0, eleven 66-tone packets. Tag 3, window packet 2, ends "
            "its estimates with TLAST on tone 63, its last sampled tone, so its detector job is complete and "
            "passes, its partial bank is released without a build and its tones 64 and 65 leave with reason "
            "5. Tags 4 and 5 keep the live bank, tag 6 computes and opens a new window, and tag 8 stores for "
            "tag 11", 2, 1, 11, tones=66, early={2: 63}, pivot_zero=True))

    # Early estimate TLAST on the store before its last sampled tone
    cases.append(window_run(
        "long_delay_store_tlast_early_trip", E2E,
        "Long delay, Nw = 4, PIVOT_LIMIT 0, eleven 32-tone packets. Tag 3, window packet 2, ends its "
        "estimates with TLAST on tone 20, so its detector job misses samples 21 to 31 and trips. Its tones "
        "leave with reason 8 up to tone 20 and reason 5 after, its partial bank gets no build, and tag 4 "
        "computes and opens a new window", 2, 1, 11, early={2: 20}, pivot_zero=True))
    return cases


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default=CASE_ROOT)
    parser.add_argument("--only", default="")
    parser.add_argument("--accuracy-tones", type=int, default=64)
    parser.add_argument("--skip-accuracy", action="store_true")
    args = parser.parse_args()

    cases = (e2e_cases() + full_cases() + held_swap_cases() + waiting_beat_cases() + inv_invalid_cases()
             + cond_equal_basis_cases() + high_load_cases() + ru_write_cases() + counter_cases() + ended_tag_cases()
             + closed_after_samples_cases() + small_cases() + odd_cases() + edge_cases() + slot_reuse_cases()
             + long_delay_window_cases() + llr_clip_cases() + reason_overlap_cases()
             + detector_window_cases() + soft_bit_probe_cases()
             + recover_unclean_window_cases() + recover_index_error_cases()
             + [recover_desc_error_gap_one(), recover_unclean_trip_one()] + recover_four_after_cases()
             + [reuse_tag_after_discard_one()])
    cases += held_beat_cases()
    if not args.skip_accuracy:
        cases += accuracy_cases(args.accuracy_tones)
    for case in cases:
        if args.only and args.only not in case.name:
            continue
        outputs = case.emit(args.out)
        erased = sum(1 for tuser, _, _ in outputs.llr if ((tuser >> 8) & 0xF) > 1)
        print(f"gen_cases: {case.name}: {len(outputs.llr)} LLR beats ({erased} erased), "
              f"{len(outputs.sinr)} SINR beats", flush=True)
    return 0



def overdriven_packet(case, tag, channels, noise, bits, overdrive, symbols=1):
    """A recompute packet whose symbols on the tones in overdrive sit at 1.3 times an outermost corner."""
    tones, chains, stream_count = channels.shape
    codes = [encode_noise(v) for v in noise] + [(0, 0)] * (8 - chains)
    case.descs.append(lm.pack_desc(tones, (1 << chains) - 1, codes, tag=tag))
    chest_before = len(case.chest)
    data_before = len(case.data)
    for tone in range(tones):
        h = [[(0, 0)] * 4 for _ in range(8)]
        for r in range(chains):
            h[r][:stream_count] = to_q15(channels[tone, r, :])
        case.chest.append((tone | (tag << 12), int(tone == tones - 1), lm.pack_chest(h)))

    # Corner symbols past the constellation on the overdriven tones
    per_tone = bits if isinstance(bits, list) else [bits] * tones
    variances = np.array([decode_noise(*c) for c in codes[:chains]])
    for symbol in range(symbols):
        for tone in range(tones):
            x = qam_symbols(case.rng, stream_count, per_tone[tone])
            if tone in overdrive:
                bits_i, bits_q = (per_tone[tone] + 1) // 2, per_tone[tone] // 2
                spacing = np.sqrt(3.0 / (4 ** bits_i + 4 ** bits_q - 2))
                signs = case.rng.choice([-1.0, 1.0], (stream_count, 2))
                x = 1.3 * spacing * (signs[:, 0] * (2 ** bits_i - 1) + 1j * signs[:, 1] * (2 ** bits_q - 1))
            noise_draw = case.rng.standard_normal(chains) + 1j * case.rng.standard_normal(chains)
            y = channels[tone] @ x + noise_draw * np.sqrt(variances / 2)
            samples = to_q15(y) + [(0, 0)] * (8 - chains)
            case.data.append((lm.data_tuser(tone, symbol, tag, 32767, 0),
                              int(symbol == symbols - 1 and tone == tones - 1), lm.pack_data(samples)))
    case.sizes.append((len(case.chest) - chest_before, len(case.data) - data_before))


def llr_clip_cases():
    cases = []

    # 4096-QAM with corner symbols past the outermost points, at scales that keep the clipped LLR unsaturated
    for config, suffix in ((E2E, ""), (FULL, "_8x4")):
        size = "" if config is E2E else "8x4 "
        case = Case(f"llr_clip_4096qam{suffix}", config,
                    f"{size}Two recompute packets of 32 tones at 36 dB, 4096-QAM and 2048-QAM, with the symbols "
                    "of every odd tone at 1.3 times an outermost corner. Packet 1 has LLR_SCALE 3, so the "
                    "clipped LLR of a strong tone stays below saturation. Packet 2 has PIVOT_LIMIT 0, so every "
                    "tone is ill-conditioned and derated by ILL_DERATE 64, with LLR_SCALE 12")
        case.meta["generator"] = "dv/model/gen_cases.py --only llr_clip --skip-accuracy"
        case.write(lm.REG_LLR_SCALE, 3)
        if config is E2E:
            case.ru(0, 0, 0, 24, 2, 12)
            case.ru(1, 0, 0, 24, 2, 11)
            layout = None
        else:
            layout = ((0, 8, 4, 12), (8, 8, 2, 12), (16, 8, 1, 11), (24, 8, 3, 12))
            for entry, (start, length, streams, bits) in enumerate(layout):
                case.ru(0, entry, start, length, streams, bits)
        overdrive = set(range(1, 32, 2))
        for tag in (1, 2):
            if config is E2E:
                h = small_channels(case.rng, 32)
                bits = 12 if tag == 1 else 11
            else:
                h = full_channels(case.rng, 32)
                bits = [12] * 16 + [11] * 8 + [12] * 8
            overdriven_packet(case, tag, h, snr_noise(h, 36), bits, overdrive)
        if config is E2E:
            # Second packet on the 2048-QAM table
            desc = case.descs[1]
            case.descs[1] = desc | (1 << 117)
        case.write_between(0, lm.REG_PIVOT_LIMIT, 0)
        case.write_between(0, lm.REG_LLR_SCALE, 12)
        cases.append(case)
    return cases


class SpreadCase(Case):
    """A case whose counters_exp.txt allows a range on the counters in spread."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.spread = {}

    def run_model(self):
        outputs = super().run_model()
        for addr, amount in self.spread.items():
            outputs.spread[addr] = outputs.spread.get(addr, 0) + amount
        return outputs


def reason_overlap_cases():
    cases = []

    # Several erasure causes on one tone, where the lowest code must win
    for config, suffix in ((E2E, ""), (FULL, "_8x4")):
        size = "" if config is E2E else "8x4 "
        case = SpreadCase(f"reason_overlap{suffix}", config,
                    f"{size}Seven 16-tone packets of two symbols, RU on tones 0 to 11 and tones 12 to 15 "
                    "uncovered. Tag 1: estimate index wrong on tones 3 and 13 and data tone index wrong on "
                    "symbol 0 tone 3 (reasons 4, 6 and 4 over 6 and 7), data symbol index wrong on symbol 1 "
                    "tone 6. Tag 2: estimate TLAST on tone 10 and data tone index wrong on symbol 0 tone 13 "
                    "(reason 5 over 7, 4 over 5). Tag 3: reserved policy with a data index error (3 over 4). "
                    "Tags 5 and 6 open a short-delay window, and tag 6 sees a new channel, trips, and has a "
                    "data index error on tone 2 (4 over 8). Tags 4 and 7 are clean")
        case.meta["generator"] = "dv/model/gen_cases.py --only reason_overlap --skip-accuracy"
        streams = 2 if config is E2E else 4
        case.ru(0, 0, 0, 12, streams, 4)
        channels = (lambda: small_channels(case.rng, 16)) if config is E2E else (lambda: full_channels(case.rng, 16))
        base = channels()
        starts = []
        for tag, policy in ((1, 0), (2, 0), (3, 3), (4, 0), (5, 1), (6, 1), (7, 0)):
            h = channels() if tag == 6 else base
            starts.append((len(case.chest), len(case.data)))
            case.packet(tag, h, snr_noise(h, 25), 4, symbols=2, policy=policy, nw_code=0,
                        streams=[streams] * 12 + [0] * 4)
        chest_of = lambda tag, tone: starts[tag - 1][0] + tone
        data_of = lambda tag, symbol, tone: starts[tag - 1][1] + 16 * symbol + tone

        # Tag 1
        case.chest[chest_of(1, 3)] = retag_index(case.chest[chest_of(1, 3)], 5)
        case.chest[chest_of(1, 13)] = retag_index(case.chest[chest_of(1, 13)], 14)
        case.data[data_of(1, 0, 3)] = retag_index(case.data[data_of(1, 0, 3)], 4)
        tuser, last, tdata = case.data[data_of(1, 1, 6)]
        case.data[data_of(1, 1, 6)] = (tuser & ~(0xFFF << 12), last, tdata)

        # Tag 2, with the estimate beats after tone 10 removed
        case.data[data_of(2, 0, 13)] = retag_index(case.data[data_of(2, 0, 13)], 12)
        case.chest[chest_of(2, 10)] = set_last(case.chest[chest_of(2, 10)], True)
        del case.chest[chest_of(2, 11):chest_of(2, 16)]
        starts = [(c - 5 if index > 1 else c, d) for index, (c, d) in enumerate(starts)]

        # Tag 3 and tag 6
        case.data[data_of(3, 0, 7)] = retag_index(case.data[data_of(3, 0, 7)], 9)
        case.data[data_of(6, 0, 2)] = retag_index(case.data[data_of(6, 0, 2)], 3)
        case.sizes[1] = (case.sizes[1][0] - 5, case.sizes[1][1])

        # Leave open whether the index error inside the descriptor error counts as a malformed case
        case.spread[lm.CNT_MALFORMED + 4 * lm.MAL_DATA_ORDER] = 1
        cases.append(case)
    return cases


def detector_window_cases():
    cases = []

    # One step per kind, each chosen so that exactly one test of the detector trips or none does
    def step(kind, h, noise, other, chain):
        level = list(noise)
        if kind == "scaled_pass":
            h = h * 1.35
            level = [v * 1.35 ** 2 for v in noise]
        elif kind == "gain_low":
            h = h * 0.6
            level = [v * 0.36 for v in noise]
        elif kind == "gain_high":
            h = h * 1.6
            level = [v * 1.6 ** 2 for v in noise]
        elif kind == "correlation":
            h = np.sqrt(0.75) * h + np.sqrt(0.25) * other
        elif kind == "noise_rise":
            level[chain] *= 4
        elif kind == "noise_fall":
            level[chain] *= 0.25
        return quantize_q15(h), level

    plans = {
        "short_delay_nw8_detector": (
            2, 32, 23, {2: "scaled_pass", 5: "noise_fall", 9: "gain_low", 21: "noise_rise"},
            "Short delay, Nw = 8, 23 packets of 32 tones, counted from 0. Window packet 2 has gain 1.35 with every noise "
            "variance scaled by 1.82 and passes. The noise of the highest chain alone falls 6 dB at packet 5 "
            "and trips, packet 6 opens a window, and the gain falls to 0.6 with the noise scaled by 0.36 at "
            "packet 9, which trips the gain test alone. Packet 10 opens a full window, packet 18 (window "
            "packet 8) computes the bank that packets 19 and 20 reuse, and the noise of chain 1 alone rises "
            "6 dB at packet 21"),
        "short_delay_nw16_detector": (
            3, 16, 37, {4: "scaled_pass", 12: "gain_high", 32: "correlation", 34: "noise_rise"},
            "Short delay, Nw = 16, 37 packets of 16 tones, counted from 0. Window packet 4 has gain 1.35 with every noise "
            "variance scaled by 1.82 and passes, and the gain rises to 1.6 with the noise scaled by 2.56 at "
            "packet 12, which trips the gain test alone. Packet 13 opens a full window, packet 29 (window "
            "packet 16) computes the bank that packets 30 and 31 reuse, and packet 32 mixes a quarter of the "
            "power of a new channel into the old one, which trips the correlation test alone. Packet 33 "
            "opens a window, and the noise of chain 0 alone rises 6 dB at packet 34"),
    }
    for name, (nw_code, tones, count, events, text) in plans.items():
        for config, suffix in ((E2E, ""), (FULL, "_8x4")):
            size = "" if config is E2E else "8x4 "
            case = Case(name + suffix, config, size + text)
            case.meta["generator"] = "dv/model/gen_cases.py --only _detector --skip-accuracy"
            if config is E2E:
                case.ru(0, 0, 0, tones, 2, 4)
                channels = lambda: small_channels(case.rng, tones)
                streams = None
            else:
                half = tones // 2
                case.ru(0, 0, 0, half, 4, 4)
                case.ru(0, 1, half, tones - half, 2, 6)
                channels = lambda: full_channels(case.rng, tones)
                streams = [4] * half + [2] * (tones - half)
            base = channels()
            noise = snr_noise(base, 25)
            top = config.num_chains - 1
            for index in range(count):
                kind = events.get(index)
                chain = top if kind == "noise_fall" else (1 if kind == "noise_rise" and index < 30 else 0)
                turn = np.exp(1j * case.rng.uniform(-0.3, 0.3))
                h, level = step(kind, base * turn, noise, channels() * turn, chain)
                case.packet(1 + index % 15, h, level, 4, symbols=1, policy=1, nw_code=nw_code, streams=streams)
            cases.append(case)
    return cases



# Windows of the detector as (CORR_THRESH, GAIN_WINDOW, SNR_WINDOW) codes
RESET_WINDOWS = (0xE666, 0x20000800, 0x2000)
# Correlation 0.99, gain 0.9 to 1.1 and noise ratio 1.1
TIGHT_WINDOWS = (0xFD71, 0x119A0E66, 0x119A)
SINR_TARGET_DB = 0.5
FLOAT_LLR_BOUND = ("|L_hw| <= 10^(1/20) |L_float| + 1 LSB on every lane of a tone with reason 0 or 1, where L_float "
                   "is the float64 MMSE max-log LLR of the packet's own estimates, noise variances and samples "
                   "(interface specification, Accuracy and throughput targets)")


def probe_meta(case, stimulus):
    case.meta["generator"] = "dv/model/gen_cases.py --only probe_ --skip-accuracy"
    case.meta["probe"] = "float_llr"
    case.meta["stimulus"] = stimulus
    case.meta["bound"] = FLOAT_LLR_BOUND


def scale_meta(case):
    case.meta["scale_limit_db"] = f"{SINR_TARGET_DB:.2f}"
    case.meta["scale_bound"] = (f"on the packets with a pure gain or noise step, every stream's SINR after the "
                                f"detector's derate is at most the float SINR of the packet's own channel plus the "
                                f"{SINR_TARGET_DB} dB SINR target (interface specification, Accuracy and throughput "
                                "targets, and channel-change detector arithmetic, Derate)")


def keep_meta(case):
    case.meta["keep_bound"] = ("on the packets that keep the channel's shape (a clean reuse packet or one gain or "
                               "noise step inside the detector windows), every tone leaves with reason 0 or 1, so no "
                               "tone is erased by a detector trip (reason 8)")


def noise_codes_below(reference, ratio):
    """Noise codes of at most ratio times the reference variances, one mantissa step under when rounding
    would pass it."""
    codes = []
    for value in reference:
        mantissa, exponent = encode_noise(value * ratio)
        while mantissa > 1 and decode_noise(mantissa, exponent) >= value * ratio:
            mantissa -= 1
        codes.append((mantissa, exponent))
    return codes


def drifted_from_source(rng, source, kind, windows, draw=full_channels):
    """A channel and noise drifted from a bank's source packet by just under one window of the detector, the
    new channel of the correlation drift drawn by draw(rng, tones)."""
    h_source, noise_source = source
    corr = windows[0] / 65536
    gain_min = (windows[1] & 0xFFFF) / 4096
    ratio = windows[2] / 4096
    tight = windows != RESET_WINDOWS
    margin = 0.002 if tight else 0.01
    turn = np.exp(1j * rng.uniform(-np.pi, np.pi))

    # Mix in a new channel, orthogonal to the source over every entry and at the same power
    other = draw(rng, h_source.shape[0])
    other = other - np.vdot(h_source, other) / np.vdot(h_source, h_source) * h_source
    other = other * np.linalg.norm(h_source) / np.linalg.norm(other)
    share = corr + (1 - corr) * (0.1 if tight else 0.05)
    mixed = np.sqrt(share) * h_source + np.sqrt(1 - share) * other

    # Pick each drift's noise. The combined drift scales it with |alpha|^2, so that the noise ratio sits
    # just under SNR_WINDOW on top of the lowest gain.
    if kind == "correlation":
        return quantize_q15(turn * mixed), noise_codes_below(noise_source, 1.0)
    if kind == "gain":
        power = max(gain_min, 1 / ratio) * (1 + margin)
        return quantize_q15(turn * np.sqrt(power) * h_source), noise_codes_below(noise_source, 1.0)
    if kind == "noise":
        return quantize_q15(turn * h_source), noise_codes_below(noise_source, ratio * (1 - margin))
    power = gain_min * (1 + margin) / share
    level = ratio * (1 - margin) * power * share
    return quantize_q15(turn * np.sqrt(power) * mixed), noise_codes_below(noise_source, level)


def stale_probe_case(name, policy, windows, text):
    case = Case(name, FULL, text)
    probe_meta(case, "reuse windows whose packets drift from the bank's source packet by just under the "
                     "correlation, gain and SNR windows")
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    case.ru(0, 0, 0, 16, 4, 4)
    case.ru(0, 1, 16, 16, 2, 6)
    streams = [4] * 16 + [2] * 16
    kinds = ("correlation", "gain", "noise", "combined")

    # Bound the SINR of the pure gain and noise steps, which the detector's derate follows
    case.meta["scale_tags"] = " ".join(str(1 + index) for index in range(1, 13) if (index - 1) % 4 in (1, 2))
    scale_meta(case)

    # Compute packet 0, then reuse in windows of Nw = 4 whose source packet the policy sets
    base = full_channels(case.rng, 32)
    sources = {0: (base, [decode_noise(*encode_noise(v)) for v in snr_noise(base, 25)])}
    for index in range(13):
        if index == 0:
            h, codes = base, [encode_noise(v) for v in sources[0][1]]
        else:
            window = (index - 1) // 4
            source = 0 if window == 0 else (4 * window if policy == 1 else 4 * window - 2)
            h, codes = drifted_from_source(case.rng, sources[source], kinds[(index - 1) % 4], windows)
        sources[index] = (h, [decode_noise(*code) for code in codes])
        case.packet(1 + index, h, None, 4, symbols=1, noise_codes=codes, policy=policy, nw_code=1,
                    streams=streams)
    return case


def with_noise_codes(case, codes):
    """Rewrite the noise variances of the newest descriptor, leaving its data as drawn."""
    desc = case.descs[-1]
    desc &= ~(((1 << 96) - 1) << 21)
    for r, (mantissa, exponent) in enumerate(codes):
        desc |= (mantissa | (exponent << 8)) << (21 + 12 * r)
    case.descs[-1] = desc


def full_scale_entries(rng, shape, low=0.97):
    """Entries with both parts at or near full scale and random signs, -1.0 among them."""
    parts = rng.uniform(low, 1.0, shape + (2,)) * rng.choice([-1.0, 1.0], shape + (2,))
    parts[rng.random(shape + (2,)) < 0.3] = -1.0
    return quantize_q15(parts[..., 0] + 1j * parts[..., 1])


def rank_one(rng, tones, scale=2.0 ** -4):
    left = rng.standard_normal((tones, 8, 1)) + 1j * rng.standard_normal((tones, 8, 1))
    right = rng.standard_normal((tones, 1, 4)) + 1j * rng.standard_normal((tones, 1, 4))
    return quantize_q15(left @ right * scale / 2)


def saturated_probe_cases():
    cases = []
    snrs = (10, 25, 40)

    # Write one table per SNR point, 16-, 64- and 256-QAM over 4 streams
    def tables(case, tones):
        for table, bits in enumerate((4, 6, 8)):
            case.ru(table, 0, 0, tones, 4, bits)

    # Drive H at or near full scale on chains 0 and 3, and on every chain in the last packet
    case = Case("probe_sat_full_scale_8x4", FULL,
                "8x4 recompute packets of 32 tones at 10, 25 and 40 dB whose estimates on chains 0 and 3 sit at "
                "or near full scale (-1.0 among them), then one packet with every chain there. The noise "
                "follows the other chains' power, so the full-scale chains dominate")
    probe_meta(case, "H at or near full scale on some chains")
    tables(case, 32)
    for table, snr in enumerate(snrs + (25,)):
        h = full_channels(case.rng, 32)
        noise = snr_noise(h, snr)
        chains = (0, 3) if table < 3 else range(8)
        for r in chains:
            h[:, r, :] = full_scale_entries(case.rng, (32, 4))
        ru_sel = table if table < 3 else 1
        case.packet(1 + table, h, noise, (4, 6, 8)[ru_sel], symbols=1, ru_sel=ru_sel)
    cases.append(case)

    # Mask chain 2 while its estimates and samples sit at -1.0, with chain 5 active at full scale
    case = Case("probe_sat_masked_chain_8x4", FULL,
                "8x4 recompute packets of 32 tones at 10, 25 and 40 dB with chain 2 masked while its estimates "
                "and samples are -1.0, and chain 5 active at or near full scale")
    probe_meta(case, "one chain masked while another sits at full scale")
    tables(case, 32)
    for table, snr in enumerate(snrs):
        h = full_channels(case.rng, 32)
        noise = snr_noise(h, snr)
        h[:, 5, :] = full_scale_entries(case.rng, (32, 4))
        h[:, 2, :] = -1.0 - 1.0j
        case.packet(1 + table, h, noise, (4, 6, 8)[table], symbols=1, ru_sel=table, chain_mask=0xFB)
        for index in range(len(case.data) - 32, len(case.data)):
            tuser, last, tdata = case.data[index]
            samples = unpack_samples(tdata)
            samples[2] = (-32768, -32768)
            case.data[index] = (tuser, last, lm.pack_data(samples))
    cases.append(case)

    # Give every noise variance as zero in the descriptor while the samples carry noise
    case = Case("probe_sat_noise_zero_8x4", FULL,
                "8x4 recompute packets of 32 tones whose samples carry noise at 10, 25 and 40 dB while the "
                "descriptor gives every variance as zero, then packets with zero on chains 0 and 1 only, on "
                "plain channels and on channels at full scale")
    probe_meta(case, "noise variance zero")
    tables(case, 32)
    tag = 1
    for snr in snrs:
        for zero_chains, loud in ((range(8), False), ((0, 1), False), ((0, 1), True)):
            h = full_channels(case.rng, 32)
            noise = snr_noise(h, snr)
            if loud:
                h[:, 0, :] = full_scale_entries(case.rng, (32, 4))
            table = snrs.index(snr)
            case.packet(tag, h, noise, (4, 6, 8)[table], symbols=1, ru_sel=table)
            codes = [(0, 0) if r in zero_chains else encode_noise(noise[r]) for r in range(8)]
            with_noise_codes(case, codes)
            tag += 1
    cases.append(case)

    # Make two columns identical, then H of rank one
    for name, text, draw in (
            ("probe_sat_equal_columns_8x4", "two identical columns (streams 0 and 2), including the fixed "
                                            "EQUAL_COLUMNS channel and columns at full scale", "equal"),
            ("probe_sat_rank_one_8x4", "rank-one H, every column a multiple of one vector, at an RMS entry of "
                                       "2^-4 and at full scale", "rank_one")):
        case = Case(name, FULL, f"8x4 recompute packets of 32 tones at 0, 10, 25 and 40 dB with {text}")
        probe_meta(case, text.split(",")[0])
        tables(case, 32)
        for table, snr in enumerate((0, 10, 25, 40)):
            if draw == "equal":
                h = full_channels(case.rng, 32)
                h[:, :, 2] = h[:, :, 0]
                h[0] = integer_channel(EQUAL_COLUMNS)
                h[1:4, :, 0] = full_scale_entries(case.rng, (3, 8))
                h[1:4, :, 2] = h[1:4, :, 0]
            else:
                h = rank_one(case.rng, 32)
                big = rank_one(case.rng, 4, scale=1.0)
                h[:4] = quantize_q15(big / np.max(np.abs(np.concatenate([big.real, big.imag], axis=None))))
            noise = snr_noise(full_channels(case.rng, 32), snr)
            case.packet(1 + table, h, noise, (4, 4, 6, 8)[table], symbols=1, ru_sel=min(table, 2))
        cases.append(case)
    return cases


def unpack_samples(tdata):
    return [list(pair) for pair in lm.unpack_data(tdata)]


def singular_channel(rng, index):
    """Channels at condition numbers 1,000 to 10^6, exactly singular, equal columns or the searched 1,044."""
    kind = index % 8
    if kind < 4:
        return quantize_q15(respread(rayleigh(rng), 10.0 ** (3 + kind), index % 16 < 8) / 2)
    if kind == 4:
        h = respread(rayleigh(rng), 10.0, False)
        u, s, vh = np.linalg.svd(h, full_matrices=False)
        s[-1] = 0.0
        return quantize_q15((u * s) @ vh / 2)
    if kind == 5:
        return quantize_q15(spread_weak(rng, 1e5) / 2)
    if kind == 6:
        h = rayleigh(rng) * 2.0 ** -4
        h[:, 3] = h[:, 1] * np.exp(1j * rng.uniform(-np.pi, np.pi))
        return quantize_q15(h)
    if index % 16 == 7:
        return integer_channel(COND1044_SEARCHED)

    # Set two equal columns at full scale, 30 dB above the other two streams
    h = rayleigh(rng) * 2.0 ** -4
    h[:, 0] = full_scale_entries(rng, (8,))
    h[:, 2] = h[:, 0]
    return quantize_q15(h)


def singular_probe_cases():
    cases = []
    for name, derate in (("probe_singular_derate_max_8x4", 255), ("probe_singular_derate_zero_8x4", 0),
                         ("probe_singular_derate_one_8x4", 1)):
        case = Case(name, FULL,
                    f"8x4 recompute packets of 128 tones at 0, 10, 20, 30 and 40 dB, with ILL_DERATE {derate} and "
                    "the pivot limit at reset. The tones cycle through condition numbers 1,000 to 10^6 (log "
                    "spread and one weak direction), an exactly singular H, a weak direction spread over the "
                    "streams at 10^5, a column that is a turned copy of another, and either the searched channel "
                    "at 1,044 or two equal columns at full scale over two columns at an RMS entry of 2^-4")
        probe_meta(case, f"singular and near-singular channels at every SNR, ILL_DERATE {derate}")
        case.write(lm.REG_ILL_DERATE, derate)
        for table, snr in enumerate(SNR_POINTS[:4]):
            case.ru(table, 0, 0, 128, 4, SNR_BITS[snr])
        for index, snr in enumerate(SNR_POINTS):
            h = np.stack([singular_channel(case.rng, tone) for tone in range(128)])
            table = min(index, 3)
            case.packet(1 + index, h, snr_noise(h, snr), SNR_BITS[SNR_POINTS[table]], symbols=1, phase=True,
                        ru_sel=table)
        cases.append(case)
    return cases


def equal_full_scale_channels(rng, tones):
    """Columns 0 and 2 equal, entries of RMS 1/16, odd tones scaled by 12 and clipped to full scale."""
    h = quantize_q15((rng.standard_normal((tones, 8, 4)) + 1j * rng.standard_normal((tones, 8, 4))) / np.sqrt(2) / 16)
    h[1::2] *= 12
    h[:, :, 2] = h[:, :, 0]
    return quantize_q15(h)


def equal_full_scale_probe_cases():
    cases = []

    # Put the fixed channel and sample on tone 25 of one packet
    case = Case("probe_equal_full_tone_8x4", FULL,
                "8x4 recompute packet of 32 tones and one data symbol at the reset registers, 4 streams of 16-QAM, "
                "noise m = 224, e = 6 on every chain, common phase cos 32767, sin 0. Column 2 equals column 0 on "
                "every tone, the entries have an RMS of 1/16 and the odd tones are scaled by 12 and clipped to full "
                "scale. Tone 25 carries a fixed channel and sample whose stream 3 lies near a Q-axis boundary")
    probe_meta(case, "two identical columns at full scale, a flagged tone with a healthy stream near a boundary")
    case.ru(0, 0, 0, 32, 4, 4)
    h = equal_full_scale_channels(case.rng, 32)
    h[25] = integer_channel(EQUAL_COLUMNS_FULL_SCALE)
    case.packet(1, h, None, 4, symbols=1, noise_codes=[(224, 6)] * 8)
    tuser, last, _ = case.data[25]
    case.data[25] = (tuser, last, lm.pack_data(list(EQUAL_COLUMNS_FULL_SCALE_SAMPLE)))
    cases.append(case)

    # Sweep one packet per tag over 30 to 40 dB, 2 to 8 bits over the RUs of four tables
    for name, derate in (("probe_equal_full_sweep_8x4", None), ("probe_equal_full_derate_max_8x4", 255)):
        setting = "the reset registers" if derate is None else f"ILL_DERATE {derate}"
        case = Case(name, FULL,
                    f"8x4 recompute packets of 256 tones and one data symbol at {setting}, tags 0 to 15, packet n "
                    "at an SNR drawn from 30 + 10 n / 16 to 30 + 10 (n + 1) / 16 dB. Column 2 equals column 0 on "
                    "every tone, the entries have an RMS of 1/16 and the odd tones are scaled by 12 and clipped to "
                    "full scale. Four RU tables of sixteen 16-tone RUs with 4 streams carry 2 to 8 bits")
        probe_meta(case, f"two identical columns at full scale at 30 to 40 dB, {setting}")
        if derate is not None:
            case.write(lm.REG_ILL_DERATE, derate)
        for table in range(4):
            for entry in range(16):
                case.ru(table, entry, 16 * entry, 16, 4, 2 + (16 * table + entry) % 7)
        for tag in range(16):
            h = equal_full_scale_channels(case.rng, 256)
            snr = 30.0 + 10.0 * (tag + case.rng.uniform()) / 16
            case.packet(tag, h, snr_noise(h, snr), 4, symbols=1, ru_sel=tag % 4)
        cases.append(case)
    return cases


def collinear_full_scale_channels(rng, tones):
    """Column 2 a copy of column 0 turned by a random phase and scaled by 0.7, entries of RMS 1/16, odd tones
    scaled by 12 and clipped to full scale."""
    h = quantize_q15((rng.standard_normal((tones, 8, 4)) + 1j * rng.standard_normal((tones, 8, 4))) / np.sqrt(2) / 16)
    turn = np.exp(1j * rng.uniform(-np.pi, np.pi, tones))
    h[:, :, 2] = quantize_q15(0.7 * turn[:, None] * h[:, :, 0])
    h[1::2] *= 12
    return quantize_q15(h)


def near_collinear_channels(rng, tones, pairs, scale, leak_low=0.0, leak_high=0.0, flat=False):
    """Each (copy, source) pair of columns makes the copy a turned, scaled copy of the source plus an independent
    part whose RMS relative to the source is drawn per tone, log-uniform from leak_low to leak_high. The entries
    have an RMS of 1/16 with the odd tones scaled by 12 and clipped to full scale, or with flat set an RMS of 1/4
    on every tone."""
    rms = 1 / 4 if flat else 1 / 16

    def entries():
        return (rng.standard_normal((tones, 8, 4)) + 1j * rng.standard_normal((tones, 8, 4))) * rms / np.sqrt(2)

    h = quantize_q15(entries())
    for copy, source in pairs:
        turn = np.exp(1j * rng.uniform(-np.pi, np.pi, tones))
        leak = np.zeros(tones)
        if leak_high:
            leak = 10 ** rng.uniform(np.log10(leak_low), np.log10(leak_high), tones)
        h[:, :, copy] = quantize_q15(scale * turn[:, None] * h[:, :, source] + leak[:, None] * entries()[:, :, 0])
    if not flat:
        h[1::2] *= 12
    return quantize_q15(h)


def collinear_sweep_case(name, bits, snr_low, snr_high, derate=None, packets=16):
    """Recompute packets of 32 tones, tags 0 up, packet n at an SNR drawn from its 1/packets share of the range."""
    setting = "the reset registers" if derate is None else f"ILL_DERATE 0x{derate:02X}"
    bits_text = f"{bits} bits" if isinstance(bits, int) else "2 to 8 bits over four RU tables"
    case = Case(name, FULL,
                f"8x4 recompute packets of 32 tones and one data symbol at {setting}, tags 0 to {packets - 1}, "
                f"packet n at an SNR drawn from {snr_low} + {snr_high - snr_low} n / {packets} to {snr_low} + "
                f"{snr_high - snr_low} (n + 1) / {packets} dB. Column 2 is a copy of column 0 turned by a random "
                "phase and scaled by 0.7, the entries have an RMS of 1/16 and the odd tones are scaled by 12 and "
                f"clipped to full scale. RU 0 covers tones 0 to 31 with 4 streams and {bits_text}")
    probe_meta(case, f"a near-collinear pair of columns at {snr_low} to {snr_high} dB, {setting}")
    if derate is not None:
        case.write(lm.REG_ILL_DERATE, derate)
    tables = [bits] if isinstance(bits, int) else list(bits)
    for table, table_bits in enumerate(tables):
        case.ru(table, 0, 0, 32, 4, table_bits)
    for tag in range(packets):
        h = collinear_full_scale_channels(case.rng, 32)
        snr = snr_low + (snr_high - snr_low) * (tag + case.rng.uniform()) / packets
        case.packet(tag, h, snr_noise(h, snr), tables[tag % len(tables)], symbols=1, ru_sel=tag % len(tables))
    return case


# Seeds of the near-collinear probes, one per bit count
COLLINEAR_SEEDS = {2: "aspen", 3: "beech", 4: "cherry", 6: "elm", 8: "willow"}


def collinear_probe_cases():
    cases = []

    # Put the fixed channel and sample on tone 31 of one packet
    case = Case("probe_collinear_tone_8x4", FULL,
                "8x4 recompute packet of 32 tones and one data symbol at the reset registers, 4 streams of 8-QAM, "
                "noise m = 185, e = 6 on every chain, common phase cos 32767, sin 0. Column 2 is a copy of column 0 "
                "turned by a random phase and scaled by 0.7 on every tone, the entries have an RMS of 1/16 and the "
                "odd tones are scaled by 12 and clipped to full scale. Tone 31 carries a fixed channel and sample "
                "whose stream 3 lies near an I-axis boundary and which the condition estimate does not flag")
    probe_meta(case, "a near-collinear pair of columns on a tone that is not flagged, a weak stream near a boundary")
    case.ru(0, 0, 0, 32, 4, 3)
    h = collinear_full_scale_channels(case.rng, 32)
    h[31] = integer_channel(COLLINEAR_FULL_SCALE)
    case.packet(1, h, None, 3, symbols=1, noise_codes=[(185, 6)] * 8)
    tuser, last, _ = case.data[31]
    case.data[31] = (tuser, last, lm.pack_data(list(COLLINEAR_FULL_SCALE_SAMPLE)))
    cases.append(case)

    # Sweep 35 to 40 dB at each bit count, and 20 to 40 dB at the largest ILL_DERATE
    for bits, seed in COLLINEAR_SEEDS.items():
        cases.append(collinear_sweep_case(f"probe_collinear_{bits}bit_{seed}_8x4", bits, 35, 40))
    cases.append(collinear_sweep_case("probe_collinear_derate_max_8x4", (2, 4, 6, 8), 20, 40, derate=0xFF))
    cases.append(collinear_gain_probe_case())
    return cases


def keep_packet(case, index):
    """Cut a case without deferred writes down to the descriptor, estimate and data beats of one packet."""
    chest_start = sum(c for c, _ in case.sizes[:index])
    data_start = sum(d for _, d in case.sizes[:index])
    chest_count, data_count = case.sizes[index]
    case.descs = [case.descs[index]]
    case.chest = case.chest[chest_start:chest_start + chest_count]
    case.data = case.data[data_start:data_start + data_count]
    case.sizes = [case.sizes[index]]
    return case


# Draw and packet of the near-collinear model draw in which a gain code with a 7-bit fraction put one LLR over
COLLINEAR_GAIN_DRAW = ("collinear_1", 3)


def collinear_gain_probe_case():
    # Redraw the 3-bit sweep under the draw's seed name and keep its packet
    seed, tag = COLLINEAR_GAIN_DRAW
    case = keep_packet(collinear_sweep_case(seed, 3, 35, 40), tag)
    case.name = "probe_collinear_gain_fraction_8x4"
    case.meta["seed"] = case.name
    case.meta["draw"] = f"{seed}, packet {tag}"
    case.description = (
        f"8x4 recompute packet of 32 tones and one data symbol at the reset registers, tag {tag}, packet {tag} of the "
        f"16 that seed name {seed} draws at 35 to 40 dB. Column 2 is a copy of column 0 turned by a random phase "
        "and scaled by 0.7, the entries have an RMS of 1/16 and the odd tones are scaled by 12 and clipped to full "
        "scale. RU 0 covers tones 0 to 31 with 4 streams and 3 bits. Tone 3 is not flagged, and its stream 2 at "
        "a float SINR of 24.3 dB has lane 1 at a float LLR of -0.88, where a gain code with a 7-bit fraction gave "
        "an LLR of -2, 0.02 LSB over the bound")
    probe_meta(case, "a near-collinear pair of columns on a tone that is not flagged, a weak stream whose LLR "
                     "depends on the gain code's fraction")
    return case


def reuse_step_probe_cases():
    cases = []
    sizes = (("8x4", FULL, 8, 4), ("one", ONE, 1, 1))
    steps = (
        ("gain_step", 1, "short delay, Nw = 16. Tag 2 is sent, estimates and data alike, through 0.72 H "
                         "(|alpha|^2 = 0.52) with the same noise", 0.72, 64),
        ("noise_rise", 1, "short delay, Nw = 16. Tag 2 is sent through H with every noise variance raised to "
                          "m = 120 (1.88 times, inside SNR_WINDOW)", 1.0, 120),
        ("gain_step_long_delay", 2, "long delay, Nw = 16. Tag 2 is sent, estimates and data alike, through "
                                    "0.72 H (|alpha|^2 = 0.52) with the same noise", 0.72, 64),
    )
    for label, config, chains, streams in sizes:
        for step, policy, text, gain, mantissa in steps:
            case = Case(f"probe_reuse_{step}_{label}", config,
                        f"{chains} x {streams} RU of 16 tones, {streams} streams of 16-QAM, detector windows at "
                        f"reset, noise m = 64, e = 6 on every chain, one data symbol per packet, {text}. Tag 1 "
                        "computes from H with i.i.d. entries of RMS 1/8, and tag 2 passes the detector")
            probe_meta(case, "a reuse packet after a gain drop or noise rise that the detector windows pass")
            case.meta["scale_tags"] = "2"
            scale_meta(case)
            case.meta["keep_tags"] = "2"
            keep_meta(case)
            case.ru(0, 0, 0, 16, streams, 4)
            base = small_channels(case.rng, 16, chains, streams)
            case.packet(1, base, None, 4, symbols=1, noise_codes=[(64, 6)] * chains, policy=policy, nw_code=3)
            case.packet(2, quantize_q15(gain * base), None, 4, symbols=1, noise_codes=[(mantissa, 6)] * chains,
                        policy=policy, nw_code=3)
            cases.append(case)
    return cases


def partial_step_probe_cases():
    cases = []
    steps = (
        ("one_stream_step", "column 1 of H (stream 1) scaled by 0.72 and the other column unchanged"),
        ("half_band_step", "tones 8 to 15 scaled by 0.72 and tones 0 to 7 unchanged"),
    )
    for step, text in steps:
        case = Case(f"probe_reuse_{step}_small", SMALL,
                    "2 x 2 RU of 16 tones, 2 streams of 16-QAM, detector windows at reset, noise m = 64, e = 6 on "
                    "every chain, one data symbol per packet, short delay, Nw = 16. Tag 1 computes from H with "
                    f"i.i.d. entries of RMS 1/8. Tag 2 is sent, estimates and data alike, through H with {text}, "
                    "with the same noise, and passes the detector")
        probe_meta(case, "a reuse packet after a gain step on part of the channel that the detector windows pass")
        case.ru(0, 0, 0, 16, 2, 4)
        base = small_channels(case.rng, 16)

        # Scale one column or the upper half of the tones
        stepped = base.copy()
        if step == "one_stream_step":
            stepped[:, :, 1] *= 0.72
        else:
            stepped[8:] *= 0.72
        case.packet(1, base, None, 4, symbols=1, noise_codes=[(64, 6)] * 2, policy=1, nw_code=3)
        case.packet(2, quantize_q15(stepped), None, 4, symbols=1, noise_codes=[(64, 6)] * 2, policy=1, nw_code=3)
        cases.append(case)
    return cases


# Seeds of the partial-change probes and of their clean controls
PARTIAL_CHANGE_SEEDS = ("alder", "birch", "cedar", "hazel", "larch", "maple", "rowan", "spruce")
CONTROL_SEEDS = ("alder", "birch")


def changed_channel(rng, base, change):
    """H' of a reuse packet after a change of part of the channel, or of none of it."""
    stepped = base.copy()
    if change == "column_step":
        stepped[:, :, 1] *= 0.72
    elif change == "band_step":
        stepped[8:] *= 0.72
    elif change == "mix":
        fresh = small_channels(rng, *base.shape)
        stepped = np.sqrt(0.95) * base + np.sqrt(0.05) * fresh
    elif change == "gain_step":
        stepped = 0.72 * base
    return quantize_q15(stepped)


def partial_change_probe_cases():
    cases = []
    sizes = (("8x4", FULL, 8, 4), ("one", ONE, 1, 1))
    changes = (
        ("column_step", "column 1 of H (stream 1) scaled by 0.72", False, ("8x4",)),
        ("band_step", "tones 8 to 15 of H scaled by 0.72", False, ("8x4", "one")),
        ("mix", "sqrt(0.95) H + sqrt(0.05) H_new, with H_new drawn like H and independent of it", False,
         ("8x4", "one")),
        ("clean", "H itself, unchanged", True, ("8x4", "one")),
        ("gain_control", "0.72 H", True, ("8x4", "one")),
    )
    for change, text, control, labels in changes:
        for label, config, chains, streams in sizes:
            if label not in labels:
                continue
            for seed in CONTROL_SEEDS if control else PARTIAL_CHANGE_SEEDS:
                case = Case(f"probe_reuse_{change}_{label}_{seed}", config,
                            f"{chains} x {streams} RU of 16 tones, {streams} streams of 16-QAM, detector windows at "
                            "reset, noise m = 64, e = 6 on every chain, one data symbol per packet, short delay, "
                            "Nw = 16. Tag 1 computes from H with i.i.d. entries of RMS 1/8. Tag 2 is sent, "
                            f"estimates and data alike, through {text}, with the same noise"
                            + (", and must pass the detector" if control else ""))
                if control:
                    probe_meta(case, "a reuse packet that keeps the channel's shape and must pass the detector")
                    case.meta["keep_tags"] = "2"
                    keep_meta(case)
                else:
                    probe_meta(case, "a reuse packet after a change of part of the channel")
                case.ru(0, 0, 0, 16, streams, 4)
                base = small_channels(case.rng, 16, chains, streams)
                stepped = changed_channel(case.rng, base, "gain_step" if change == "gain_control" else change)
                case.packet(1, base, None, 4, symbols=1, noise_codes=[(64, 6)] * chains, policy=1, nw_code=3)
                case.packet(2, stepped, None, 4, symbols=1, noise_codes=[(64, 6)] * chains, policy=1, nw_code=3)
                cases.append(case)
    return cases


# Seeds of the estimation-error probes
ESTIMATE_ERROR_SEEDS = ("aspen", "beech", "elder", "holly", "juniper", "linden", "poplar", "willow")
SENT_LLR_BOUND = ("|L_hw| <= 10^(1/20) |L_float| + 1 LSB on every lane of a tone with reason 0 or 1, where L_float "
                  "is the float64 MMSE max-log LLR of the packet's noise variances and samples with, for a reuse "
                  "packet, the channel that its data were sent through (sent.hex) and, for the compute packet, its "
                  "own estimates (interface specification, Accuracy and throughput targets)")


class SentCase(Case):
    """A case whose reuse packets are checked against the channel that their data were sent through, which
    differs from their estimates."""

    def __init__(self, name, config, description):
        super().__init__(name, config, description)
        self.sent = []

    def emit(self, root):
        outputs = super().emit(root)

        # List the channel of every reuse packet in the form of chest.hex
        with open(os.path.join(root, self.name, "sent.hex"), "w") as f:
            f.write("# channel that each reuse packet's data were sent through, one line per tone as in chest.hex\n")
            for tag, channels in self.sent:
                tones, chains, streams = channels.shape
                for tone in range(tones):
                    h = [[(0, 0)] * 4 for _ in range(8)]
                    for r in range(chains):
                        h[r][:streams] = to_q15(channels[tone, r, :])
                    f.write(f"{tone | (tag << 12):04x} {int(tone == tones - 1)} {lm.pack_chest(h):0256x}\n")
        return outputs


def with_estimates(case, estimates):
    """Rewrite the estimate beats of the newest packet from estimates, leaving its data as drawn."""
    tones, chains, streams = estimates.shape
    first = len(case.chest) - case.sizes[-1][0]
    for tone in range(tones):
        tuser, last, _ = case.chest[first + tone]
        h = [[(0, 0)] * 4 for _ in range(8)]
        for r in range(chains):
            h[r][:streams] = to_q15(estimates[tone, r, :])
        case.chest[first + tone] = (tuser, last, lm.pack_chest(h))


def noisy_estimates(rng, channels, variance):
    """The channel plus independent complex Gaussian errors of the given variance per entry, rounded."""
    error = rng.standard_normal(channels.shape) + 1j * rng.standard_normal(channels.shape)
    return quantize_q15(channels + error * np.sqrt(variance / 2))


def estimate_error_case(name, config, chains, streams, share=16, unused=False):
    """Packets 0 to 3 of one channel H in a short-delay window of Nw = 16, their estimates H plus errors of
    variance n / share per entry, or with unused set, a one-stream RU whose estimates are H in column 0 and
    other values of RMS 16 LSB in the three columns it does not use."""
    if unused:
        text = ("The RU has one stream. Column 0 of every packet's estimates is exactly H, and columns 1 to 3 "
                "carry independent complex values of RMS 16 LSB in each packet")
    else:
        text = (f"The estimates of each packet are H plus independent complex Gaussian errors of variance n/{share} "
                "per entry, rounded")
    ru_streams = 1 if unused else streams
    layers = "one stream" if ru_streams == 1 else f"{ru_streams} streams"
    case = SentCase(name, config,
                    f"{chains} x {ru_streams} RU of 16 tones, {layers} of 16-QAM, detector windows at "
                    "reset, noise m = 64, e = 6 on every chain (n = 2^-14), one data symbol per packet, short "
                    "delay, Nw = 16. Packets 0 to 3 (tags 1 to 4) are sent through one channel H with i.i.d. "
                    f"entries of RMS 1/8. {text}. Tag 1 computes and tags 2 to 4 must reuse its bank")
    probe_meta(case, "reuse packets of an unchanged channel whose estimates differ by estimation errors or in "
                     "columns that the RU does not use")
    case.meta["bound"] = SENT_LLR_BOUND
    case.meta["keep_tags"] = "2 3 4"
    case.meta["keep_bound"] = ("on the reuse packets of the unchanged channel (tags 2 to 4), every tone leaves with "
                               "reason 0 or 1, so no tone is erased by a detector trip (reason 8)")
    case.ru(0, 0, 0, 16, ru_streams, 4)
    codes = [(64, 6)] * chains
    base = small_channels(case.rng, 16, chains, 1 if unused else streams)
    for tag in range(1, 5):
        if unused:
            other = case.rng.standard_normal((16, chains, 3)) + 1j * case.rng.standard_normal((16, chains, 3))
            estimates = np.concatenate([base, quantize_q15(other * 16 / np.sqrt(2) / 32768)], axis=2)
            case.packet(tag, estimates, None, 4, symbols=1, noise_codes=codes, policy=1, nw_code=3, streams=1)
        else:
            estimates = noisy_estimates(case.rng, base, decode_noise(*codes[0]) / share)
            case.packet(tag, base, None, 4, symbols=1, noise_codes=codes, policy=1, nw_code=3)
            with_estimates(case, estimates)
        if tag > 1:
            case.sent.append((tag, base))
    return case


def estimate_error_probe_cases():
    cases = []
    for seed in ESTIMATE_ERROR_SEEDS:
        cases.append(estimate_error_case(f"probe_reuse_estimate_error_8x4_{seed}", FULL, 8, 4))
        cases.append(estimate_error_case(f"probe_reuse_estimate_error_one_{seed}", ONE, 1, 1))
        cases.append(estimate_error_case(f"probe_reuse_unused_columns_8x4_{seed}", FULL, 8, 4, unused=True))
    return cases


# Seeds of the three-column probes, each with LLRs over the bound in the model
TRIPLE_SEEDS = ("fir", "palm")
TRIPLE_BITS = (2, 3, 4, 6)


def near_collinear_probe_cases():
    cases = []

    # Put the fixed channel and sample on tone 5 of one packet
    case = Case("probe_copy_full_tone_8x4", FULL,
                "8x4 recompute packet of 32 tones and one data symbol at the reset registers, 4 streams of 16-QAM, "
                "noise m = 111, e = 6 on every chain, common phase cos 32767, sin 0. Column 2 is a copy of column 0 "
                "turned by a random phase and scaled by 0.99 on every tone, the entries have an RMS of 1/16 and the "
                "odd tones are scaled by 12 and clipped to full scale. Tone 5 carries a fixed channel and sample, "
                "not flagged, whose stream 2 has a SINR of 33.4 dB and lies just inside the I-axis boundary at 2a")
    probe_meta(case, "a 0.99 copy of a column broken by clipping, an unflagged stream near a boundary at the "
                     "16-QAM ceiling of the LLR scale")
    case.ru(0, 0, 0, 32, 4, 4)
    h = near_collinear_channels(case.rng, 32, ((2, 0),), 0.99)
    h[5] = integer_channel(COPY_FULL_SCALE)
    case.packet(1, h, None, 4, symbols=1, noise_codes=[(111, 6)] * 8)
    tuser, last, _ = case.data[5]
    case.data[5] = (tuser, last, lm.pack_data(list(COPY_FULL_SCALE_SAMPLE)))
    cases.append(case)

    # Put the fixed channel and sample of three near-collinear columns on tone 17 of one packet
    case = Case("probe_triple_full_tone_8x4", FULL,
                "8x4 recompute packet of 32 tones and one data symbol at ILL_DERATE 0xFF, 4 streams of 1024-QAM, "
                "noise m = 109, e = 6 on every chain, common phase cos 32767, sin 0. Columns 1 and 2 are each a "
                "copy of column 0 turned by a random phase and scaled by 0.9, plus an independent part whose RMS "
                "is drawn per tone, log-uniform from 0.01 to 0.06 of column 0. The entries have an RMS of 1/16 "
                "and the odd tones are scaled by 12 and clipped to full scale. Tone 17 carries a fixed channel and "
                "sample, flagged, whose stream 0 has a float SINR of 13.6 dB")
    probe_meta(case, "three near-collinear columns, a flagged tone whose E = D - XB keeps few bits, ILL_DERATE 0xFF")
    case.write(lm.REG_ILL_DERATE, 0xFF)
    case.ru(0, 0, 0, 32, 4, 10)
    h = near_collinear_channels(case.rng, 32, ((1, 0), (2, 0)), 0.9, 0.01, 0.06)
    h[17] = integer_channel(TRIPLE_FULL_SCALE)
    case.packet(1, h, None, 10, symbols=1, noise_codes=[(109, 6)] * 8)
    tuser, last, _ = case.data[17]
    case.data[17] = (tuser, last, lm.pack_data(list(TRIPLE_FULL_SCALE_SAMPLE)))
    cases.append(case)

    # Sweep 35 to 40 dB at the largest ILL_DERATE with columns 1 and 2 both near column 0
    for seed in TRIPLE_SEEDS:
        case = Case(f"probe_triple_collinear_{seed}_8x4", FULL,
                    "8x4 recompute packets of 32 tones and one data symbol at ILL_DERATE 0xFF, tags 0 to 15, packet "
                    "n at an SNR drawn from 35 + 5 n / 16 to 35 + 5 (n + 1) / 16 dB. Columns 1 and 2 are each a "
                    "copy of column 0 turned by a random phase and scaled by 0.9, plus an independent part whose "
                    "RMS is drawn per tone, log-uniform from 0.01 to 0.06 of column 0. The entries have an RMS of "
                    "1/16 and the odd tones are scaled by 12 and clipped to full scale. RU 0 of four tables covers "
                    "tones 0 to 31 with 4 streams and 2, 3, 4 or 6 bits, packet n using table n mod 4")
        probe_meta(case, "three near-collinear columns at 35 to 40 dB, ILL_DERATE 0xFF")
        case.write(lm.REG_ILL_DERATE, 0xFF)
        for table, bits in enumerate(TRIPLE_BITS):
            case.ru(table, 0, 0, 32, 4, bits)
        for tag in range(16):
            h = near_collinear_channels(case.rng, 32, ((1, 0), (2, 0)), 0.9, 0.01, 0.06)
            snr = 35.0 + 5.0 * (tag + case.rng.uniform()) / 16
            case.packet(tag, h, snr_noise(h, snr), TRIPLE_BITS[tag % 4], symbols=1, ru_sel=tag % 4)
        cases.append(case)
    return cases


# Seeds of the full-size reuse sweep and of the cases taken from it
SIZED_REUSE_SEEDS = ("acacia", "alder", "almond", "apple", "ash", "aspen", "bamboo", "beech", "birch",
                     "cedar", "cherry", "chestnut", "cypress", "elder", "elm", "fig", "fir", "ginkgo", "gorse",
                     "hawthorn", "hazel", "heather", "holly", "hornbeam", "juniper", "larch", "laurel", "lilac",
                     "linden", "magnolia", "maple", "medlar", "myrtle", "oak", "olive", "pine", "poplar", "quince",
                     "rowan", "spruce")
UNUSED_RMS = {"low": 16 / 32768, "level": 2.0 ** -3}
SIZED_CHANGES = {
    "column_step": "column 1 of H (column 0 at one stream) scaled by 0.72",
    "band_step": "tones 8 to 15 of H scaled by 0.72",
    "mix": "sqrt(0.95) H + sqrt(0.05) H_new, with H_new drawn like H and independent of it",
}


def sized_draws(case, chains):
    """Draw the chain mask, the noise 18 to 30 dB below the entries of RMS 1/8 and the bits per symbol."""
    active = sorted(case.rng.choice(8, chains, replace=False))
    mask = sum(1 << int(r) for r in active)
    snr_db = case.rng.uniform(18, 30)
    code = encode_noise(2.0 ** -6 / 10 ** (snr_db / 10))
    codes = [code if (mask >> r) & 1 else encode_noise(4 * decode_noise(*code)) for r in range(8)]
    bits = int(case.rng.choice([2, 4, 6, 8]))
    return mask, snr_db, code, codes, bits


def sized_estimates(case, channels, unused, variance):
    """Estimates of channels with errors of the given variance per entry and, in the columns above the RU,
    independent values of the RMS that unused names."""
    tones, chains, streams = channels.shape
    estimates = noisy_estimates(case.rng, channels, variance) if variance else channels
    if streams == 4:
        return estimates, channels
    rms = UNUSED_RMS[unused]
    other = case.rng.standard_normal((tones, chains, 4 - streams)) + 1j * case.rng.standard_normal(
        (tones, chains, 4 - streams))
    other = quantize_q15(other * rms / np.sqrt(2))
    return np.concatenate([estimates, other], axis=2), np.concatenate([channels, other], axis=2)


def sized_reuse_case(name, chains, streams, unused, share, nw_code=3, packets=15, change=None, compute=False):
    """Packets of one channel H at 8 x 4 with chains of 8 chains active and an RU of streams streams, short
    delay, the estimates H plus errors of n/share per entry (exact when share is 0). With change, packet 1
    is sent through the changed channel. With compute set, every packet computes its own weights."""
    case = SentCase(name + ("_compute" if compute else ""), FULL, "")
    case.rng = rng_for(name)
    case.meta["seed"] = name
    mask, snr_db, code, codes, bits = sized_draws(case, chains)
    n = decode_noise(*code)
    error = f"H plus independent complex Gaussian errors of n/{share} per entry, rounded" if share else "H"
    layers = "one stream" if streams == 1 else f"{streams} streams"
    unused_text = ("" if streams == 4 else f", and the columns above the RU carry independent values of RMS "
                   f"{'16 LSB' if unused == 'low' else '1/8'} in each packet")
    policy_text = "policy 0 (every packet computes)" if compute else f"short delay, Nw = {2 << nw_code}"
    changed = (f" Packet 1 (tag 2) is sent, estimates and data alike, through {SIZED_CHANGES[change]}." if change
               else "")
    case.description = (f"8 x 4 build, chain mask 0x{mask:02x} ({chains} chains), one RU of 16 tones with "
                        f"{layers} of {bits} bits, detector windows at reset, noise {snr_db:.1f} dB below the "
                        f"entries of RMS 1/8 (m = {code[0]}, e = {code[1]} on the active chains "
                        f"and four times that on the others), one data symbol per packet, {policy_text}. "
                        f"{packets} packets (tags 1 to {packets}) are sent through one channel H with i.i.d. "
                        f"entries.{changed} The estimates of each packet are {error}{unused_text}")
    probe_meta(case, "reuse packets whose estimates differ from the bank's by estimation errors, in columns that "
                     "the RU does not use or in masked chains" + (", after a change of the channel" if change else ""))
    case.meta["bound"] = SENT_LLR_BOUND
    if not change and not compute and share in (0, 16, 64):
        case.meta["keep_tags"] = " ".join(str(tag) for tag in range(2, packets + 1))
        case.meta["keep_bound"] = ("on the reuse packets of the unchanged channel, every tone leaves with reason 0 "
                                   "or 1, so no tone is erased by a detector trip (reason 8)")
    case.meta["chain_mask"] = f"{mask:02x}"
    case.meta["snr_db"] = f"{snr_db:.2f}"
    case.meta["bits"] = bits
    case.ru(0, 0, 0, 16, streams, bits)

    # Draw H and the channel of a changed packet
    base = small_channels(case.rng, 16, 8, streams)
    stepped = base
    if change == "column_step":
        stepped = base.copy()
        stepped[:, :, min(1, streams - 1)] *= 0.72
        stepped = quantize_q15(stepped)
    elif change:
        stepped = changed_channel(case.rng, base, change)

    # Send each packet with estimates of its own errors and unused columns
    for tag in range(1, packets + 1):
        sent = stepped if change and tag == 2 else base
        estimates, channels = sized_estimates(case, sent, unused, n / share if share else 0)
        case.packet(tag, channels, None, bits, symbols=1, chain_mask=mask, noise_codes=codes,
                    policy=0 if compute else 1, nw_code=nw_code, streams=streams)
        with_estimates(case, estimates)
        if tag > 1 or compute:
            case.sent.append((tag, sent))
    return case


def sized_stale_case(name, chains, streams, unused, policy, windows, share=0):
    """The stale probe at 8 x 4 with chains of 8 chains active and an RU of streams streams, its drifts taken
    over the active chains and the estimates the sent channel plus errors of n/share per entry."""
    case = SentCase(name, FULL, "")
    mask, snr_db, code, codes, bits = sized_draws(case, chains)
    active = [r for r in range(8) if (mask >> r) & 1]
    n = decode_noise(*code)
    label = "policy 1, short delay" if policy == 1 else "policy 2, long delay"
    setting = "reset" if windows == RESET_WINDOWS else "correlation 0.99, gain 0.9 to 1.1 and noise ratio 1.1"
    error = f"the sent channel plus errors of n/{share} per entry" if share else "the sent channel"
    unused_text = ("" if streams == 4 else f", with independent values of RMS "
                   f"{'16 LSB' if unused == 'low' else '1/8'} in the columns above the RU")
    case.description = (f"8 x 4 build, chain mask 0x{mask:02x} ({chains} chains), one RU of 16 tones with {streams} "
                        f"streams of {bits} bits, detector windows at {setting}, noise {snr_db:.1f} dB below the "
                        f"entries of RMS 1/8 (m = {code[0]}, e = {code[1]}), {label}, Nw = 4, 13 packets. Packet 0 "
                        "computes, and every later packet drifts over the active chains from the source packet of "
                        "the bank it reuses by just under one window: a new channel mixed in, a gain drop, a noise "
                        f"rise, and all three at once, with a random common phase turn on each. The estimates are "
                        f"{error}{unused_text}")
    probe_meta(case, "reuse windows whose packets drift from the bank's source packet by just under the "
                     "correlation, gain and SNR windows")
    case.meta["bound"] = SENT_LLR_BOUND
    case.meta["chain_mask"] = f"{mask:02x}"
    case.meta["snr_db"] = f"{snr_db:.2f}"
    case.meta["bits"] = bits
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    case.ru(0, 0, 0, 16, streams, bits)
    kinds = ("correlation", "gain", "noise", "combined")
    case.meta["scale_tags"] = " ".join(str(1 + index) for index in range(1, 13) if (index - 1) % 4 in (1, 2))
    scale_meta(case)

    # Drift the active chains, and keep the masked chains and their noise as drawn
    base = small_channels(case.rng, 16, 8, streams)
    sources = {0: (base[:, active], [decode_noise(*codes[r]) for r in active])}
    for index in range(13):
        h = base.copy()
        if index:
            window = (index - 1) // 4
            source = 0 if window == 0 else (4 * window if policy == 1 else 4 * window - 2)
            draw = lambda rng, count: small_channels(rng, count, len(active), streams)
            h[:, active], drifted = drifted_from_source(case.rng, sources[source], kinds[(index - 1) % 4], windows,
                                                        draw)
            for r, value in zip(active, drifted):
                codes[r] = value
        sources[index] = (h[:, active], [decode_noise(*codes[r]) for r in active])
        estimates, channels = sized_estimates(case, h, unused, n / share if share else 0)
        case.packet(1 + index, channels, None, bits, symbols=1, chain_mask=mask, noise_codes=list(codes),
                    policy=policy, nw_code=1, streams=streams)
        with_estimates(case, estimates)
        if index:
            case.sent.append((1 + index, h))
    return case


def sized_reuse_name(streams, unused, share, nw, chains, seed):
    return f"probe_reuse_8x4_ru{streams}_{unused or 'full'}_n{share}_nw{nw}_c{chains}_{seed}"


# Sweep settings whose reuse packets left LLRs over the bound of the sent channel, each with the seed that left
# the most: RU streams, unused columns, error share, Nw, active chains and seed
SIZED_REUSE_FINDINGS = (
    (1, "low", 16, 4, 8, "magnolia"),
    (1, "level", 16, 4, 5, "larch"),
    (2, "low", 16, 4, 5, "gorse"),
    (2, "level", 16, 16, 7, "laurel"),
    (3, "low", 16, 16, 5, "fig"),
    (3, "level", 16, 16, 6, "hornbeam"),
    (4, None, 16, 4, 6, "quince"),
    (4, None, 64, 16, 7, "poplar"),
)


# Stale probes of the sweep with exact estimates whose passing packets left LLRs over the bound: policy, windows,
# RU streams, unused columns, active chains and seed
SIZED_STALE_FINDINGS = (
    (2, "reset", 1, "low", 7, "gorse"),
    (1, "tight", 2, "level", 6, "elder"),
    (2, "tight", 1, "low", 8, "spruce"),
)


def sized_reuse_probe_cases():
    cases = [sized_reuse_case(sized_reuse_name(streams, unused, share, nw, chains, seed), chains, streams, unused,
                              share, nw.bit_length() - 2)
             for streams, unused, share, nw, chains, seed in SIZED_REUSE_FINDINGS]
    for policy, setting, streams, unused, chains, seed in SIZED_STALE_FINDINGS:
        label = "short" if policy == 1 else "long"
        windows = RESET_WINDOWS if setting == "reset" else TIGHT_WINDOWS
        name = f"probe_stale_{label}_{setting}_8x4_ru{streams}_{unused or 'full'}_n0_{seed}"
        cases.append(sized_stale_case(name, chains, streams, unused, policy, windows))
    return cases


# Small builds of the sized reuse probes: configuration, tone count and RU layouts by name, each entry
# (start, length, streams, bits)
SMALL_REUSE_BUILDS = {
    "one": (ONE, 16, {"ru1": ((0, 16, 1, 4),)}),
    "2x2": (E2E, 64, {"ru2": ((0, 64, 2, 4),), "ru1": ((0, 64, 1, 4),)}),
    "odd3": (ODD3, 32, {"ru3": ((0, 32, 3, 4),), "ru2": ((0, 32, 2, 4),), "ru1": ((0, 32, 1, 4),),
                        "mixed": ((0, 12, 3, 4), (12, 8, 2, 6), (20, 8, 1, 2), (28, 4, 3, 8))}),
}
SMALL_REUSE_RMS = 2.0 ** -3
SMALL_REUSE_CHANGES = {
    "column_step": "stream column 1 of H (column 0 in a one-stream RU) scaled by 0.72",
    "band_step": "the upper half of the tones of H scaled by 0.72",
    "mix": "sqrt(0.95) H + sqrt(0.05) H_new, with H_new drawn like H and independent of it",
    "gain_step": "0.72 H",
}


class TruthCase(SentCase):
    """A case that lists in sent.hex the true channel of every packet that the model lets reuse a bank, or of
    every packet when every_packet is set."""

    def __init__(self, name, config, description, every_packet=False):
        super().__init__(name, config, description)
        self.truth = {}
        self.every_packet = every_packet

    def run_model(self):
        outputs = super().run_model()
        self.sent = [(packet.tag, self.truth[packet.tag]) for packet in self.model.packets
                     if self.every_packet or (packet.read is not None and packet.read is not packet.bank)]
        return outputs


def chain_noise(rng, chains, profile):
    """Per-chain noise variances 18 to 30 dB below the entry power, within 3 dB of each other. The spread
    profile draws each chain's offset, and the quiet profile puts one chain 3 dB below the others."""
    top = rng.uniform(21.0, 30.0)
    if profile == "spread":
        offsets = rng.uniform(0.0, 3.0, chains)
    else:
        offsets = np.where(np.arange(chains) == rng.integers(chains), 0.0, 3.0)
    return [encode_noise(SMALL_REUSE_RMS ** 2 * 10 ** (-(top - offset) / 10)) for offset in offsets]


def small_reuse_name(build, layout, nw_code, share, seed, profile="spread", change=None):
    shape = change or profile
    errors = f"n{share}" if share else "exact"
    return f"probe_reuse_sized_{build}_{layout}_{shape}_nw{2 << nw_code}_{errors}_{seed}"


def small_reuse_case(name, build, layout, nw_code, share, profile="spread", change=None, policy=1, packets=15,
                     every_packet=False, stimulus=None):
    """Packets of one channel H in a short-delay window, or with change set, a compute packet of H and
    reuse packets of a changed channel. Each packet's estimates are its channel plus errors of n_r / share
    per entry on chain r (none when share is 0), and the stream columns outside each tone's RU carry
    fresh values of RMS 1/8. The stimulus name seeds the draws, so that a twin under another policy sees
    the same channels, errors and data."""
    config, tones, layouts = SMALL_REUSE_BUILDS[build]
    entries = layouts[layout]
    chains, streams = config.num_chains, config.num_streams
    window = 2 << nw_code
    errors = f"errors of n_r/{share} per entry on chain r" if share else "no estimation error"
    noise = ("chain noise drawn within 3 dB" if profile == "spread"
             else "one chain 3 dB quieter than the others")
    channel = (f"Tag 1 is sent through H and tags 2 to {packets} through {SMALL_REUSE_CHANGES[change]}" if change
               else f"Tags 1 to {packets} are sent through one channel H")
    ru_text = ", ".join(f"tones {start} to {start + length - 1} with {count} stream{'s' if count > 1 else ''} "
                        f"of {bits} bits" for start, length, count, bits in entries)
    policy_text = {0: "recompute", 1: f"short delay, Nw = {window}", 2: f"long delay, Nw = {window}"}[policy]
    case = TruthCase(name, config,
                     f"{chains} x {streams} build, {packets} packets of {tones} tones, RUs of {ru_text}, "
                     f"detector windows at reset, {noise}, 18 to 30 dB below the entry power of 1/64, one data "
                     f"symbol per packet, {policy_text}. H has i.i.d. entries of RMS 1/8. {channel}. Each "
                     f"packet's estimates are its channel plus {errors}, rounded, and the stream columns "
                     "outside a tone's RU carry fresh values of RMS 1/8", every_packet)
    probe_meta(case, "reuse packets of one channel behind a channel estimator at a small build, with chain "
                     "noise unequal within 3 dB" + (" and a change of the channel" if change else ""))
    case.meta["bound"] = SENT_LLR_BOUND
    if (share == 0 or share >= 16) and change in (None, "gain_step"):
        case.meta["keep_tags"] = " ".join(str(tag) for tag in range(2, packets + 1))
        case.meta["keep_bound"] = (f"on the reuse packets (tags 2 to {packets}), every tone leaves with reason 0 "
                                   "or 1, so no tone is erased by a detector trip (reason 8)")
    case.rng = rng_for(stimulus or name)
    rng = case.rng

    # RU table with the stream count and bits of every tone
    plan = [0] * tones
    depth = [4] * tones
    for entry, (start, length, count, bits) in enumerate(entries):
        case.ru(0, entry, start, length, count, bits)
        plan[start:start + length] = [count] * length
        depth[start:start + length] = [bits] * length
    codes = chain_noise(rng, chains, profile)
    variances = np.array([decode_noise(*code) for code in codes]).reshape(1, chains, 1)
    base = small_channels(rng, tones, chains, streams, SMALL_REUSE_RMS)

    # Draw the changed channel once for every reuse packet
    stepped = base
    if change == "column_step":
        stepped = base.copy()
        stepped[:, :, min(1, min(c for c in plan if c) - 1)] *= 0.72
        stepped = quantize_q15(stepped)
    elif change == "band_step":
        stepped = base.copy()
        stepped[tones // 2:] *= 0.72
        stepped = quantize_q15(stepped)
    elif change is not None:
        stepped = changed_channel(rng, base, change)

    for index in range(packets):
        tag = index + 1
        h = base if index == 0 else stepped
        draw = rng.standard_normal((2,) + h.shape)
        estimates = h + (draw[0] + 1j * draw[1]) * np.sqrt(variances / 2 / share) if share else h.copy()
        fresh = small_channels(rng, tones, chains, streams, SMALL_REUSE_RMS)
        for tone, count in enumerate(plan):
            estimates[tone, :, count:] = fresh[tone, :, count:]
        case.packet(tag, h, None, depth, symbols=1, noise_codes=codes, policy=policy, nw_code=nw_code, streams=plan)
        with_estimates(case, quantize_q15(estimates))
        case.truth[tag] = h
    return case


# Settings of the sized reuse sweep (probe_sized_reuse.py) whose model run erases a reuse packet of the unchanged
# channel or puts an LLR over the bound: build, layout, Nw code, error share, noise profile and seed
SMALL_REUSE_FINDINGS = (
    ("one", "ru1", 1, 16, "spread", "ash"),
    ("one", "ru1", 3, 16, "spread", "almond"),
    ("one", "ru1", 1, 16, "spread", "fern"),
    ("one", "ru1", 3, 16, "spread", "myrtle"),
    ("one", "ru1", 3, 64, "spread", "gorse"),
    ("2x2", "ru2", 1, 16, "spread", "aspen"),
    ("2x2", "ru2", 1, 16, "quiet", "acorn"),
    ("2x2", "ru1", 3, 16, "spread", "bramble"),
    ("2x2", "ru2", 1, 64, "spread", "gorse"),
    ("odd3", "ru3", 1, 16, "spread", "aspen"),
    ("odd3", "ru2", 1, 16, "quiet", "maple"),
    ("odd3", "ru1", 3, 16, "spread", "gorse"),
    ("odd3", "mixed", 1, 16, "spread", "aspen"),
    ("odd3", "ru3", 1, 64, "spread", "holly"),
)
# Stale settings of the same sweep with an LLR over the bound: build, layout, policy, windows and seed
SMALL_STALE_FINDINGS = (
    ("2x2", "ru1", 1, "tight", "hawthorn"),
    ("2x2", "ru1", 2, "tight", "briar"),
)


def small_reuse_probe_cases():
    cases = []
    for build, layout, nw_code, share, profile, seed in SMALL_REUSE_FINDINGS:
        name = small_reuse_name(build, layout, nw_code, share, seed, profile)
        cases.append(small_reuse_case(name, build, layout, nw_code, share, profile))
    for build, layout, policy, setting, seed in SMALL_STALE_FINDINGS:
        delay = "short" if policy == 1 else "long"
        windows = RESET_WINDOWS if setting == "reset" else TIGHT_WINDOWS
        cases.append(small_stale_case(f"probe_stale_sized_{build}_{layout}_{delay}_{setting}_{seed}", build, layout,
                                      policy, windows, setting))
    return cases


SMALL_WINDOW_TEXT = {"reset": "correlation 0.9, gain 0.5 to 2.0 and noise ratio 2.0 (reset values)",
                     "tight": "correlation 0.99, gain 0.9 to 1.1 and noise ratio 1.1"}


def small_stale_case(name, build, layout, policy, windows, setting):
    """The stale probe at a small build: packet 0 computes, and every later packet of the windows of Nw = 4
    drifts from the source packet of the bank it reuses by just under one window of the detector."""
    config, tones, layouts = SMALL_REUSE_BUILDS[build]
    entries = layouts[layout]
    chains, streams = config.num_chains, config.num_streams
    ru_text = ", ".join(f"tones {start} to {start + length - 1} with {count} stream{'s' if count > 1 else ''} "
                        f"of {bits} bits" for start, length, count, bits in entries)
    case = Case(name, config,
                f"{chains} x {streams} build, {'short' if policy == 1 else 'long'} delay, Nw = 4, 13 packets of "
                f"{tones} tones, RUs of {ru_text}, chain noise drawn within 3 dB, 18 to 30 dB below the entry "
                f"power of 1/64, detector windows at {SMALL_WINDOW_TEXT[setting]}. Packet 0 computes from H with i.i.d. entries of "
                "RMS 1/8, and every later packet drifts from the source packet of the bank it reuses by just "
                "under one window: a new channel mixed in down to just above the correlation threshold, a gain "
                "drop to just above the larger of gain_min and 1/SNR_WINDOW, a noise rise to just under "
                "SNR_WINDOW, and all three at once, with a random common phase turn on each")
    probe_meta(case, "reuse windows whose packets drift from the bank's source packet by just under the "
                     "correlation, gain and SNR windows, at a small build")
    case.write(lm.REG_CORR_THRESH, windows[0])
    case.write(lm.REG_GAIN_WINDOW, windows[1])
    case.write(lm.REG_SNR_WINDOW, windows[2])
    plan = [0] * tones
    depth = [4] * tones
    for entry, (start, length, count, bits) in enumerate(entries):
        case.ru(0, entry, start, length, count, bits)
        plan[start:start + length] = [count] * length
        depth[start:start + length] = [bits] * length
    case.meta["scale_tags"] = " ".join(str(1 + index) for index in range(1, 13) if (index - 1) % 4 in (1, 2))
    scale_meta(case)

    # Compute packet 0, then reuse in windows whose source packet the policy sets
    kinds = ("correlation", "gain", "noise", "combined")
    base = small_channels(case.rng, tones, chains, streams, SMALL_REUSE_RMS)
    codes = chain_noise(case.rng, chains, "spread")
    sources = {0: (base, [decode_noise(*code) for code in codes])}

    def draw(rng, count):
        return small_channels(rng, count, chains, streams, SMALL_REUSE_RMS)

    for index in range(13):
        h = base
        if index:
            window = (index - 1) // 4
            source = 0 if window == 0 else (4 * window if policy == 1 else 4 * window - 2)
            h, codes = drifted_from_source(case.rng, sources[source], kinds[(index - 1) % 4], windows, draw)
        sources[index] = (h, [decode_noise(*code) for code in codes])
        case.packet(1 + index, h, None, depth, symbols=1, noise_codes=codes, policy=policy, nw_code=1,
                    streams=plan)
    return case


def soft_bit_probe_cases():
    cases = (reuse_step_probe_cases() + partial_step_probe_cases() + partial_change_probe_cases()
             + estimate_error_probe_cases() + sized_reuse_probe_cases()
             + small_reuse_probe_cases())
    for policy, label in ((1, "short"), (2, "long")):
        for windows, setting in ((RESET_WINDOWS, "reset"), (TIGHT_WINDOWS, "tight")):
            text = ("correlation 0.9, gain 0.5 to 2.0 and noise ratio 2.0 (reset values)" if setting == "reset"
                    else "correlation 0.99, gain 0.9 to 1.1 and noise ratio 1.1")
            cases.append(stale_probe_case(
                f"probe_stale_{label}_delay_{setting}_8x4", policy, windows,
                f"8x4 {label} delay, Nw = 4, 13 packets of 32 tones at 25 dB, detector windows at {text}. Packet 0 "
                "computes, and every later packet drifts from the source packet of the bank it reuses by just "
                "under one window: a new channel mixed in down to just above the correlation threshold, a "
                "gain drop to just above the larger of gain_min and 1/SNR_WINDOW, a noise rise to just under "
                "SNR_WINDOW, and all three at once, with a random common phase turn on each"))
    return (cases + saturated_probe_cases() + singular_probe_cases() + equal_full_scale_probe_cases()
            + collinear_probe_cases() + near_collinear_probe_cases())


def held_beat_cases():
    cases = []

    # Leftover beats of an ended packet presented while a fifth descriptor waits behind four in flight
    for config, suffix in ((ONE, "one"), (FULL, "8x4")):
        for stream in ("chest", "data"):
            if stream == "chest":
                name = f"hold_ended_chest_beat_{suffix}"
                text = ("Packet 0's estimate TLAST comes on tone 2 of 8 and its tones 3 to 7 follow with tag 0, "
                        "TLAST on tone 7")
            else:
                name = f"hold_early_data_last_{suffix}"
                text = ("Packet 0's data TLAST comes on tone 2 of 8 and its tones 3 to 7 follow with tag 0, "
                        "TLAST on tone 7")
            case = Case(name, config, f"{text}. The leftover beats are presented only once descriptor 4 waits "
                                      "behind four packets in flight, and they must be dropped and counted while "
                                      "it waits. Six recompute packets of 8 tones and one symbol, tags 0 to 5")
            streams = config.num_streams
            case.ru(0, 0, 0, 8, streams, 2)
            for tag in range(6):
                if config is ONE:
                    h = small_channels(case.rng, 8, chains=1, streams=1)
                else:
                    h = full_channels(case.rng, 8)
                case.packet(tag, h, snr_noise(h, 25), 2, symbols=1)
            beats = case.chest if stream == "chest" else case.data
            beats[2] = set_last(beats[2], True)
            case.meta[f"hold_{stream}_beat"] = 3
            cases.append(case)

    # A beat of the waiting descriptor's tag that must close the packets still open on its stream
    for config, suffix in ((ONE, "one"), (FULL, "8x4")):
        for stream in ("chest", "data"):
            text = "estimate" if stream == "chest" else "data"
            case = Case(f"hold_waiting_tag_{stream}_beat_{suffix}", config,
                        f"Packet 0 sends {text} beats of tones 0 to 4 of 8 without TLAST, and packets 1 to 3 send "
                        f"no {text} beats. Packet 4's first {text} beat is presented only once its descriptor "
                        "waits behind four packets in flight. It must wait for that descriptor and close packets "
                        "0 to 3 at once, so that they can leave. Six recompute packets of 8 tones and one symbol, "
                        "tags 0 to 5" + (", with DATA_TIMEOUT off" if stream == "data" else ""))
            streams = config.num_streams
            case.ru(0, 0, 0, 8, streams, 2)
            for tag in range(6):
                if config is ONE:
                    h = small_channels(case.rng, 8, chains=1, streams=1)
                else:
                    h = full_channels(case.rng, 8)
                case.packet(tag, h, snr_noise(h, 25), 2, symbols=1)
            beats = case.chest if stream == "chest" else case.data
            del beats[5:32]
            if stream == "data":
                case.write(lm.REG_DATA_TIMEOUT, 0)
            case.meta[f"hold_{stream}_beat"] = 5
            cases.append(case)
    return cases


def recover_unclean_window_case(name, config, size, tones, streams):
    """Short delay, Nw 2: packet 2 ends the window and computes the next bank from estimates with tone 3
    out of order, and clean packet 3 follows at once and falls back to compute-now."""
    case = Case(name, config, f"{size} short delay, Nw = 2, four packets of {tones} tones, {streams} "
                              f"stream{'s' if streams > 1 else ''} and one symbol, noise m = 100, e = 5 on every "
                              "chain. Tag 0 computes, tag 1 reuses, and tag 2, window packet Nw, reuses and "
                              "computes the next bank from estimates whose tone 3 carries index 11, so that bank "
                              "is not clean. Tag 3 is clean, its first estimate beat follows tag 2's last at "
                              "once, and it falls back to compute-now")
    unclean_window_packets(case, tones, streams, range(4))
    case.meta["recovery_tag"] = 3
    return case


def unclean_window_packets(case, tones, streams, tags):
    """Short delay, Nw 2, one packet of one symbol for each tag on one drifting channel, with tone 3 of the
    third packet's estimates carrying index 11. Return the noise codes."""
    config = case.config
    case.ru(0, 0, 0, tones, streams, 4)
    base = small_channels(case.rng, tones, chains=config.num_chains, streams=streams)
    codes = [(100, 5)] * config.num_chains
    for tag in tags:
        case.packet(tag, drifted(case.rng, base), None, 4, symbols=1, noise_codes=codes, policy=1, nw_code=0)

    # Put tone 3 of the third packet's estimates out of order
    bad = 2 * tones + 3
    case.chest[bad] = retag_index(case.chest[bad], 11)
    return codes


def recover_unclean_window_one():
    return recover_unclean_window_case("recover_unclean_window_one", ONE, "1-chain", 16, 1)


def recover_unclean_window_8x4():
    return recover_unclean_window_case("recover_unclean_window_8x4", FULL, "8x4", 16, 2)


def recover_unclean_window_e2e():
    return recover_unclean_window_case("recover_unclean_window_e2e", E2E, "2x2", 4096, 2)


def recover_unclean_window_cases():
    return [recover_unclean_window_one(), recover_unclean_window_8x4(), recover_unclean_window_e2e()]


def recover_index_error_case(name, config, size, tones, streams, error):
    """Recompute, three packets back to back: tag 1 has tone 3 out of order when error is set, and tag 2
    follows at once and computes while tags 0 and 1 still hold both banks."""
    what = "whose tone 3 carries index 11" if error else "that are clean"
    case = Case(name, config, f"{size} recompute, three packets of {tones} tones, {streams} "
                              f"stream{'s' if streams > 1 else ''} and one symbol, noise m = 100, e = 5 on every "
                              f"chain, sinks always ready. Tag 1 computes from estimates {what}, and clean tag 2 "
                              "follows at once, its first estimate beat presented right after tag 1's last")
    case.ru(0, 0, 0, tones, streams, 4)
    base = small_channels(case.rng, tones, chains=config.num_chains, streams=streams)
    codes = [(100, 5)] * config.num_chains
    for tag in range(3):
        case.packet(tag, drifted(case.rng, base), None, 4, symbols=1, noise_codes=codes, policy=0)

    # Put tone 3 of tag 1's estimates out of order
    if error:
        bad = tones + 3
        case.chest[bad] = retag_index(case.chest[bad], 11)
        case.meta["recovery_tag"] = 2
    else:
        case.meta["recovery_control_tag"] = 2
    return case


def recover_index_error_cases():
    cases = []
    for config, suffix, size, streams in ((ONE, "one", "1-chain", 1), (E2E, "2x2", "2x2", 2)):
        cases.append(recover_index_error_case(f"recover_index_error_recompute_{suffix}", config, size, 16,
                                              streams, True))
        cases.append(recover_index_error_case(f"recover_index_error_recompute_control_{suffix}", config, size,
                                              16, streams, False))
    return cases


def recover_desc_error_gap_one():
    case = Case("recover_desc_error_gap_one", ONE,
                "1-chain recompute, five packets of one symbol, noise m = 100, e = 5, sinks always ready. Tag 0 "
                "computes 16 tones, tags 1 to 3 have tone count 0 and send one estimate beat and one data beat "
                "each, and clean tag 4 of 16 tones follows at once, so that its descriptor waits behind four "
                "packets in flight")
    case.ru(0, 0, 0, 16, 1, 4)
    codes = [(100, 5)]
    h = small_channels(case.rng, 16, chains=1, streams=1)
    case.packet(0, h, None, 4, symbols=1, noise_codes=codes, policy=0)
    for tag in (1, 2, 3):
        h = small_channels(case.rng, 1, chains=1, streams=1)
        case.packet(tag, h, None, 4, symbols=1, noise_codes=codes, policy=0, tone_count=0)
    h = small_channels(case.rng, 16, chains=1, streams=1)
    case.packet(4, h, None, 4, symbols=1, noise_codes=codes, policy=0)
    case.meta["recovery_tag"] = 4
    return case


def recover_unclean_trip_one():
    case = Case("recover_unclean_trip_one", ONE,
                "1-chain short delay, Nw = 2, five packets of 16 tones and one symbol, noise m = 100, e = 5. As "
                "recover_unclean_window_one, except that the channel changes at tag 2, window packet Nw, so its "
                "verdict trips and it reads its own bank, built from estimates whose tone 3 carries index 11. "
                "Clean tag 3 follows at once and computes, and tag 4 reuses its bank")
    case.ru(0, 0, 0, 16, 1, 4)
    codes = [(100, 5)]
    base = small_channels(case.rng, 16, chains=1, streams=1)
    for tag in range(5):
        if tag == 2:
            base = small_channels(case.rng, 16, chains=1, streams=1)
        case.packet(tag, drifted(case.rng, base), None, 4, symbols=1, noise_codes=codes, policy=1, nw_code=0)

    # Put tone 3 of tag 2's estimates out of order
    bad = 2 * 16 + 3
    case.chest[bad] = retag_index(case.chest[bad], 11)
    case.meta["recovery_tag"] = 3
    return case


def recover_four_after_case(name, config, size, tones, streams):
    """The unclean window of recover_unclean_window_one, two descriptor errors, then a clean recompute
    packet accepted four descriptors after window packet Nw, whose build is discarded."""
    case = Case(name, config, f"{size} short delay, Nw = 2, tags 0 to 3 of {tones} tones as in "
                              "recover_unclean_window, so tag 3 claims the bank of tag 2's discarded build. Tags 4 "
                              "and 5 have tone count 0 with one estimate beat and one data beat each, and clean "
                              f"recompute tag 6 of {tones} tones follows at once. Its descriptor is the fourth "
                              "after tag 2")
    codes = unclean_window_packets(case, tones, streams, range(4))
    chains = config.num_chains
    for tag in (4, 5):
        h = small_channels(case.rng, 1, chains=chains, streams=streams)
        case.packet(tag, h, None, 4, symbols=1, noise_codes=codes, policy=0, tone_count=0)
    h = small_channels(case.rng, tones, chains=chains, streams=streams)
    case.packet(6, h, None, 4, symbols=1, noise_codes=codes, policy=0)
    case.meta["recovery_tag"] = 6
    return case


def recover_four_after_cases():
    return [recover_four_after_case("recover_four_after_one", ONE, "1-chain", 16, 1),
            recover_four_after_case("recover_four_after_e2e", E2E, "2x2", 4096, 2)]


def reuse_tag_after_discard_one():
    case = Case("reuse_tag_after_discard_one", ONE,
                "1-chain short delay, Nw = 2, four packets of 16 tones. Tag 2, window packet Nw, computes the next "
                "bank from estimates whose tone 3 carries index 11, sends only two data beats with TLAST on the "
                "second and leaves, so its build is discarded while its writes still run. Packet 3 repeats tag 2, "
                "its descriptor accepted in the cycle after packet 2 leaves, and claims the discarded bank. It "
                "must read only its own weights")
    unclean_window_packets(case, 16, 1, (0, 1, 2, 2))

    # Cut packet 2's data after its second beat
    del case.data[34:48]
    case.data[33] = set_last(case.data[33], True)
    case.sizes[2] = (case.sizes[2][0], 2)
    case.leave_after(3, 2, 1)
    return case


if __name__ == "__main__":
    sys.exit(main())
