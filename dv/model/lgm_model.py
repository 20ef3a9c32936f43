# Loge-MMSE transaction-level model

from dataclasses import dataclass, field

import arith_back
import arith_front
import arith_inv
import arith_track
import arith_wgen
from arith_back import reason_merge
from fixed import rnd, to_signed

# Reason codes
OK = 0
ILL_COND = 1
FLUSH = 2
DESC_ERROR = 3
DATA_INDEX = 4
EST_MISSING = 5
EST_INDEX = 6
NO_RU = 7
CHAN_CHANGED = 8
INV_INVALID = 9

# Malformed types
MAL_TONE_COUNT = 0
MAL_CHAIN_MASK = 1
MAL_POLICY = 2
MAL_TAG_IN_USE = 3
MAL_RU_TABLE = 4
MAL_CHEST_ORDER = 5
MAL_CHEST_RANGE = 6
MAL_CHEST_EARLY = 7
MAL_CHEST_EXTRA = 8
MAL_CHEST_NO_LAST = 9
MAL_DATA_ORDER = 10
MAL_DATA_EARLY = 11
MAL_DATA_NO_LAST = 12
MAL_DATA_TIMEOUT = 13

# Register map
REG_CTRL = 0x008
REG_PIVOT_LIMIT = 0x020
REG_DET_FLOOR = 0x024
REG_LOAD_FLOOR = 0x028
REG_NOISE_FLOOR = 0x02C
REG_SINR_CLAMP = 0x03C
REG_CORR_THRESH = 0x030
REG_GAIN_WINDOW = 0x034
REG_SNR_WINDOW = 0x038
REG_ILL_DERATE = 0x040
REG_LLR_SCALE = 0x044
REG_LD_INTERVAL = 0x048
REG_DATA_TIMEOUT = 0x04C
REG_RU_BASE = 0x100
CNT_PACKETS = 0x200
CNT_TONES_OUT = 0x204
CNT_ERASURES = 0x208
CNT_MALFORMED = 0x228
CNT_CHEST_DROPPED = 0x260
CNT_DATA_DROPPED = 0x264
CNT_TRIPS = 0x268
CNT_FIFO_STALLS = 0x26C
CNT_ILL_COND = 0x270
CNT_LATE_BUILDS = 0x274
CNT_SINR_DROPPED = 0x278
CNT_BANK_READ_INVALID = 0x27C
CNT_INV_INVALID = 0x280
CNT_SAT = 0x284

# Saturation units
UNIT_INGEST = 0
UNIT_GRAM = 1
UNIT_INV = 2
UNIT_WGEN = 3
UNIT_TRACK = 4
UNIT_EQ = 5
UNIT_DEMAP = 6
SAT_PREPROCESS = (UNIT_GRAM, UNIT_INV, UNIT_WGEN)

REG_RESET = {
    REG_CTRL: 0x00000000,
    REG_PIVOT_LIMIT: 0x0000AC00,
    REG_DET_FLOOR: 0x00002000,
    REG_LOAD_FLOOR: 0x00000400,
    REG_NOISE_FLOOR: 0x00000F01,
    REG_CORR_THRESH: 0x0000E666,
    REG_GAIN_WINDOW: 0x20000800,
    REG_SNR_WINDOW: 0x00002000,
    REG_SINR_CLAMP: 0x0C800200,
    REG_ILL_DERATE: 0x00000040,
    REG_LLR_SCALE: 0x00000100,
    REG_LD_INTERVAL: 0x00000000,
    REG_DATA_TIMEOUT: 0x00002000,
}

# The interface table drops a beat whose estimate index is past the tone
# count, while the front-end arithmetic keeps it as tone p with an index
# error. The model follows the front end, and setting this follows the table.
RANGE_BEAT_DROPPED = False

# A descriptor tag counts as in use when it equals the tag of one of the
# previous IN_USE_DEPTH descriptors, which is exactly the set that can
# still be in flight with four context slots. Whether such a packet has
# already left depends on timing, so the model takes it as in flight, and a
# case repeats a tag within that depth only while the earlier packet surely is.
IN_USE_DEPTH = 3

# A data stall must outlast its packet's timeout by this many cycles, so that the timeout has
# surely expired before the next beat is presented
STALL_MARGIN = 16



@dataclass
class Config:
    num_chains: int = 8
    num_streams: int = 4
    max_tones: int = 4096
    num_rus: int = 16
    wbuf_tones: int = 4096


@dataclass
class Packet:
    index: int
    desc: int
    tag: int
    tone_count: int
    chain_mask: int
    noise: list
    ru_sel: int
    policy: int
    nw_code: int
    cfg: dict
    ru_table: list
    error: object = None
    chest: list = field(default_factory=list)
    chest_closed_by_tag: bool = False
    chest_last: bool = False
    data: list = field(default_factory=list)
    data_closed_by_tag: bool = False
    data_timed_out: bool = False
    timeout_beat: int = -1
    llr_last: int = -1
    words: dict = field(default_factory=dict)
    watermark: int = 0
    whitening: object = None
    chest_flags: set = field(default_factory=set)
    tones: list = field(default_factory=list)
    ru_gen: int = 0
    bind_gen: int = 0
    tap: dict = field(default_factory=dict)
    active: list = field(default_factory=list)
    bank: object = None
    read: object = None
    trip: bool = False
    corr: tuple = (16384, 0)
    derate: int = arith_track.FULL_DERATE
    events: list = field(default_factory=list)


@dataclass
class Bank:
    source: Packet
    words: dict
    watermark: int
    scale: list
    active: list
    noise_eff: list
    clean: bool
    key: tuple
    reference: list
    complete: bool


def decode_ru_entry(word):
    return {
        "start": word & 0xFFF,
        "length_m1": (word >> 12) & 0xFFF,
        "streams_m1": (word >> 24) & 0x3,
        "bits_m1": (word >> 26) & 0xF,
        "valid": (word >> 31) & 1,
    }


def ru_entry_word(start, length, streams, bits):
    return (1 << 31) | ((bits - 1) << 26) | ((streams - 1) << 24) | ((length - 1) << 12) | start


def pack_chest(h):
    word = 0
    for r, row in enumerate(h):
        for s, (re, im) in enumerate(row):
            word |= ((re & 0xFFFF) | ((im & 0xFFFF) << 16)) << (32 * (4 * r + s))
    return word


def unpack_chest(word):
    h = []
    for r in range(8):
        row = []
        for s in range(4):
            lane = (word >> (32 * (4 * r + s))) & 0xFFFFFFFF
            row.append((to_signed(lane, 16), to_signed(lane >> 16, 16)))
        h.append(row)
    return h


def pack_data(y):
    word = 0
    for r, (re, im) in enumerate(y):
        word |= ((re & 0xFFFF) | ((im & 0xFFFF) << 16)) << (32 * r)
    return word


def unpack_data(word):
    return [(to_signed(word >> (32 * r), 16), to_signed(word >> (32 * r + 16), 16)) for r in range(8)]


def data_tuser(tone, symbol, tag, cos, sin):
    return tone | (symbol << 12) | (tag << 24) | ((cos & 0xFFFF) << 28) | ((sin & 0xFFFF) << 44)


def pack_desc(tone_count, chain_mask, noise, ru_sel=0, policy=0, nw_code=0, tag=0):
    word = tone_count | (chain_mask << 13) | (ru_sel << 117) | (policy << 119) | (nw_code << 121) | (tag << 123)
    for r, (mantissa, exponent) in enumerate(noise):
        word |= (mantissa | (exponent << 8)) << (21 + 12 * r)
    return word


@dataclass
class Outputs:
    llr: list = field(default_factory=list)
    sinr: list = field(default_factory=list)
    eq: list = field(default_factory=list)
    counters: dict = field(default_factory=dict)
    closes: dict = field(default_factory=dict)


class Model:
    def __init__(self, config):
        self.config = config
        self.regs = dict(REG_RESET)
        for table in range(4):
            for entry in range(16):
                self.regs[REG_RU_BASE + 0x40 * table + 4 * entry] = 0
        self.counters = {}
        self.uncertain = set()
        self.spread = {}
        self.generation = [0, 0, 0, 0]
        self.gram_events = []
        self.inv_events = []
        self.stall_timeouts = {}

        # Set to zero when the testbench holds every descriptor until its tag's last packet has left
        self.in_use_depth = IN_USE_DEPTH

        # Descriptors that the testbench accepts in the leave cycle of the packet whose tag they repeat
        self.in_use_planned = set()

    # Register access
    def apb_write(self, addr, data):
        if REG_RU_BASE <= addr < REG_RU_BASE + 0x100:
            table = (addr - REG_RU_BASE) // 0x40
            # Count without wrapping, because a bank built under the table never matches again
            self.generation[table] += 1
        if addr in self.regs:
            if addr >= REG_RU_BASE and (addr - REG_RU_BASE) % 0x40 // 4 >= self.config.num_rus:
                return
            self.regs[addr] = data & 0xFFFFFFFF

    def count(self, addr, amount=1):
        self.counters[addr] = self.counters.get(addr, 0) + amount

    # Descriptor intake
    def accept(self, index, desc, previous):
        cfg = self.config
        noise = [((desc >> (21 + 12 * r)) & 0xFF, (desc >> (29 + 12 * r)) & 0xF) for r in range(8)]
        packet = Packet(
            index=index, desc=desc,
            tag=(desc >> 123) & 0xF,
            tone_count=desc & 0x1FFF,
            chain_mask=(desc >> 13) & 0xFF,
            noise=noise,
            ru_sel=(desc >> 117) & 0x3,
            policy=(desc >> 119) & 0x3,
            nw_code=(desc >> 121) & 0x3,
            cfg={
                "pivot_limit": self.regs[REG_PIVOT_LIMIT] & 0xFFFF,
                "det_floor": self.regs[REG_DET_FLOOR] & 0xFFFF,
                "load_floor": self.regs[REG_LOAD_FLOOR],
                "noise_floor": (self.regs[REG_NOISE_FLOOR] & 0xFF, (self.regs[REG_NOISE_FLOOR] >> 8) & 0xF),
                "sinr_min": self.regs[REG_SINR_CLAMP] & 0xFFF,
                "sinr_max": (self.regs[REG_SINR_CLAMP] >> 16) & 0xFFF,
                "ill_derate": self.regs[REG_ILL_DERATE] & 0xFF,
                "llr_scale": self.regs[REG_LLR_SCALE] & 0xFFFF,
                "corr_thresh": self.regs[REG_CORR_THRESH] & 0xFFFF,
                "gain_min": self.regs[REG_GAIN_WINDOW] & 0xFFFF,
                "gain_max": (self.regs[REG_GAIN_WINDOW] >> 16) & 0xFFFF,
                "snr_window": self.regs[REG_SNR_WINDOW] & 0xFFFF,
                "data_timeout": self.regs[REG_DATA_TIMEOUT] & 0xFFFF,
            },
            ru_table=[],
        )
        packet.ru_gen = self.generation[packet.ru_sel]
        packet.bind_gen = packet.ru_gen
        base = REG_RU_BASE + 0x40 * packet.ru_sel
        packet.ru_table = [decode_ru_entry(self.regs[base + 4 * i]) if i < cfg.num_rus else decode_ru_entry(0)
                           for i in range(16)]
        self.count(CNT_PACKETS)

        # Validate in the order of the malformed types
        active = packet.chain_mask & ((1 << cfg.num_chains) - 1)
        if packet.tone_count == 0 or packet.tone_count > cfg.max_tones or packet.tone_count > cfg.wbuf_tones:
            packet.error = MAL_TONE_COUNT
        elif active == 0:
            packet.error = MAL_CHAIN_MASK
        elif packet.policy == 3:
            packet.error = MAL_POLICY
        elif index in self.in_use_planned:
            packet.error = MAL_TAG_IN_USE
        elif self.in_use_depth and packet.tag in [p.tag for p in previous[-self.in_use_depth:]]:
            packet.error = MAL_TAG_IN_USE
        elif not self.ru_table_valid(packet, bin(active).count("1")):
            packet.error = MAL_RU_TABLE
        if packet.error is not None:
            self.count(CNT_MALFORMED + 4 * packet.error)
        return packet

    def ru_table_valid(self, packet, active_chains):
        entries = [e for e in packet.ru_table[:self.config.num_rus] if e["valid"]]
        for entry in entries:
            streams = entry["streams_m1"] + 1
            if streams > active_chains or streams > self.config.num_streams:
                return False
            if entry["start"] + entry["length_m1"] >= packet.tone_count:
                return False
        for i, first in enumerate(entries):
            for second in entries[i + 1:]:
                if not (first["start"] + first["length_m1"] < second["start"]
                        or second["start"] + second["length_m1"] < first["start"]):
                    return False
        return True

    # Stream partition by packet tag
    def split_stream(self, packets, beats, tag_of, last_of, dropped_counter, times_out=None):
        """times_out(packet, position) is true when the data timeout closes the packet after the beat
        at that position of the stream."""
        open_index = 0
        ended_tag = None
        for position, beat in enumerate(beats):
            tag = tag_of(beat)
            if open_index >= len(packets):
                self.count(dropped_counter)
                continue

            # Drop the beats that follow a timeout with the closed packet's tag. The packet with the
            # same tag that the model sees later has not been accepted yet, because a case reuses a
            # tag only after more packets than can be in flight.
            if tag == ended_tag:
                self.count(dropped_counter)
                continue
            ended_tag = None
            target = None
            if tag == packets[open_index].tag:
                target = open_index
            else:
                for later in range(open_index + 1, len(packets)):
                    if packets[later].tag == tag:
                        target = later
                        break
            if target is None:
                self.count(dropped_counter)
                continue
            for closed in range(open_index, target):
                yield closed, None
            open_index = target
            yield open_index, beat
            if last_of(beat):
                yield open_index, "last"
                open_index += 1
            elif times_out is not None and times_out(packets[open_index], position):
                yield open_index, ("timeout", position)
                ended_tag = tag
                open_index += 1

    # Channel estimates and preprocessing
    def ingest(self, packets, chest_beats):
        for index, beat in self.split_stream(packets, chest_beats, lambda b: (b[0] >> 12) & 0xF,
                                             lambda b: b[1], CNT_CHEST_DROPPED):
            packet = packets[index]
            if beat is None:
                if not packet.chest_last and not packet.chest_closed_by_tag:
                    packet.chest_closed_by_tag = True
            elif beat == "last":
                packet.chest_last = True
            else:
                packet.chest.append(beat)
        for packet in packets:
            self.frame_estimates(packet)
            if packet.error is None:
                self.preprocess(packet)

    def frame_estimates(self, packet):
        if packet.error is not None:
            return
        flags = packet.chest_flags
        tones = []
        count = packet.tone_count
        for tuser, tlast, tdata in packet.chest:
            position = len(tones)
            index = tuser & 0xFFF
            if position >= count:
                flags.add(MAL_CHEST_EXTRA)
                continue
            if index >= count:
                flags.add(MAL_CHEST_RANGE)
                if RANGE_BEAT_DROPPED:
                    continue
                tones.append((tdata, EST_INDEX))
            elif index != position:
                flags.add(MAL_CHEST_ORDER)
                tones.append((tdata, EST_INDEX))
            else:
                tones.append((tdata, OK))
            if tlast and len(tones) < count:
                flags.add(MAL_CHEST_EARLY)
        if packet.chest_closed_by_tag:
            flags.add(MAL_CHEST_NO_LAST)
        packet.watermark = len(tones)
        packet.tones = tones
        for flag in flags:
            self.count(CNT_MALFORMED + 4 * flag)

    def preprocess(self, packet):
        cfg = self.config
        active = [bool((packet.chain_mask >> r) & 1) and r < cfg.num_chains for r in range(8)]
        packet.active = active
        white = arith_front.whitening(packet.noise, active, packet.cfg["noise_floor"])
        packet.whitening = white
        packet.ill_cond_tones = 0
        packet.inv_invalid_tones = 0
        packet.events = []
        for tone, (tdata, reason) in enumerate(packet.tones):
            h = unpack_chest(tdata)
            h = [[h[r][s] if active[r] and s < cfg.num_streams else (0, 0) for s in range(4)] for r in range(8)]
            h_white = [[(rnd(re * white.scale[r], 15), rnd(im * white.scale[r], 15)) for re, im in h[r]]
                       for r in range(8)]
            ru, entry = arith_front.ru_lookup(packet.ru_table, tone, cfg.num_rus)
            if entry is None:
                nstreams = 0
                reason = reason_merge(reason, NO_RU)
            else:
                nstreams = min(entry["streams_m1"] + 1, cfg.num_streams)

            # Tap the detector with the streams outside the tone's RU zeroed
            packet.tap[tone] = [[row[s] if s < nstreams else (0, 0) for s in range(4)] for row in h]

            hn, tone_exp = arith_front.normalize_tone(h_white, nstreams)
            gram_hits = []
            blocks, s_used = arith_front.gram_tone(hn, tone_exp, nstreams, white.s_ref,
                                                   packet.cfg["load_floor"], gram_hits)
            inv = arith_inv.inv4(blocks, nstreams, packet.cfg["det_floor"], packet.cfg["pivot_limit"])
            if inv.invalid:
                reason = reason_merge(reason, INV_INVALID)
                packet.inv_invalid_tones += 1
            if inv.ill_cond:
                packet.ill_cond_tones += 1
            word = arith_wgen.weights(inv, hn, tone_exp, s_used, nstreams, cfg.num_chains,
                                      packet.cfg["sinr_min"], packet.cfg["sinr_max"])
            word.reason = reason
            packet.words[tone] = word

            # Keep the events of the inversion for the counters
            packet.events.append({
                "gram": ("gram_load" in gram_hits, "gram_diag" in gram_hits),
                "inv": inv.sat_causes,
                "wgen": word.saturated,
                "ill": inv.ill_cond,
                "invalid": inv.invalid,
            })

    # Data tones and output
    def stall_closes(self, holds):
        """Return the test of split_stream for the data stalls, {beat position: idle cycles}."""
        def times_out(packet, position):
            if position not in holds:
                return False
            self.stall_timeouts[position] = packet.cfg["data_timeout"]
            if packet.cfg["data_timeout"] == 0:
                return False
            if holds[position] < packet.cfg["data_timeout"] + STALL_MARGIN:
                raise ValueError(f"data stall of {holds[position]} cycles after beat {position} is too close "
                                 f"to the packet's timeout of {packet.cfg['data_timeout']}")
            return True
        return times_out

    def equalize(self, packets, data_beats, holds=None):
        outputs = Outputs()
        times_out = self.stall_closes(holds) if holds else None
        for index, beat in self.split_stream(packets, data_beats, lambda b: (b[0] >> 24) & 0xF,
                                             lambda b: b[1], CNT_DATA_DROPPED, times_out):
            packet = packets[index]
            if beat is None:
                packet.data_closed_by_tag = True
            elif isinstance(beat, tuple) and beat[0] == "timeout":
                packet.data_timed_out = True
                packet.timeout_beat = beat[1]
            elif beat != "last":
                packet.data.append(beat)
        for packet in packets:
            self.drain(packet, outputs)
            if packet.data_timed_out:
                outputs.closes[packet.timeout_beat] = packet.llr_last
        return outputs

    def drain(self, packet, outputs):
        cfg = self.config
        count = max(packet.tone_count, 1)
        summary = arith_back.SinrSummary()
        last_ru_tone = {}
        for ru, entry in enumerate(packet.ru_table[:cfg.num_rus]):
            if entry["valid"]:
                last_ru_tone[ru] = entry["start"] + entry["length_m1"]
        top_ru = max(last_ru_tone, key=lambda ru: last_ru_tone[ru]) if last_ru_tone else None

        total = len(packet.data)
        # A packet closed before its first data beat counts too, because its TLAST never came
        if packet.data_closed_by_tag and packet.error is None:
            self.count(CNT_MALFORMED + 4 * MAL_DATA_NO_LAST)

        # The specification does not say whether a timeout also counts as a missing TLAST, or as an
        # early one when the packet stops inside a symbol, so either count is taken
        if packet.data_timed_out and packet.error is None:
            self.count(CNT_MALFORMED + 4 * MAL_DATA_TIMEOUT)
            self.widen(CNT_MALFORMED + 4 * MAL_DATA_NO_LAST, 1)
            if total % count != 0:
                self.widen(CNT_MALFORMED + 4 * MAL_DATA_EARLY, 1)
        for position, (tuser, tlast, tdata) in enumerate(packet.data):
            last = position == total - 1
            if packet.error is not None:
                # Erase with the beat's own index, which nothing checks
                symbol, tone = (tuser >> 12) & 0xFFF, tuser & 0xFFF
                reason = DESC_ERROR
            else:
                symbol, tone = divmod(position, count)
                reason = OK
                if (tuser & 0xFFF) != tone or ((tuser >> 12) & 0xFFF) != symbol:
                    reason = DATA_INDEX
                    self.count(CNT_MALFORMED + 4 * MAL_DATA_ORDER)
                if tlast and tone != count - 1:
                    self.count(CNT_MALFORMED + 4 * MAL_DATA_EARLY)

            # RU of the expected tone
            ru, entry = arith_front.ru_lookup(packet.ru_table, tone, cfg.num_rus)
            nstreams = min(entry["streams_m1"] + 1, cfg.num_streams) if entry else 0
            bits = entry["bits_m1"] + 1 if entry else 0

            x_hat = [(0, 0)] * 4
            sinr = [0] * 4
            if packet.error is None:
                bank = packet.read
                if packet.trip:
                    reason = reason_merge(reason, CHAN_CHANGED)

                # A tone past the packet's own estimates is missing and reads no word, like an index error
                if tone >= packet.watermark:
                    reason = reason_merge(reason, EST_MISSING)
                if reason not in (DATA_INDEX, EST_MISSING):
                    word = bank.words.get(tone)
                    if word is None or tone >= bank.watermark:
                        self.count(CNT_BANK_READ_INVALID)
                        reason = reason_merge(reason, EST_MISSING)
                        w, exponent, gain, word_sinr = [[(0, 0)] * 8 for _ in range(4)], 0, [0] * 4, [0] * 4
                    else:
                        reason = reason_merge(reason, word.reason)
                        if word.ill_cond:
                            reason = reason_merge(reason, ILL_COND)
                        w, exponent, gain, word_sinr = word.w, word.exponent, word.gain, word.sinr

                    # Equalize erased tones too, because their saturations count
                    cos = to_signed(tuser >> 28, 16)
                    sin = to_signed(tuser >> 44, 16)
                    eq_hits = []
                    x_hat = arith_back.equalize(unpack_data(tdata), (cos, sin), packet.corr,
                                                bank.scale, bank.active, w, exponent, gain, eq_hits)
                    if eq_hits:
                        self.count(CNT_SAT + 4 * UNIT_EQ)
                    sinr = list(word_sinr)
                for k in range(nstreams, 4):
                    x_hat[k] = (0, 0)
                    sinr[k] = 0
            if arith_back.reason_is_erasure(reason):
                x_hat = [(0, 0)] * 4
                sinr = [0] * 4

            # Derate the SINR of a reuse packet with its correction
            sinr = [arith_back.derate_sinr(code, packet.derate) for code in sinr]

            lanes = arith_back.demap(x_hat, sinr, reason, nstreams, bits,
                                     packet.cfg["ill_derate"], packet.cfg["llr_scale"])
            tdata_out = 0
            for k in range(4):
                for b in range(12):
                    tdata_out |= (lanes[k][b] & 0xFF) << (96 * k + 8 * b)
            if reason == DESC_ERROR or nstreams == 0:
                ru_field, mask, bits_field = 0, 0, 0
            else:
                ru_field, mask, bits_field = ru, (1 << nstreams) - 1, bits
            tuser_out = (ru_field | (mask << 4) | (reason << 8) | (bits_field << 12) | (packet.tag << 16)
                         | (symbol << 20) | (tone << 32))
            outputs.llr.append((tuser_out, int(last), tdata_out))
            if last:
                packet.llr_last = len(outputs.llr) - 1
            outputs.eq.append((packet.tag, symbol, tone, reason, x_hat, sinr))
            self.count(CNT_TONES_OUT)
            if arith_back.reason_is_erasure(reason):
                self.count(CNT_ERASURES + 4 * (reason - 2))

            # SINR summary on symbol 0
            first = symbol == 0
            ru_last = entry is not None and tone == last_ru_tone.get(ru)
            summary.add(sinr, reason, first)
            if first and ru_last and reason != DESC_ERROR:
                demap_hits = []
                means = summary.means(demap_hits)
                if demap_hits:
                    self.count(CNT_SAT + 4 * UNIT_DEMAP)
                beat = packet.tag | (ru << 4)
                for k in range(4):
                    beat |= means[k] << (8 + 12 * k)
                outputs.sinr.append((int(ru == top_ru), beat))
            if ru_last or last:
                summary.reset()

    # Weight policy
    def own_bank(self, packet):
        white = packet.whitening
        key = (packet.tone_count, packet.chain_mask, packet.ru_sel, packet.ru_gen)
        # A job closed by the next tag after its last sample is still complete
        taken, complete = arith_track.collect(range(packet.watermark), packet.tone_count, False)
        reference = [packet.tap[tone] for tone in taken]
        return Bank(packet, packet.words, packet.watermark, white.scale, packet.active, white.eff,
                    not packet.chest_flags, key, reference, complete)

    def count_inverted(self, packet):
        self.count(CNT_ILL_COND, packet.ill_cond_tones)
        self.count(CNT_INV_INVALID, packet.inv_invalid_tones)
        for event in packet.events:
            if any(event["gram"]):
                self.gram_events.append(event["gram"])
            if event["inv"]:
                self.inv_events.append(event["inv"])
            if event["wgen"]:
                self.count(CNT_SAT + 4 * UNIT_WGEN)

    def widen(self, addr, amount):
        self.spread[addr] = self.spread.get(addr, 0) + amount

    def abort_build(self, builder):
        # An aborted build inverts a prefix of its tones whose length depends on timing, so each
        # counter of one step per tone may take anything up to the steps of the whole build
        events = builder.events
        self.widen(CNT_ILL_COND, sum(1 for e in events if e["ill"]))
        self.widen(CNT_INV_INVALID, sum(1 for e in events if e["invalid"]))
        self.widen(CNT_SAT + 4 * UNIT_INV, sum(1 for e in events if e["inv"]))
        self.widen(CNT_SAT + 4 * UNIT_WGEN, sum(1 for e in events if e["wgen"]))
        if any(any(e["gram"]) for e in events):
            self.uncertain.add(CNT_SAT + 4 * UNIT_GRAM)

    def bind(self, packets):
        window = None
        for packet in packets:
            # Leave the window alone for a descriptor error, which binds no bank
            if packet.error is not None:
                continue
            packet.bank = self.own_bank(packet)
            # Match the live bank against the table as it stands when the packet binds
            key = packet.bank.key[:3] + (packet.bind_gen,)
            reuse = (window is not None and packet.policy != 0 and window["policy"] == packet.policy
                     and window["nw"] == packet.nw_code and window["bank"].key == key and window["bank"].clean)
            if not reuse:
                # Compute now, and open a window from a clean bank
                for key in ("builder", "pending"):
                    if window is not None and key in window:
                        self.abort_build(window[key])
                self.count_inverted(packet)
                packet.read = packet.bank
                window = None
                if packet.policy != 0 and packet.bank.clean:
                    window = {"policy": packet.policy, "nw": packet.nw_code, "bank": packet.bank, "used": 0}
                continue

            # Reuse the live bank behind the detector, which waits for a build still running
            window["used"] += 1
            if "pending" in window:
                self.count_inverted(window.pop("pending"))
            position = window["used"]
            length = 2 << packet.nw_code
            live = window["bank"]
            verdict = arith_track.detect(live.reference, packet.bank.reference, live.noise_eff,
                                         packet.whitening.eff, live.active, packet.cfg,
                                         packet.bank.complete and live.complete)
            packet.read = live
            packet.trip = verdict.trip
            packet.corr = verdict.corr
            packet.derate = verdict.derate
            if verdict.saturated and not verdict.trip:
                self.count(CNT_SAT + 4 * UNIT_TRACK)
            if packet.policy == 1 and position == length:
                self.count_inverted(packet)
            if packet.policy == 2 and position == 2:
                # A store from estimates with a framing error gets no background build
                window["next"] = packet.bank
                if packet.bank.clean:
                    window["builder"] = packet
            if verdict.trip:
                # Use the full bank computed by window packet Nw instead of erasing
                self.count(CNT_TRIPS)
                if "builder" in window:
                    self.abort_build(window["builder"])
                if packet.policy == 1 and position == length:
                    packet.read = packet.bank
                    packet.trip = False
                    packet.corr = (16384, 0)
                    packet.derate = arith_track.FULL_DERATE
                window = None
                continue
            if position == length:
                # Hand over to the bank built inside the window. A long-delay build may still run,
                # and a packet that ends the next window before binding to it discards the build
                builder = window.get("builder")
                following = packet.bank if packet.policy == 1 else window.get("next")
                if following is not None and following.clean:
                    window = {"policy": packet.policy, "nw": packet.nw_code, "bank": following, "used": 0}
                    if builder is not None:
                        window["pending"] = builder
                else:
                    window = None
                    if builder is not None:
                        self.abort_build(builder)
        for key in ("builder", "pending"):
            if window is not None and key in window:
                # A build still running when traffic ends runs to its end, and the testbench waits for it
                self.count_inverted(window[key])

    def settle_saturations(self):
        # Ingest never saturates
        self.counters.setdefault(CNT_SAT + 4 * UNIT_INGEST, 0)

        # A loading pulse of one tone can fall in the cycle of another tone's diagonal pulse
        loads = sum(1 for load, _ in self.gram_events if load)
        if loads and len(self.gram_events) > 1:
            self.uncertain.add(CNT_SAT + 4 * UNIT_GRAM)
        else:
            self.count(CNT_SAT + 4 * UNIT_GRAM, sum(load + diag for load, diag in self.gram_events))

        # One inversion pulse per tone with any cause
        self.count(CNT_SAT + 4 * UNIT_INV, len(self.inv_events))
        self.counters.setdefault(CNT_BANK_READ_INVALID, 0)
        self.counters.setdefault(CNT_SAT + 4 * UNIT_EQ, 0)

    def run(self, descs, chest_beats, data_beats, writes=(), writes_after=None, holds=None):
        """writes: (index, bound, addr, value) applied once descriptor index is accepted, and
        after that packet's first estimate beat when bound is set. writes_after: {index: [(addr,
        value)]} applied once descriptor index is accepted. holds: {data beat: idle cycles} after
        which the data stream stalls."""
        writes = list(writes)
        for index, pairs in (writes_after or {}).items():
            writes += [(index, False, addr, value) for addr, value in pairs]
        packets = []
        for index, desc in enumerate(descs):
            packet = self.accept(index, desc, packets)
            for after, bound, addr, value in writes:
                if after == index and not bound:
                    self.apb_write(addr, value)
            packet.bind_gen = self.generation[packet.ru_sel]
            for after, bound, addr, value in writes:
                if after == index and bound:
                    self.apb_write(addr, value)
            packets.append(packet)
        self.ingest(packets, chest_beats)
        self.bind(packets)
        outputs = self.equalize(packets, data_beats, holds)
        self.settle_saturations()
        outputs.counters = dict(self.counters)
        outputs.stall_timeouts = dict(self.stall_timeouts)
        outputs.uncertain = set(self.uncertain)
        outputs.spread = {addr: amount for addr, amount in self.spread.items() if amount}
        self.packets = packets
        return outputs
