"""Integer reference of lgm_ingest and lgm_gram."""

import math
import os
import sys
from dataclasses import dataclass, field

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from arith_back import reason_merge  # noqa: E402
from fixed import rnd  # noqa: E402

MAX_CHAINS = 8
MAX_STREAMS = 4
NUM_PAIRS = 6
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
BG_CTX = 4
DIAG_W = 42
DIAG_MAX = (1 << DIAG_W) - 1
INV_W = 24
COND_W = 16

REASON_OK = 0
REASON_EST_MISSING = 5
REASON_EST_INDEX = 6
REASON_NO_RU = 7

ROLE_COMPUTE = 0
ROLE_DETECT = 1
ROLE_STOREH = 2
ROLE_DROP = 3


# Shared numeric helpers

def noise_lin(noise):
    mantissa, exponent = noise
    return mantissa << (30 - 2 * exponent)


def sig_bits(x):
    """Smallest two's-complement width that holds x."""
    bits = 1
    while not (-(1 << (bits - 1)) <= x < (1 << (bits - 1))):
        bits += 1
    return bits


def normalize_set(values, width):
    """Block-floating rule on W-bit values: return (mantissas, left shift n)."""
    if all(v == 0 for v in values):
        return [0] * len(values), 0
    lo = -(1 << (width - 2))
    hi = (1 << (width - 2)) - 1
    if any(not (lo <= v <= hi) for v in values):
        return [v >> 1 for v in values], -1
    shift = 0
    quarter = 1 << (width - 3)
    while all(-quarter <= v < quarter for v in [x << shift for x in values]):
        shift += 1
    return [v << shift for v in values], shift


# Whitening setup

def scale_tables():
    sqrt_table = [0] * 256
    rsqrt_table = [0] * 256
    for m in range(1, 256):
        value = m << 24
        root = math.isqrt(value)
        if value - root * root > root:
            root += 1
        sqrt_table[m] = root
        limit = 1 << 32
        r = 0
        while (2 * (r + 1) - 1) ** 2 * m <= limit:
            r += 1
        rsqrt_table[m] = r
    return sqrt_table, rsqrt_table


SQ_TABLE, RS_TABLE = scale_tables()


@dataclass
class Setup:
    s_ref: int
    scale: list
    noise_eff: list


def whitening_setup(chain_mask, noise_var, noise_floor, num_chains):
    floor = noise_floor if noise_floor[0] != 0 else (1, 15)
    floor_lin = noise_lin(floor)
    active = [bool((chain_mask >> r) & 1) and r < num_chains for r in range(MAX_CHAINS)]
    eff = []
    for r in range(MAX_CHAINS):
        eff.append(noise_var[r] if noise_lin(noise_var[r]) >= floor_lin else floor)
    ref = None
    for r in range(MAX_CHAINS):
        if active[r] and (ref is None or noise_lin(eff[r]) < noise_lin(eff[ref])):
            ref = r
    if ref is None:
        return Setup(floor_lin, [0] * MAX_CHAINS, [(0, 0)] * MAX_CHAINS)
    s_ref = noise_lin(eff[ref])
    m_ref, e_ref = eff[ref]
    scales = []
    effs = []
    for r in range(MAX_CHAINS):
        if not active[r]:
            scales.append(0)
            effs.append((0, 0))
            continue
        effs.append(eff[r])
        if noise_lin(eff[r]) == s_ref:
            scales.append(32768)
            continue
        shift = 12 + e_ref - eff[r][1]
        value = rnd(SQ_TABLE[m_ref] * RS_TABLE[eff[r][0]], shift)
        scales.append(min(value, 32768))
    return Setup(s_ref, scales, effs)


# Channel-estimate framing

@dataclass
class Job:
    role: int
    bank: int
    tag: int
    tone_count: int
    chain_mask: int
    noise_var: list
    ru_table: list
    ctx: int


@dataclass
class Beat:
    tag: int
    index: int
    last: int
    h: list  # 32 entries of (i, q), entry 4r+s


@dataclass
class Slot:
    role: int
    bank: int
    ctx: int
    tag: int
    tone: int
    tone_count: int
    eoj: int
    dummy: int
    reason: int
    h: list
    setup: Setup
    beat: int = -1
    job: object = None


@dataclass
class FrontOut:
    statuses: list = field(default_factory=list)
    slots: list = field(default_factory=list)
    dropped: int = 0
    malformed: dict = field(default_factory=dict)
    consumed: int = 0
    tag_writes: list = field(default_factory=list)


def mask_raw(h, chain_mask, num_chains, num_streams):
    out = []
    for r in range(MAX_CHAINS):
        for s in range(MAX_STREAMS):
            keep = ((chain_mask >> r) & 1) and r < num_chains and s < num_streams
            out.append(h[MAX_STREAMS * r + s] if keep else (0, 0))
    return out


LATER_WINDOW = 3


def run_framing(jobs, beats, cfgs, num_chains, num_streams, max_tones=4096):
    """Walk the beat list through the tag rule and the framing checks."""
    out = FrontOut()
    for name in ("order", "range", "early", "extra", "nolast"):
        out.malformed[name] = 0
    job_ptr = 0
    state = "idle"
    job = None
    setup = None
    pos = 0
    flags = {}
    eoj_sent = False

    def finish(job_done, closed, watermark, early, dummy_tone, eoj_was_sent):
        status = dict(closed_by_tag=int(closed), early_last=int(early),
                      order_error=int(flags.get("order", False)),
                      range_error=int(flags.get("range", False)),
                      extra_beats=int(flags.get("extra", False)), watermark=watermark)
        out.statuses.append(status)
        if job_done.role != ROLE_DROP:
            out.malformed["order"] += status["order_error"]
            out.malformed["range"] += status["range_error"]
            out.malformed["early"] += status["early_last"]
            out.malformed["extra"] += status["extra_beats"]
            out.malformed["nolast"] += status["closed_by_tag"]
        if not eoj_was_sent:
            out.slots.append(Slot(job_done.role, job_done.bank, job_done.ctx, job_done.tag,
                                  dummy_tone, job_done.tone_count, 1, 1, REASON_OK,
                                  [(0, 0)] * 32, None))

    index = 0
    while index < len(beats):
        beat = beats[index]
        if state == "idle":
            if job_ptr >= len(jobs):
                break
            presented = jobs[job_ptr]
            later = {j.tag for j in jobs[job_ptr + 1:job_ptr + 1 + LATER_WINDOW]}
            if beat.tag == presented.tag:
                job = presented
                job_ptr += 1
                cfg = cfgs[job.ctx]
                setup = whitening_setup(job.chain_mask, job.noise_var, cfg["noise_floor"], num_chains)
                if job.role in (ROLE_COMPUTE, ROLE_STOREH):
                    out.tag_writes.append((job.bank, setup.scale, setup.noise_eff))
                state = "open"
                pos = 0
                flags = {}
                eoj_sent = False
                continue
            if beat.tag in later:
                job_ptr += 1
                flags = {}
                finish(presented, True, 0, False, 0, False)
                continue
            out.dropped += 1
            out.consumed += 1
            index += 1
            continue

        successors = {j.tag for j in jobs[job_ptr:job_ptr + 1 + LATER_WINDOW]}
        tone_limit = min(job.tone_count, max_tones)
        if beat.tag == job.tag:
            out.consumed += 1
            index += 1
            if state == "open" and pos < tone_limit:
                reason = REASON_OK
                if beat.index != (pos & 0xFFF):
                    reason = REASON_EST_INDEX
                    if beat.index < job.tone_count:
                        flags["order"] = True
                    else:
                        flags["range"] = True
                eoj = int(beat.last or pos + 1 == tone_limit)
                out.slots.append(Slot(job.role, job.bank, job.ctx, job.tag, pos, job.tone_count,
                                      eoj, 0, reason,
                                      mask_raw(beat.h, job.chain_mask, num_chains, num_streams),
                                      setup, index - 1, job))
                eoj_sent = eoj_sent or bool(eoj)
                pos += 1
                if beat.last:
                    finish(job, False, pos, pos < tone_limit, pos, True)
                    state = "idle"
                elif pos == tone_limit:
                    state = "extra"
            else:
                flags["extra"] = True
                if beat.last:
                    finish(job, False, pos, False, pos, eoj_sent)
                    state = "idle"
            continue
        if beat.tag in successors:
            finish(job, True, pos, False, pos, eoj_sent)
            state = "idle"
            continue
        out.dropped += 1
        out.consumed += 1
        index += 1
    return out


# Tone processing in ingest

def ru_lookup(ru_table, tone, num_streams, num_rus=16):
    for entry in ru_table[:num_rus]:
        if entry["valid"] and entry["start"] <= tone <= entry["start"] + entry["length_m1"]:
            return min(entry["streams_m1"] + 1, num_streams), True
    return 0, False


def tap_h(slot, ru_table, num_streams, num_rus=16):
    """Masked raw H of a slot as the track tap carries it, zero outside the tone's RU."""
    if slot.dummy:
        return [(0, 0)] * 32
    nstreams, hit = ru_lookup(ru_table, slot.tone & 0xFFF, num_streams, num_rus)
    keep = nstreams if hit else 0
    return [slot.h[e] if e % MAX_STREAMS < keep else (0, 0) for e in range(32)]


def ingest_tone(slot, ru_table, num_streams, num_rus=16):
    """Whiten, mask and normalize one slot: return the Gram input dict."""
    if slot.dummy:
        return dict(eoj=1, dummy=1, bg=0, ctx=slot.ctx, bank=slot.bank, tag=slot.tag,
                    tone=slot.tone, nstreams=0, reason=REASON_OK, tone_exp=0, s_ref=0,
                    h=[(0, 0)] * 32)
    nstreams, hit = ru_lookup(ru_table, slot.tone & 0xFFF, num_streams, num_rus)
    reason = reason_merge(slot.reason, REASON_OK if hit else REASON_NO_RU)
    values = []
    for r in range(MAX_CHAINS):
        for s in range(MAX_STREAMS):
            hi, hq = slot.h[MAX_STREAMS * r + s]
            if hit and s < nstreams:
                scale = slot.setup.scale[r]
                values += [rnd(hi * scale, 15), rnd(hq * scale, 15)]
            else:
                values += [0, 0]
    mantissas, shift = normalize_set(values, 16)
    h = [(mantissas[2 * e], mantissas[2 * e + 1]) for e in range(32)]
    return dict(eoj=slot.eoj, dummy=0, bg=0, ctx=slot.ctx, bank=slot.bank, tag=slot.tag,
                tone=slot.tone & 0xFFF, nstreams=nstreams, reason=reason, tone_exp=-shift,
                s_ref=slot.setup.s_ref, h=h)


def hword_of(tone):
    """Long-delay bank word fields of a tone."""
    return dict(valid=int(not tone["dummy"]), nstreams=tone["nstreams"], reason=tone["reason"],
                tone_exp=tone["tone_exp"], h=tone["h"])


def bg_tone(word, tone, eoj, bank, tag, s_ref):
    if word["valid"]:
        return dict(eoj=eoj, dummy=0, bg=1, ctx=BG_CTX, bank=bank, tag=tag, tone=tone,
                    nstreams=word["nstreams"], reason=word["reason"], tone_exp=word["tone_exp"],
                    s_ref=s_ref, h=word["h"])
    return dict(eoj=eoj, dummy=0, bg=1, ctx=BG_CTX, bank=bank, tag=tag, tone=tone,
                nstreams=word["nstreams"], reason=reason_merge(word["reason"], REASON_EST_MISSING),
                tone_exp=0, s_ref=s_ref, h=[(0, 0)] * 32)


def bg_s_ref(chain_mask, noise_eff, num_chains):
    values = [noise_lin(noise_eff[r]) for r in range(MAX_CHAINS)
              if (chain_mask >> r) & 1 and r < num_chains]
    return min(values) if values else 1


# Gram unit

def block_round(values, width):
    k = max(0, max(sig_bits(v) for v in values) - (width - 1))
    rounded = [rnd(v, k) for v in values]
    mantissas, shift = normalize_set(rounded, width)
    offset = 7 if width == INV_W else 15
    return mantissas, k - shift - offset


def ufloat24(value):
    if value == 0:
        return 0, 0
    lead = value.bit_length() - 1
    if lead <= 23:
        return value << (23 - lead), lead - 30
    mantissa = rnd(value, lead - 23)
    if mantissa == 1 << 24:
        return 1 << 23, lead - 29
    return mantissa, lead - 30


def gram(tone, load_floor, num_chains, num_streams):
    """Return (blocks, q, load saturated, diagonal saturated) for one Gram input."""
    nstreams = tone["nstreams"]
    h = []
    for r in range(MAX_CHAINS):
        for s in range(MAX_STREAMS):
            keep = r < num_chains and s < num_streams and s < nstreams
            h.append(tone["h"][MAX_STREAMS * r + s] if keep else (0, 0))
    load_saturated = False
    diag_saturated = False

    # Loading
    shift = 8 + 2 * tone["tone_exp"]
    s_ref = tone["s_ref"]
    if shift >= 0:
        s_t = rnd(s_ref, shift)
    else:
        s_t = s_ref << -shift
        if s_t > DIAG_MAX:
            s_t = DIAG_MAX
            load_saturated = True
    used = max(s_t, load_floor)

    # Gram sums
    diag = []
    for k in range(MAX_STREAMS):
        diag.append(sum(h[4 * r + k][0] ** 2 + h[4 * r + k][1] ** 2 for r in range(MAX_CHAINS)))
    off = []
    for row, col in PAIRS:
        re = sum(h[4 * r + row][0] * h[4 * r + col][0] + h[4 * r + row][1] * h[4 * r + col][1]
                 for r in range(MAX_CHAINS))
        im = sum(h[4 * r + row][0] * h[4 * r + col][1] - h[4 * r + row][1] * h[4 * r + col][0]
                 for r in range(MAX_CHAINS))
        off.append((re, im))
    diag_p = []
    for k in range(MAX_STREAMS):
        value = diag[k] + used
        if value > DIAG_MAX:
            value = DIAG_MAX
            diag_saturated = True
        diag_p.append(value)
    diag_p0 = list(diag)

    # Unused streams
    if 1 <= nstreams <= 3:
        top_p = max(diag_p[:nstreams])
        top_p0 = max(diag_p0[:nstreams])
        for k in range(nstreams, MAX_STREAMS):
            diag_p[k] = top_p
            diag_p0[k] = top_p0

    a, a_exp = block_round([diag_p[0], diag_p[1], off[0][0], off[0][1]], INV_W)
    b_values = []
    for pair in (1, 2, 3, 4):
        b_values += [off[pair][0], off[pair][1]]
    b, b_exp = block_round(b_values, INV_W)
    d, d_exp = block_round([diag_p[2], diag_p[3], off[5][0], off[5][1]], INV_W)
    p0_values = list(diag_p0)
    for pair in range(NUM_PAIRS):
        p0_values += [off[pair][0], off[pair][1]]
    p0, p0_exp = block_round(p0_values, COND_W)
    blocks = dict(a=(a_exp, a), b=(b_exp, b), d=(d_exp, d), p0=(p0_exp, p0))
    load_mantissa, load_exponent = ufloat24(used)
    q = dict(tone_exp=tone["tone_exp"], load=(load_exponent, load_mantissa), h=h)
    return blocks, q, load_saturated, diag_saturated
