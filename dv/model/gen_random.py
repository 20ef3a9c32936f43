#!/usr/bin/env python3
# Random regression cases

import argparse
import os
import re
import sys
import time

import numpy as np

import lgm_model as lm
from channels import decode_noise, encode_noise, quantize_q15
from gen_cases import E2E, FULL, ODD1, ODD3, ONE, PNR, SMALL, WIDE2, Case, qam_symbols, to_q15

CNT_SINR_DROPPED = 0x278
ENTRY_RMS = 2.0 ** -4

# DATA_TIMEOUT values of the stall profiles, 0 switching the timeout off
STALL_TIMEOUTS = (100, 150, 300, 600, 1000)

# Longest extra idle time of a stall past the packet's timeout
STALL_EXTRA = 200

# Channel events of the stall profiles, with a DATA_TIMEOUT write among them
STALL_EVENTS = (("drift", 10), ("gain_in", 2), ("noise_in", 2), ("jump", 1), ("mask", 1), ("tones", 1),
                ("table", 1), ("regen", 1), ("retune", 1), ("timeout", 2))

# Channel events of the tag_leave profiles, without register writes, which would hold a timed descriptor
LEAVE_EVENTS = (("drift", 10), ("gain_in", 2), ("noise_in", 2), ("jump", 1), ("flip", 1), ("mask", 1),
                ("tones", 1), ("table", 1))

# Seed profiles: a seed named random_<profile>_<n> takes its settings from here
PROFILES = {
    "mixed_policies": dict(
        text="all three policies with random Nw, channel, gain and noise steps",
        packets=60, policy_weights=(1, 2, 2), span_weights=(3, 4, 3, 0), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.0),
    "long_delay": dict(
        text="long-delay windows with short LD_INTERVAL, channel jumps and gain steps",
        packets=60, policy_weights=(1, 1, 5), span_weights=(3, 4, 2, 0), max_symbols=2,
        gap=(0, 30), llr_ready=(50, 100), sinr_ready=(60, 100), wide=0.0, faults=0.0),
    "mixed_rus": dict(
        text="many RU tables, chain masks and tone counts, mostly recompute",
        packets=40, policy_weights=(4, 1, 1), span_weights=(8, 8, 6, 1), max_symbols=2,
        gap=(0, 30), llr_ready=(60, 100), sinr_ready=(60, 100), wide=0.0, faults=0.0),
    "backpressure": dict(
        text="heavy source gaps and sink backpressure on short packets",
        packets=50, policy_weights=(2, 2, 2), span_weights=(4, 4, 1, 0), max_symbols=3,
        gap=(30, 70), llr_ready=(15, 50), sinr_ready=(30, 60), wide=0.0, faults=0.0),
    "wide_packets": dict(
        text="long packets up to 4,096 tones among short ones",
        packets=16, policy_weights=(2, 2, 2), span_weights=(2, 2, 2, 3), max_symbols=1,
        gap=(0, 20), llr_ready=(70, 100), sinr_ready=(70, 100), wide=0.3, faults=0.0),
    "corners": dict(
        text="masked chains near full scale, zero noise variances and tags reused after four packets",
        packets=50, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 0), max_symbols=2,
        gap=(0, 50), llr_ready=(30, 100), sinr_ready=(50, 100), wide=0.0, faults=0.0, corners=True,
        tag_gap=4),
    "handovers": dict(
        text="short reuse windows that hand over, with channel steps on every window position",
        packets=50, policy_weights=(1, 3, 2), span_weights=(6, 2, 1, 0), max_symbols=2,
        gap=(0, 30), llr_ready=(50, 100), sinr_ready=(60, 100), wide=0.0, faults=0.0,
        nw_codes=(0, 0, 0, 1), events=(("drift", 6), ("gain_out", 2), ("jump", 2), ("noise_out", 1))),
    "framing_errors": dict(
        text="malformed descriptors, estimate and data framing errors among clean packets of every policy",
        packets=50, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 0), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.25),
    "saturation": dict(
        text="full-scale data on every chain, weak channels and gain drops inside a wide gain window",
        packets=40, policy_weights=(2, 2, 1), span_weights=(4, 4, 2, 0), max_symbols=2,
        gap=(0, 40), llr_ready=(30, 100), sinr_ready=(60, 100), wide=0.0, faults=0.0, full_scale=0.4,
        weak=0.3, gain_windows=(0x20000199, 0x20000199, 0x20000800),
        events=(("drift", 6), ("gain_low", 3), ("gain_in", 1), ("jump", 1), ("table", 1))),
    "aborted_builds": dict(
        text="long-delay windows with slow builds that channel jumps abort, under a mostly stalled sink",
        packets=40, policy_weights=(1, 0, 6), span_weights=(3, 4, 2, 0), max_symbols=1,
        gap=(0, 40), llr_ready=(8, 30), sinr_ready=(60, 100), wide=0.0, faults=0.0,
        nw_codes=(0, 1, 1, 2), intervals=(4, 8, 12, 16), events=(("drift", 6), ("jump", 3), ("gain_in", 1))),
    "small": dict(
        text="every policy with framing errors at the small build of 2 chains, 2 streams, 16 tones and 2 RUs",
        packets=60, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.15, config=SMALL,
        spans=((1, 6), (4, 12), (8, 16), (14, 16))),
    "odd3": dict(
        text="every policy with framing errors and loud masked chains at 4 chains, 3 streams, 32 tones and 4 RUs",
        packets=40, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.15, config=ODD3,
        corners=True, spans=((1, 10), (8, 20), (16, 32), (28, 32))),
    "odd1": dict(
        text="every policy with framing errors and loud masked chains at 3 chains, 1 stream, 16 tones and 2 RUs",
        packets=40, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.15, config=ODD1,
        corners=True, spans=((1, 6), (4, 12), (8, 16), (14, 16))),
    "one": dict(
        text="every policy with framing errors and zero noise variances at 1 chain, 1 stream, 16 tones and 2 RUs",
        packets=40, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.15, config=ONE,
        corners=True, spans=((1, 6), (4, 12), (8, 16), (14, 16))),
    "wide2": dict(
        text="every policy with framing errors and loud masked chains at 8 chains, 2 streams, 32 tones and 4 RUs",
        packets=40, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.15, config=WIDE2,
        corners=True, spans=((1, 10), (8, 20), (16, 32), (28, 32))),
    "tag_reuse": dict(
        text="tags reused as soon as the packet before with the tag has left, at the 2x2 build with one RU",
        packets=60, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 1), max_symbols=2,
        gap=(0, 30), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.1, config=E2E,
        tag_reuse=True),
    "tag_leave_small": dict(
        text="tags reused in the leave cycle of their packet and one cycle before, at the small build",
        packets=50, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=2,
        gap=(0, 30), chest_gap=(0, 10), data_gap=(20, 50), llr_ready=(30, 70), sinr_ready=(50, 100),
        wide=0.0, faults=0.1, config=SMALL, spans=((1, 6), (4, 12), (8, 16), (14, 16)), tag_leave=0.5,
        burst=0.3, events=LEAVE_EVENTS),
    "tag_leave_8x4": dict(
        text="tags reused in the leave cycle of their packet and one cycle before, at 8x4 with 16 RUs",
        packets=30, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 1), max_symbols=2,
        gap=(0, 30), chest_gap=(0, 10), data_gap=(20, 50), llr_ready=(30, 70), sinr_ready=(50, 100),
        wide=0.0, faults=0.1, spans=((1, 12), (16, 64), (64, 160), (160, 320)), tag_leave=0.5,
        burst=0.3, events=LEAVE_EVENTS),
    "ld_faults": dict(
        text="long-delay windows with framing errors, RU rewrites and threshold writes at 1,024-tone banks",
        packets=50, policy_weights=(2, 1, 5), span_weights=(3, 3, 3, 2), max_symbols=2,
        gap=(0, 40), llr_ready=(40, 100), sinr_ready=(50, 100), wide=0.0, faults=0.25, config=PNR,
        spans=((1, 12), (24, 96), (120, 400), (900, 1024)), intervals=(0, 1, 2, 3, 5, 8),
        nw_codes=(0, 1, 1, 2, 3), desc_faults=("desc_policy", "desc_mask", "desc_streams", "desc_tones"),
        events=(("drift", 8), ("gain_in", 2), ("jump", 2), ("noise_out", 1), ("mask", 1), ("tones", 1),
                ("table", 1), ("regen", 4), ("retune", 2))),
    "data_stall": dict(
        text="data streams that stall past a short DATA_TIMEOUT, stop short or resume, at the 2x2 build with one RU",
        packets=40, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 1), max_symbols=3,
        gap=(0, 30), llr_ready=(20, 100), sinr_ready=(50, 100), wide=0.0, faults=0.1, config=E2E,
        spans=((1, 12), (16, 64), (64, 160), (160, 320)), stall=0.3,
        data_faults=("data_index", "data_early"), events=STALL_EVENTS),
    "data_stall_small": dict(
        text="data streams that stall past a short DATA_TIMEOUT at the small build",
        packets=50, policy_weights=(2, 2, 2), span_weights=(3, 3, 3, 1), max_symbols=3,
        gap=(0, 30), llr_ready=(20, 100), sinr_ready=(50, 100), wide=0.0, faults=0.1, config=SMALL,
        spans=((1, 6), (4, 12), (8, 16), (14, 16)), stall=0.3,
        data_faults=("data_index", "data_early"), events=STALL_EVENTS),
    "data_stall_8x4": dict(
        text="data streams that stall past a short DATA_TIMEOUT at 8x4 with 16 RUs",
        packets=30, policy_weights=(2, 2, 2), span_weights=(4, 4, 2, 1), max_symbols=2,
        gap=(0, 30), llr_ready=(20, 100), sinr_ready=(50, 100), wide=0.0, faults=0.1,
        spans=((1, 12), (16, 64), (64, 160), (160, 320)), stall=0.3,
        data_faults=("data_index", "data_early"), events=STALL_EVENTS),
}

# Framing faults of one packet; descriptor faults go only before a recompute packet
CHEST_FAULTS = ("chest_index", "chest_early", "chest_extra", "chest_no_last", "chest_short")
DATA_FAULTS = ("data_index", "data_early", "data_no_last")
DESC_FAULTS = ("desc_policy", "desc_mask", "desc_streams")

# Faults that leave a packet's stream without TLAST, so that the next packet may not take its tag
OPEN_FAULTS = ("chest_no_last", "chest_short", "data_no_last")

# Table spans in tones, from short to long
SPANS = ((1, 12), (24, 96), (120, 400), (500, 1500))

# Cycles after a packet's last LLR beat before a descriptor may reuse its tag. The testbench
# settles a descriptor taken up to four cycles after that beat as either outcome.
TAG_WAIT = 4

# Longest SINR sink stall, so that the four-beat SINR queue never drops a beat
SINR_MAX_STALL = 3
MIN_RU_TONES = SINR_MAX_STALL + 1

# Channel events inside a reuse run, with weights
EVENTS = (("drift", 12), ("gain_in", 3), ("gain_out", 1), ("noise_in", 2), ("noise_out", 1),
          ("jump", 1), ("flip", 1), ("mask", 1), ("tones", 1), ("table", 1), ("regen", 1), ("retune", 1))

# Threshold values that a retune event writes between descriptors
RETUNE = ((lm.REG_LLR_SCALE, (0x100, 0x80, 0x180, 0x300)), (lm.REG_ILL_DERATE, (0x40, 0x20, 0x80, 0xFF)),
          (lm.REG_CORR_THRESH, (0xE666, 0xCCCC, 0xF333)), (lm.REG_GAIN_WINDOW, (0x20000800, 0x40000400)),
          (lm.REG_SNR_WINDOW, (0x2000, 0x4000, 0x1800)))


def bound_write(addr):
    # Hold an RU-table write until the packet before it has bound. A packet that binds after the
    # write computes its own weights, and the descriptor handshake alone does not fix that order.
    return lm.REG_RU_BASE <= addr < lm.REG_RU_BASE + 0x100


def profile_of(name):
    match = re.fullmatch(r"random_(.+)_\d+", name)
    if not match or match.group(1) not in PROFILES:
        raise SystemExit(f"gen_random: seed {name} is not random_<profile>_<n>, profiles: "
                         + ", ".join(PROFILES))
    return PROFILES[match.group(1)]


def pick(rng, weighted):
    names = [n for n, _ in weighted]
    weights = np.array([w for _, w in weighted], dtype=float)
    return names[rng.choice(len(names), p=weights / weights.sum())]


def split_lengths(rng, total, parts, minimum):
    # Random composition of total into parts of at least minimum
    spare = total - parts * minimum
    cuts = np.sort(rng.integers(0, spare + 1, parts - 1))
    edges = np.concatenate(([0], cuts, [spare]))
    return [int(minimum + edges[i + 1] - edges[i]) for i in range(parts)]


def random_table(rng, span, config):
    """RU entries over tones 0 to span - 1 with gaps, at shuffled entry indices."""
    if span < 2 * MIN_RU_TONES or rng.random() < 0.1:
        count = 1
    else:
        count = int(rng.integers(1, min(config.num_rus, span // MIN_RU_TONES) + 1))
    while True:
        gaps = [0 if rng.random() < 0.5 else int(rng.integers(1, 4)) for _ in range(count)]
        if count == 1 and span < MIN_RU_TONES:
            gaps = [0]
        used = span - sum(gaps)
        if count == 1 and used >= 1 or used >= count * MIN_RU_TONES:
            break
        count = max(1, count - 1)
    lengths = split_lengths(rng, used, count, 1 if count == 1 else MIN_RU_TONES)
    slots = sorted(rng.choice(config.num_rus, count, replace=False)) if rng.random() < 0.5 else list(range(count))
    rng.shuffle(slots)
    entries = {}
    start = 0
    for index in range(count):
        start += gaps[index]
        entries[int(slots[index])] = dict(start=start, length=lengths[index],
                                          streams=int(rng.integers(1, config.num_streams + 1)),
                                          bits=int(rng.integers(1, 13)))
        start += lengths[index]
    return entries


def tone_plan(table, tone_count):
    """Streams and bits of every tone, zero streams outside every RU."""
    streams = [0] * tone_count
    bits = [0] * tone_count
    for entry in table.values():
        for tone in range(entry["start"], entry["start"] + entry["length"]):
            streams[tone] = entry["streams"]
            bits[tone] = entry["bits"]
    return streams, bits


def random_mask(rng, need, chains):
    full = (1 << chains) - 1
    while True:
        mask = int(rng.integers(1, full + 1))
        ones = bin(mask).count("1")
        if ones >= need and (rng.random() < 0.5 or mask == full or ones > chains // 2):
            return mask


def random_channels(rng, tones, config):
    shape = (tones, config.num_chains, config.num_streams)
    h = (rng.standard_normal(shape) + 1j * rng.standard_normal(shape)) / np.sqrt(2)

    # Make streams 0 and 1 nearly equal on some tones of one run in five, so that they are ill-conditioned
    if rng.random() < 0.2 and config.num_streams > 1:
        picked = rng.random(tones) < 0.3
        h[picked, :, 1] = h[picked, :, 0] * (1 + 1e-3 * rng.standard_normal((int(picked.sum()), 1)))

    # Pad to the 8x4 lanes of the streams, leaving chains and streams outside the build at zero
    padded = np.zeros((tones, 8, 4), dtype=complex)
    padded[:, :config.num_chains, :config.num_streams] = h
    return padded * ENTRY_RMS


class RandomCase(Case):
    def __init__(self, name):
        self.profile = profile_of(name)
        prof = self.profile
        super().__init__(name, prof.get("config", FULL), "")
        rng = self.rng
        gap = prof["gap"]
        self.meta["ready_prob"] = int(rng.integers(prof["llr_ready"][0], prof["llr_ready"][1] + 1))
        self.meta["sinr_ready_prob"] = int(rng.integers(prof["sinr_ready"][0], prof["sinr_ready"][1] + 1))
        self.meta["gap_prob"] = int(rng.integers(gap[0], gap[1] + 1))
        for stream in ("desc", "chest", "data"):
            low, high = prof.get(f"{stream}_gap", gap)
            self.meta[f"{stream}_gap_prob"] = int(rng.integers(low, high + 1))
        self.meta["sinr_max_stall"] = SINR_MAX_STALL
        self.tags = []
        self.events = {}
        self.late = {}
        self.first_beats = []
        self.last_fault = None
        self.stalls = {}
        self.data_timeout = lm.REG_RESET[lm.REG_DATA_TIMEOUT]
        self.records = []
        self.trials = []

        # Give half the stall seeds a sink that is always ready, where the close is timed exactly
        if self.profile.get("stall") and rng.random() < 0.5:
            self.meta["ready_prob"] = 100

        # Hold each descriptor until the last packet with its tag has left, so no tag is in use
        if self.profile.get("tag_reuse"):
            self.meta["tag_wait"] = TAG_WAIT

    def next_tag(self):
        if self.profile.get("tag_reuse"):
            return self.reused_tag()

        # Keep a tag clear of the last packets, at least the four that can be in flight
        choices = [t for t in range(16) if t not in self.tags[-self.profile.get("tag_gap", 8):]]
        tag = int(self.rng.choice(choices))
        self.tags.append(tag)
        return tag

    def leave_tag(self, fault):
        """Repeat the tag of one of the last three packets for the testbench to present in that packet's
        leave cycle (offset 0, tag in use) or in the cycle after (offset 1), else take a fresh tag."""
        rng = self.rng
        index = len(self.descs)
        latest = self.trials[-1][1] if self.trials else 0
        candidates = []
        for back in (1, 2, 3):
            packet = index - back
            if packet < 1 or packet <= latest:
                continue
            record = self.records[packet]
            if record["fault"] in OPEN_FAULTS or record["data_beats"] < 2:
                continue
            if any(self.records[later]["tag"] == record["tag"] for later in range(packet + 1, index)):
                continue
            candidates.append(packet)
        # Repeat at once the tag of a descriptor placed in the cycle after its packet left
        draw = rng.random()
        fourth = self.records[index - 4] if index >= 4 else None
        early_ok = fourth is None or fourth["policy"] != 1 or fourth["desc_fault"]
        if self.trials and self.trials[-1][0] == index - 1 and self.trials[-1][2] == 1 and early_ok \
                and fault not in DESC_FAULTS + ("desc_tones",) and draw < self.profile.get("burst", 0):
            self.trials.append((index, index - 1, 0, 2))
            self.events["leave_burst"] = self.events.get("leave_burst", 0) + 1
            tag = self.records[index - 1]["tag"]
            self.tags.append(tag)
            return tag
        if fault in DESC_FAULTS + ("desc_tones",) or not candidates or draw >= self.profile["tag_leave"]:
            choices = [t for t in range(16) if t not in self.tags[-8:]]
            tag = int(rng.choice(choices))
            self.tags.append(tag)
            return tag

        # Keep the early trial clear of a short-delay packet four before, whose weights may still be written
        packet = int(candidates[int(rng.integers(0, len(candidates)))])
        offset = 0 if early_ok and rng.random() < 0.5 else 1
        hold = 1 if offset == 0 or rng.random() < 0.5 else 0
        self.trials.append((index, packet, offset, hold))
        self.events["leave_in_use" if offset == 0 else "leave_free"] = self.events.get(
            "leave_in_use" if offset == 0 else "leave_free", 0) + 1
        tag = self.records[packet]["tag"]
        self.tags.append(tag)
        return tag

    def reused_tag(self):
        # Take the previous packet's tag unless its stream has no TLAST, else mostly the one before
        rng = self.rng
        draw = rng.random()
        same_ok = bool(self.tags) and self.last_fault not in OPEN_FAULTS
        if same_ok and draw < 0.35:
            tag = self.tags[-1]
        elif len(self.tags) >= 2 and draw < 0.75 and (same_ok or self.tags[-2] != self.tags[-1]):
            tag = self.tags[-2]
        else:
            choices = [t for t in range(16) if same_ok or not self.tags or t != self.tags[-1]]
            tag = rng.choice(choices)
        self.tags.append(int(tag))
        return int(tag)

    def send(self, h, mask, table, ru_sel, tone_count, noise, policy, nw_code, symbols, fault=None, final=False):
        """One packet on channel h (tones, 8, 4) with per-chain noise variances."""
        rng = self.rng
        tag = self.leave_tag(fault) if self.profile.get("tag_leave") else self.next_tag()
        record = dict(tag=tag, fault=fault, policy=policy, desc_fault=fault in DESC_FAULTS + ("desc_tones",),
                      chest_first=len(self.chest), data_first=len(self.data))
        codes = [encode_noise(v) for v in noise]
        if fault == "desc_policy":
            policy = 3
        elif fault == "desc_mask":
            mask = 0
        elif fault == "desc_streams":
            mask = 1 << int(rng.integers(0, self.config.num_chains))
        elif fault == "desc_tones":
            tone_count = self.config.wbuf_tones + int(rng.integers(1, 65))
            h = np.resize(h, (tone_count,) + h.shape[1:])
        self.first_beats.append(len(self.chest))
        self.descs.append(lm.pack_desc(tone_count, mask, codes, ru_sel=ru_sel, policy=policy,
                                       nw_code=nw_code, tag=tag))
        # Drive the masked chains near full scale in some packets, which the block must ignore
        if self.profile.get("corners") and rng.random() < 0.3:
            h = h.copy()
            for r in range(8):
                if not (mask >> r) & 1:
                    h[:, r, :] *= 8
        h = quantize_q15(h)
        chest = []
        for tone in range(tone_count):
            rows = [to_q15(h[tone, r, :]) for r in range(8)]
            chest.append((tone | (tag << 12), int(tone == tone_count - 1), lm.pack_chest(rows)))
        self.chest += self.chest_fault(chest, fault, tone_count)
        streams, bits = tone_plan(table, tone_count)
        variances = np.array([decode_noise(*c) for c in codes])

        # Drive some packets' samples to full scale on every chain
        boost = 1.0
        if self.profile.get("full_scale") and rng.random() < self.profile["full_scale"]:
            boost = 2.0 ** int(rng.integers(3, 7))
        data = []
        for symbol in range(symbols):
            angle = rng.uniform(-np.pi, np.pi)
            cos = int(np.floor(np.cos(angle) * 32767 + 0.5))
            sin = int(np.floor(np.sin(angle) * 32767 + 0.5))
            rotation = complex(cos, sin) / 32768
            for tone in range(tone_count):
                x = np.zeros(4, dtype=complex)
                count = streams[tone] or 4
                x[:count] = qam_symbols(rng, count, bits[tone] or 2)
                draw = rng.standard_normal(8) + 1j * rng.standard_normal(8)
                y = (h[tone] @ x + draw * np.sqrt(variances / 2)) / rotation * boost
                data.append((lm.data_tuser(tone, symbol, tag, cos, sin),
                             int(symbol == symbols - 1 and tone == tone_count - 1),
                             lm.pack_data(to_q15(y))))
        if self.profile.get("stall") and fault not in DESC_FAULTS + ("desc_tones",) + DATA_FAULTS \
                and rng.random() < self.profile["stall"]:
            data = self.data_stall(data, final)
        self.data += self.data_fault(data, fault)
        self.last_fault = fault
        record["chest_last"] = len(self.chest) - 1
        record["data_last"] = len(self.data) - 1
        record["data_beats"] = len(self.data) - record["data_first"]
        self.records.append(record)
        return tag

    def data_stall(self, data, final):
        """Stall the data stream after one beat, then stop the packet there or resume it."""
        rng = self.rng
        timeout = self.data_timeout
        if timeout == 0 and final:
            return data

        # Stop short, possibly inside a symbol. With the timeout off the rest may follow the stall,
        # but never after a timeout, where the rest would be held as beats of an unknown tag while
        # the next descriptor waits for the packets whose data they hold back.
        position = int(rng.integers(0, len(data)))
        resume = timeout == 0 and position < len(data) - 1 and rng.random() < 0.5
        if not resume:
            data = data[:position + 1]
            data[-1] = (data[-1][0], 0, data[-1][2])
        extra = int(rng.integers(lm.STALL_MARGIN, STALL_EXTRA + 1))
        idle = timeout + extra if timeout else int(rng.integers(100, 600))
        self.stalls[len(self.data) + position] = idle
        self.events["stall_resume" if resume else "stall_stop"] = self.events.get(
            "stall_resume" if resume else "stall_stop", 0) + 1
        return data

    def write_between(self, addr, value):
        # Write after the last descriptor so far, or at the start
        if self.descs:
            self.late.setdefault(len(self.descs) - 1, []).append((addr, value))
        else:
            self.write(addr, value)

    def chest_fault(self, chest, fault, tone_count):
        rng = self.rng
        if fault == "chest_index" and tone_count >= 2:
            position = int(rng.integers(0, tone_count))
            wrong = int((position + rng.integers(1, tone_count)) % tone_count)
            tuser, last, tdata = chest[position]
            chest[position] = ((tuser & ~0xFFF) | wrong, last, tdata)
        elif fault == "chest_early" and tone_count >= 2:
            end = int(rng.integers(0, tone_count - 1))
            chest = chest[:end + 1]
            chest[end] = (chest[end][0], 1, chest[end][2])
        elif fault == "chest_extra":
            tuser, _, tdata = chest[-1]
            chest[-1] = (tuser, 0, tdata)
            extra = int(rng.integers(1, 4))
            for index in range(extra):
                chest.append(((tuser & ~0xFFF) | ((tone_count + index) & 0xFFF), int(index == extra - 1), tdata))
        elif fault == "chest_no_last":
            chest[-1] = (chest[-1][0], 0, chest[-1][2])
        elif fault == "chest_short" and tone_count >= 2:
            chest = chest[:int(rng.integers(1, tone_count))]
            chest[-1] = (chest[-1][0], 0, chest[-1][2])
        return chest

    def data_fault(self, data, fault):
        rng = self.rng
        if fault == "data_index":
            position = int(rng.integers(0, len(data)))
            tuser, last, tdata = data[position]
            data[position] = (tuser ^ int(rng.integers(1, 4096)), last, tdata)
        elif fault == "data_early" and len(data) >= 2:
            data = data[:int(rng.integers(1, len(data)))]
            data[-1] = (data[-1][0], 1, data[-1][2])
        elif fault == "data_no_last":
            data[-1] = (data[-1][0], 0, data[-1][2])
        return data

    def build(self, packet_count=None):
        rng = self.rng
        prof = self.profile
        packet_count = packet_count or prof["packets"]

        # Set thresholds
        interval = int(rng.choice(prof.get("intervals", [0, 0, 1, 2, 3, 5])))
        self.write(lm.REG_LD_INTERVAL, interval)
        self.write(lm.REG_LLR_SCALE, int(rng.choice([0x100, 0x100, 0x80, 0x180, 0x300])))
        self.write(lm.REG_ILL_DERATE, int(rng.choice([0x40, 0x40, 0x20, 0x80, 0xFF])))
        self.write(lm.REG_CORR_THRESH, int(rng.choice([0xE666, 0xE666, 0xCCCC, 0xF333])))
        self.write(lm.REG_GAIN_WINDOW,
                   int(rng.choice(prof.get("gain_windows", [0x20000800, 0x20000800, 0x40000400, 0x18000B00]))))
        self.write(lm.REG_SNR_WINDOW, int(rng.choice([0x2000, 0x2000, 0x4000, 0x1800])))
        self.write(lm.REG_PIVOT_LIMIT, int(rng.choice([0xA7D0, 0xA7D0, 0x9F40, 0xB3E8])))
        if prof.get("stall"):
            self.data_timeout = int(rng.choice(STALL_TIMEOUTS))
            self.write(lm.REG_DATA_TIMEOUT, self.data_timeout)

        # Write the four RU tables
        config = self.config
        spans = []
        for index, (low, high) in enumerate(prof.get("spans", SPANS)):
            if index == 3 and prof["wide"] > 0:
                low, high = 2048, 4096
            spans.append(int(rng.integers(low, high + 1)))
        self.tables = [random_table(rng, span, config) for span in spans]
        for table_index, table in enumerate(self.tables):
            for entry_index, entry in table.items():
                self.ru(table_index, entry_index, entry["start"], entry["length"], entry["streams"],
                        entry["bits"])
        weights = np.array(prof["span_weights"], dtype=float)

        def draw_table():
            return int(rng.choice(4, p=weights / weights.sum()))

        def draw_tones(ru_sel):
            span = spans[ru_sel]
            if ru_sel == 3 and prof["wide"] > 0 and rng.random() < prof["wide"]:
                return 4096
            extra = 0 if rng.random() < 0.4 else int(rng.integers(1, max(2, span // 4 + 1)))
            return min(config.max_tones, config.wbuf_tones, span + extra)

        def need_chains(ru_sel):
            return max([e["streams"] for e in self.tables[ru_sel].values()] + [1])

        # Draw runs of packets that share policy, Nw, table, tone count and mask
        sent = 0
        policies = np.array(prof["policy_weights"], dtype=float)
        while sent < packet_count:
            policy = int(rng.choice(3, p=policies / policies.sum()))
            if "nw_codes" in prof:
                nw_code = int(rng.choice(prof["nw_codes"]))
            else:
                nw_code = int(rng.integers(0, 4)) if rng.random() < 0.5 else int(rng.integers(0, 2))
            window = 2 << nw_code
            length = int(rng.integers(1, 4)) if policy == 0 else int(rng.integers(2, window + 4))
            length = min(length, packet_count - sent)
            ru_sel = draw_table()
            tone_count = draw_tones(ru_sel)
            mask = random_mask(rng, need_chains(ru_sel), config.num_chains)
            symbols = int(rng.integers(1, prof["max_symbols"] + 1))
            if tone_count > 1024:
                symbols = 1
            base = random_channels(rng, tone_count, config) * 2.0 ** rng.uniform(-0.5, 0.5)
            snr = rng.uniform(5, 35)
            power = np.mean(np.abs(base) ** 2) * 4
            noise = power / 10 ** (snr / 10) * 2.0 ** rng.uniform(-1, 1, 8)

            # Give one chain a zero noise variance in some runs, which the block raises to NOISE_FLOOR
            if prof.get("corners") and rng.random() < 0.2:
                noise[int(rng.integers(0, 8))] = 0.0

            # Weaken the channel of some runs, keeping its SNR, so that its weights are large
            if prof.get("weak") and rng.random() < prof["weak"]:
                level = 2.0 ** -int(rng.integers(2, 5))
                base = base * level
                noise = noise * level ** 2
            gain = 1.0 + 0j
            for step in range(length):
                event = "first" if step == 0 else pick(rng, prof.get("events", EVENTS))
                if event == "drift":
                    gain *= (1 + 0.03 * rng.uniform(-1, 1)) * np.exp(1j * rng.uniform(-0.15, 0.15))
                elif event == "gain_in":
                    gain *= np.sqrt(rng.choice([0.7, 1.4]))
                elif event == "gain_out":
                    gain *= np.sqrt(rng.choice([0.3, 3.0]))
                elif event == "gain_low":
                    # Drop the noise with the gain so that only the correction, near 2.5, stands out
                    gain *= 0.4
                    noise = noise * 0.16
                elif event == "noise_in":
                    noise = noise * 1.3
                elif event == "noise_out":
                    noise = noise * rng.choice([0.2, 4.0])
                elif event == "jump":
                    base = random_channels(rng, tone_count, config)
                elif event == "flip":
                    gain = -gain
                elif event == "mask":
                    mask = random_mask(rng, need_chains(ru_sel), config.num_chains)
                elif event == "tones":
                    tone_count = draw_tones(ru_sel)
                    base = random_channels(rng, tone_count, config)
                elif event == "regen":
                    # Rewrite one entry, which makes the table's banks stale even with the same value
                    target = ru_sel if rng.random() < 0.7 else int(rng.integers(0, 4))
                    entries = self.tables[target]
                    if entries:
                        slot = int(rng.choice(list(entries)))
                        if rng.random() < 0.5:
                            entries[slot]["bits"] = int(rng.integers(1, 13))
                        entry = entries[slot]
                        word = lm.ru_entry_word(entry["start"], entry["length"], entry["streams"], entry["bits"])
                    else:
                        slot, word = int(rng.integers(0, config.num_rus)), 0
                    self.write_between(lm.REG_RU_BASE + 0x40 * target + 4 * slot, word)
                elif event == "retune":
                    addr, values = RETUNE[int(rng.integers(0, len(RETUNE)))]
                    self.write_between(addr, int(rng.choice(values)))
                elif event == "timeout":
                    # The packets already accepted keep the timeout they copied
                    self.data_timeout = int(rng.choice(STALL_TIMEOUTS + (0,)))
                    self.write_between(lm.REG_DATA_TIMEOUT, self.data_timeout)
                elif event == "table":
                    ru_sel = draw_table()
                    tone_count = draw_tones(ru_sel)
                    mask = random_mask(rng, need_chains(ru_sel), config.num_chains)
                    base = random_channels(rng, tone_count, config)
                if tone_count > 1024:
                    symbols = 1
                self.events[event] = self.events.get(event, 0) + 1

                # Keep the noise inside the 8-bit mantissa range of the descriptor
                noise = np.where(noise > 0, np.clip(noise, 2.0 ** -36, 2.0 ** -2), 0.0)

                # Send a malformed descriptor ahead of a recompute packet
                final = sent == packet_count - 1
                if policy == 0 and rng.random() < prof["faults"] / 2:
                    fault = str(rng.choice(prof.get("desc_faults", DESC_FAULTS)))
                    if fault != "desc_streams" or need_chains(ru_sel) > 1:
                        self.send(base * gain, mask, self.tables[ru_sel], ru_sel, tone_count, noise, policy,
                                  nw_code, symbols, fault)
                        self.events[fault] = self.events.get(fault, 0) + 1
                fault = None
                if rng.random() < prof["faults"]:
                    fault = str(rng.choice(CHEST_FAULTS + prof.get("data_faults", DATA_FAULTS)))
                    if final and fault in ("chest_no_last", "chest_short", "data_no_last"):
                        fault = None
                    else:
                        self.events[fault] = self.events.get(fault, 0) + 1
                self.send(base * gain, mask, self.tables[ru_sel], ru_sel, tone_count, noise, policy,
                          nw_code, symbols, fault, final)
                sent += 1
        self.description = (f"Random {config.num_chains}x{config.num_streams} traffic, {prof['text']}, {sent} packets, "
                            f"{len(self.data)} data tones")

    def new_model(self):
        """Return a model with the seed's tag rule and its register writes before the first descriptor."""
        model = lm.Model(self.config)
        if self.profile.get("tag_reuse"):
            model.in_use_depth = 0
        if self.profile.get("tag_leave"):
            model.in_use_depth = 0
            model.in_use_planned = {index for index, _, offset, _ in self.trials if offset == 0}
        for op, addr, value in self.apb:
            if op == "W":
                model.apb_write(addr, value)
        return model

    def keep_packets(self, first, last):
        """Keep descriptors first to last and their beats, for a short case cut from a seed."""
        if self.trials:
            raise SystemExit(f"gen_random: {self.name}: a seed with timed descriptors cannot be cut")
        model = self.new_model()
        packets = []
        for index, desc in enumerate(self.descs):
            packets.append(model.accept(index, desc, []))
            for addr, value in self.late.get(index, []):
                model.apb_write(addr, value)

        def part(beats, tag_lsb, starts, times_out=None):
            kept = []
            origin = []
            for index, beat in model.split_stream(packets, list(range(len(beats))),
                                                  lambda b: (beats[b][0] >> tag_lsb) & 0xF,
                                                  lambda b: beats[b][1], 0, times_out):
                if first <= index <= last and isinstance(beat, int):
                    starts.setdefault(index - first, len(kept))
                    kept.append(beats[beat])
                    origin.append(beat)
            return kept, origin

        chest_starts = {}
        self.chest, _ = part(self.chest, 12, chest_starts)
        self.data, origin = part(self.data, 24, {}, model.stall_closes(self.stalls) if self.stalls else None)
        self.stalls = {position: self.stalls[beat] for position, beat in enumerate(origin) if beat in self.stalls}
        self.first_beats = [chest_starts.get(index, -1) for index in range(last - first + 1)]
        self.descs = self.descs[first:last + 1]
        for index in sorted(self.late):
            if index < first:
                for addr, value in self.late[index]:
                    self.write(addr, value)
        self.late = {index - first: writes for index, writes in self.late.items() if first <= index < last}
        self.meta["generator"] = f"dv/model/gen_random.py {self.name} --cut {first} {last} --out dv/tests/cases"
        self.name = f"{self.name}_packets_{first}_to_{last}"
        self.meta["seed"] = self.name
        self.description += f", cut to packets {first} to {last}"

    def run_model(self):
        model = self.new_model()
        writes = [(after, bound_write(addr), addr, value)
                  for after, pairs in sorted(self.late.items()) for addr, value in pairs]
        return model.run(self.descs, self.chest, self.data, writes=writes, holds=self.stalls)

    def emit(self, root):
        outputs = super().emit(root)

        # Add the writes that wait for a descriptor, and for its first estimate beat when bound
        with open(os.path.join(root, self.name, "apb.txt"), "a") as f:
            for after in sorted(self.late):
                for addr, value in self.late[after]:
                    if bound_write(addr):
                        f.write(f"B {after:04x} {self.first_beats[after]:06x} {addr:03x} {value:08x}\n")
                    else:
                        f.write(f"D {after:04x} {addr:03x} {value:08x}\n")

        # The generator bounds the SINR sink stall and the RU lengths, so no summary beat is dropped
        with open(os.path.join(root, self.name, "counters_exp.txt"), "a") as f:
            f.write(f"{CNT_SINR_DROPPED:03x} {0:08x}\n")
            if self.profile.get("stall"):
                timeouts = outputs.counters.get(lm.CNT_MALFORMED + 4 * lm.MAL_DATA_TIMEOUT, 0)
                f.write(f"{lm.CNT_MALFORMED + 4 * lm.MAL_DATA_TIMEOUT:03x} {timeouts:08x}\n")

        # List every timed descriptor with the last beats of the packet whose tag it repeats
        if self.trials:
            closing = [position for position, (_, last, _) in enumerate(outputs.llr) if last]
            if len(closing) != len(self.descs):
                raise SystemExit(f"gen_random: {self.name}: {len(closing)} closing LLR beats for "
                                 f"{len(self.descs)} packets")
            with open(os.path.join(root, self.name, "tag_leave.txt"), "w") as f:
                f.write("# descriptor, packet whose tag it repeats, offset from that packet's leave cycle, "
                        "sink held, the packet's last LLR, estimate and data beats\n")
                for index, packet, offset, hold in self.trials:
                    record = self.records[packet]
                    if (outputs.llr[closing[packet]][0] >> 16) & 0xF != record["tag"]:
                        raise SystemExit(f"gen_random: {self.name}: packet {packet} closes on another tag")
                    f.write(f"{index} {packet} {offset} {hold} {closing[packet]} {record['chest_last']} "
                            f"{record['data_last']}\n")

        # List every stall with the packet's own timeout and the LLR beat that the timeout closes
        if self.stalls:
            timeouts = outputs.stall_timeouts
            with open(os.path.join(root, self.name, "data_stall.txt"), "w") as f:
                f.write("# data beat, idle cycles after it, the packet's DATA_TIMEOUT, closing LLR beat\n")
                for beat in sorted(self.stalls):
                    f.write(f"{beat} {self.stalls[beat]} {timeouts.get(beat, 0)} {outputs.closes.get(beat, -1)}\n")
        return outputs


def main():
    parser = argparse.ArgumentParser(description="Write random cases with the model's expected outputs")
    parser.add_argument("seeds", nargs="+", help="seed names, random_<profile>_<n>")
    parser.add_argument("--out", default="build/random/cases", help="folder that receives one folder per seed")
    parser.add_argument("--packets", type=int, default=0, help="packets per seed instead of the profile's")
    parser.add_argument("--cut", nargs=2, type=int, metavar=("FIRST", "LAST"),
                        help="keep only packets FIRST to LAST, in a folder named after them")
    args = parser.parse_args()
    for name in args.seeds:
        started = time.time()
        print(f"gen_random: {name}: drawing traffic", flush=True)
        case = RandomCase(name)
        case.build(args.packets or None)
        if args.cut:
            case.keep_packets(*args.cut)
        print(f"gen_random: {name}: {len(case.descs)} packets, {len(case.chest)} estimate beats, "
              f"{len(case.data)} data beats, running the model", flush=True)
        outputs = case.emit(args.out)
        erased = sum(1 for tuser, _, _ in outputs.llr if ((tuser >> 8) & 0xF) > 1)
        events = ", ".join(f"{k} {v}" for k, v in sorted(case.events.items()))
        print(f"gen_random: {name}: {len(outputs.llr)} LLR beats ({erased} erased), {len(outputs.sinr)} SINR "
              f"beats, events {events}, {time.time() - started:.0f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
