"""Named stimulus cases for the front-end unit test."""

import zlib

import numpy as np

import ref_front as ref

TONE_MASK = 0xFFF
NO_ABORT = -1


def make_rng(name):
    return np.random.default_rng(zlib.crc32(name.encode()))


def ru_entry(start, length, streams, bits=4, valid=1):
    return dict(valid=valid, reserved=0, bits_m1=bits - 1, streams_m1=streams - 1,
                length_m1=length - 1, start=start)


def full_ru(tone_count, streams=4):
    return [ru_entry(0, max(tone_count, 1), streams)]


def random_h(rng, scale=8000.0):
    values = np.clip(np.rint(rng.normal(0.0, scale, size=(32, 2))), -32768, 32767).astype(int)
    return [(int(values[e, 0]), int(values[e, 1])) for e in range(32)]


def random_noise(rng):
    return [(int(rng.integers(0, 256)), int(rng.integers(0, 16))) for _ in range(8)]


def default_cfgs(rng=None):
    cfgs = []
    for slot in range(5):
        floor = (1, 15)
        load_floor = 0
        if rng is not None:
            floor = (int(rng.integers(0, 256)), int(rng.integers(0, 16)))
            load_floor = int(rng.integers(0, 1 << 12))
        cfgs.append(dict(noise_floor=floor, load_floor=load_floor))
    return cfgs


class Case:
    """Stimulus of one run: jobs, beats, background jobs and direct Gram tones."""

    def __init__(self, name, description):
        self.name = name
        self.description = description
        self.jobs = []
        self.beats = []
        self.gaps = []
        self.cfgs = default_cfgs()
        self.bg = []
        self.direct = []
        self.direct_gaps = []
        self.desc_pending_until = 0
        self.soft_reset_at = -1
        self.restart_job = 0
        self.full_rate = False

    def add_job(self, role, tag, tone_count, chain_mask, noise_var, ru_table, ctx=0, bank=0):
        self.jobs.append(ref.Job(role, bank, tag, tone_count, chain_mask, noise_var, ru_table, ctx))
        return len(self.jobs) - 1

    def add_beat(self, tag, index, h, last=0, gap=0):
        self.beats.append(ref.Beat(tag, index & TONE_MASK, last, h))
        self.gaps.append(gap)

    def add_tones(self, rng, tag, indices, last_on_final=True, gap_max=0, h_fn=None):
        for position, index in enumerate(indices):
            h = h_fn(position) if h_fn else random_h(rng)
            last = int(last_on_final and position == len(indices) - 1)
            gap = int(rng.integers(0, gap_max + 1)) if gap_max else 0
            self.add_beat(tag, index, h, last, gap)


def case_chain_masks(name="chain_masks_all"):
    rng = make_rng(name)
    case = Case(name, "Every nonzero chain mask with random noise, RUs and roles")
    case.cfgs = default_cfgs(rng)
    for mask in range(1, 256):
        tag = mask % 16
        role = ref.ROLE_COMPUTE
        if mask % 5 == 0:
            role = ref.ROLE_STOREH
        elif mask % 7 == 0:
            role = ref.ROLE_DETECT
        tone_count = int(rng.integers(1, 5))
        rus = []
        start = 0
        while start < tone_count and len(rus) < 3:
            length = int(rng.integers(1, 3))
            if rng.random() < 0.8:
                rus.append(ru_entry(start, length, int(rng.integers(1, 5))))
            start += length
        case.add_job(role, tag, tone_count, mask, random_noise(rng), rus,
                     ctx=int(rng.integers(0, 4)), bank=mask & 1)
        case.add_tones(rng, tag, range(tone_count), gap_max=2)
    return case


def case_masked_fullscale(name="masked_beside_fullscale"):
    rng = make_rng(name)
    case = Case(name, "Masked chain beside a full-scale chain, zero noise variances and floors")
    case.cfgs[1] = dict(noise_floor=(0, 0), load_floor=0)
    case.cfgs[2] = dict(noise_floor=(16, 6), load_floor=1 << 20)

    def full_scale(position):
        h = random_h(rng)
        for s in range(4):
            h[s] = (32767, -32768) if (position + s) % 2 else (-32768, 32767)
            h[4 + s] = (30000, 30000)
        return h

    # Chain 1 masked, chain 0 at full scale
    noise = random_noise(rng)
    noise[2] = (0, 0)
    case.add_job(ref.ROLE_COMPUTE, 1, 6, 0b11111101, noise, full_ru(6), ctx=0)
    case.add_tones(rng, 1, range(6), h_fn=full_scale)

    # Zero variance and zero floor
    case.add_job(ref.ROLE_COMPUTE, 2, 4, 0xFF, [(0, 0)] * 8, full_ru(4), ctx=1)
    case.add_tones(rng, 2, range(4), h_fn=full_scale)

    # Zero variance raised to the floor
    noise = [(200, 3)] * 8
    noise[5] = (0, 0)
    case.add_job(ref.ROLE_STOREH, 3, 4, 0xFF, noise, full_ru(4), ctx=2, bank=1)
    case.add_tones(rng, 3, range(4), h_fn=full_scale)

    # Equal variances in different encodings
    noise = [(2, 0), (8, 1), (32, 2), (128, 3), (2, 0), (8, 1), (32, 2), (128, 3)]
    case.add_job(ref.ROLE_COMPUTE, 4, 3, 0xFF, noise, full_ru(3), ctx=0)
    case.add_tones(rng, 4, range(3))

    # Widest spread of variances
    noise = [(255, 0), (1, 15), (1, 14), (255, 15), (128, 7), (3, 0), (77, 9), (254, 1)]
    case.add_job(ref.ROLE_COMPUTE, 5, 3, 0xFF, noise, full_ru(3), ctx=3)
    case.add_tones(rng, 5, range(3), h_fn=full_scale)

    # Small and all-zero tones
    case.add_job(ref.ROLE_COMPUTE, 6, 4, 0x0F, random_noise(rng), full_ru(4), ctx=0)
    case.add_tones(rng, 6, range(4), h_fn=lambda p: [(p % 2, -(p % 3))] * 32 if p < 3
                   else [(0, 0)] * 32)
    return case


def case_identical_columns(name="identical_columns"):
    rng = make_rng(name)
    case = Case(name, "Two identical columns of H, low noise")

    def twin(position):
        h = random_h(rng)
        for r in range(8):
            h[4 * r + 1] = h[4 * r + 0]
            if position % 2:
                h[4 * r + 3] = h[4 * r + 2]
        return h

    case.add_job(ref.ROLE_COMPUTE, 7, 8, 0xFF, [(1, 12)] * 8, full_ru(8), ctx=0)
    case.add_tones(rng, 7, range(8), h_fn=twin)
    case.add_job(ref.ROLE_STOREH, 8, 4, 0x3C, [(1, 15)] * 8, full_ru(4), ctx=1, bank=0)
    case.add_tones(rng, 8, range(4), h_fn=twin)
    return case


def case_ru_streams(name="ru_streams"):
    rng = make_rng(name)
    case = Case(name, "RUs with 1 to 4 streams and tones without an RU")
    rus = [ru_entry(0, 4, 1), ru_entry(4, 4, 2), ru_entry(8, 4, 3), ru_entry(12, 2, 4),
           ru_entry(16, 4, 2, valid=0), ru_entry(13, 6, 1)]
    for job in range(3):
        tag = 9 + job
        case.add_job(ref.ROLE_COMPUTE, tag, 22, 0xFF, random_noise(rng), rus, ctx=job)
        case.add_tones(rng, tag, range(22), gap_max=1)
    return case


def case_tap_ru_mask(name="tap_ru_mask"):
    rng = make_rng(name)
    case = Case(name, "Nonzero unused stream columns, tones outside every RU, dummy slots")

    def nonzero_h(position):
        h = random_h(rng)
        return [(i if i else 1 + position, q if q else -1 - position) for i, q in h]

    # Tones 3, 7 and 11 outside every RU, one to three streams
    rus = [ru_entry(0, 3, 1), ru_entry(4, 3, 2), ru_entry(8, 3, 3)]
    case.add_job(ref.ROLE_COMPUTE, 1, 12, 0b10110111, random_noise(rng), rus, ctx=1)
    case.add_tones(rng, 1, range(12), gap_max=1, h_fn=nonzero_h)

    # First and last tones outside every RU
    case.add_job(ref.ROLE_STOREH, 2, 6, 0xFF, random_noise(rng), [ru_entry(1, 4, 2)], ctx=2,
                 bank=1)
    case.add_tones(rng, 2, range(6), h_fn=nonzero_h)

    # Only an invalid RU
    case.add_job(ref.ROLE_DETECT, 3, 4, 0xFF, random_noise(rng),
                 [ru_entry(0, 4, 4, valid=0)], ctx=3)
    case.add_tones(rng, 3, range(4), h_fn=nonzero_h)

    # A job with no beats, and a job closed by the next tag, each ending in a dummy slot
    case.add_job(ref.ROLE_COMPUTE, 4, 4, 0xFF, random_noise(rng), full_ru(4, 2), ctx=0)
    case.add_job(ref.ROLE_COMPUTE, 5, 4, 0xFF, random_noise(rng), full_ru(4, 3), ctx=1)
    case.add_tones(rng, 5, range(2), last_on_final=False, h_fn=nonzero_h)

    # Every stream kept
    case.add_job(ref.ROLE_COMPUTE, 6, 3, 0xFF, random_noise(rng), full_ru(3), ctx=2)
    case.add_tones(rng, 6, range(3), h_fn=nonzero_h)
    return case


def case_framing(name="framing_errors"):
    rng = make_rng(name)
    case = Case(name, "Early TLAST, wrong indices, missing TLAST, extra beats, stray tags")
    case.desc_pending_until = 60
    noise = [(100, 4)] * 8
    stray = 15

    def job(tag, count, role=ref.ROLE_COMPUTE, bank=0):
        case.add_job(role, tag, count, 0xFF, noise, full_ru(count), ctx=tag % 4, bank=bank)

    # Held while a descriptor is pending, then dropped
    case.add_beat(stray, 0, random_h(rng))

    job(0, 8)
    case.add_tones(rng, 0, range(5))
    job(1, 4)
    case.add_tones(rng, 1, range(4))
    job(2, 4)
    case.add_tones(rng, 2, [0, 1, 7, 3])
    job(3, 6)
    case.add_tones(rng, 3, [0, 1, 3, 4, 5])
    job(4, 4)
    case.add_tones(rng, 4, [0, 1, 1, 2, 3])
    job(5, 4)
    case.add_tones(rng, 5, [0, 1, 9, 3])
    job(6, 4)
    case.add_tones(rng, 6, range(4), last_on_final=False)
    job(7, 4, role=ref.ROLE_STOREH, bank=1)
    case.add_tones(rng, 7, range(2), last_on_final=False)
    job(8, 3)
    case.add_tones(rng, 8, range(5))
    job(9, 2)
    case.add_tones(rng, 9, range(3), last_on_final=False)
    job(10, 3)
    job(11, 3, role=ref.ROLE_STOREH, bank=1)
    case.add_tones(rng, 11, range(3))
    case.add_beat(stray, 0, random_h(rng), gap=3)
    job(12, 3, role=ref.ROLE_DROP)
    case.add_tones(rng, 12, range(2))
    job(13, 3, role=ref.ROLE_DETECT)
    case.add_tones(rng, 13, range(3))
    job(14, 2)
    case.add_tones(rng, 14, range(2))
    return case


def case_background(name="storeh_background"):
    rng = make_rng(name)
    case = Case(name, "Stored H read back by background builds, one of them aborted")
    masks = 0b10111011
    noise = random_noise(rng)
    rus = [ru_entry(0, 10, 4), ru_entry(10, 10, 2), ru_entry(25, 15, 3)]
    case.add_job(ref.ROLE_STOREH, 1, 40, masks, noise, rus, ctx=1, bank=1)
    case.add_tones(rng, 1, range(40), gap_max=1)
    case.bg.append((0, NO_ABORT, dict(bank=1, tag=1, tone_count=40, interval=3, ru_table=rus)))
    for job in range(3):
        tag = 2 + job
        case.add_job(ref.ROLE_DETECT, tag, 6, masks, noise, rus, ctx=2)
        case.add_tones(rng, tag, range(6), gap_max=3)
    case.add_job(ref.ROLE_STOREH, 5, 20, 0xFF, random_noise(rng), rus, ctx=3, bank=0)
    case.add_tones(rng, 5, range(20))
    case.bg.append((4, 15, dict(bank=0, tag=5, tone_count=20, interval=1, ru_table=rus)))
    case.add_job(ref.ROLE_COMPUTE, 6, 5, 0xFF, random_noise(rng), rus, ctx=0, bank=1)
    case.add_tones(rng, 6, range(5))
    case.add_job(ref.ROLE_STOREH, 7, 6, 0x0F, random_noise(rng), rus, ctx=2, bank=1)
    case.add_tones(rng, 7, range(6))
    case.bg.append((6, 2, dict(bank=1, tag=7, tone_count=6, interval=4, ru_table=rus)))
    case.cfgs[4] = dict(noise_floor=(1, 15), load_floor=1 << 14)
    return case


def case_gram_direct(name="gram_direct"):
    rng = make_rng(name)
    case = Case(name, "Random and extreme Gram inputs, loading saturation, every stream count")
    case.cfgs = default_cfgs(rng)
    case.cfgs[2]["load_floor"] = (1 << 32) - 1
    case.cfgs[3]["load_floor"] = 0
    for index in range(400):
        nstreams = int(rng.integers(0, 5))
        tone_exp = int(rng.integers(-14, 2)) if rng.random() < 0.7 else int(rng.integers(-32, 32))
        s_ref = int(rng.integers(0, 1 << 38)) >> int(rng.integers(0, 38))
        kind = index % 10
        if kind == 0:
            h = [(-32768, -32768)] * 32
        elif kind == 1:
            h = [(0, 0)] * 32
        elif kind == 2:
            h = [(32767, -32768)] * 32
        else:
            h = random_h(rng, scale=float(2 ** int(rng.integers(2, 15))))
        tone = dict(eoj=int(rng.integers(0, 2)), dummy=0, bg=int(rng.integers(0, 2)),
                    ctx=int(rng.integers(0, 5)), bank=int(rng.integers(0, 2)),
                    tag=int(rng.integers(0, 16)), tone=index, nstreams=nstreams,
                    reason=int(rng.integers(0, 10)), tone_exp=tone_exp, s_ref=s_ref, h=h)
        case.direct.append(tone)
        case.direct_gaps.append(int(rng.integers(0, 2)))
    return case


def case_soft_reset(name="soft_reset_midjob"):
    rng = make_rng(name)
    case = Case(name, "Soft reset in the middle of a job, the upstream keeps sending")
    noise = random_noise(rng)
    for tag, count, role in ((1, 10, ref.ROLE_COMPUTE), (2, 8, ref.ROLE_COMPUTE),
                             (3, 5, ref.ROLE_STOREH), (4, 4, ref.ROLE_COMPUTE)):
        case.add_job(role, tag, count, 0xFF, noise, full_ru(count), ctx=tag % 4)
        case.add_tones(rng, tag, range(count))
    case.soft_reset_at = 31
    case.restart_job = 2
    return case


def case_full_rate(name="full_rate_4096"):
    rng = make_rng(name)
    case = Case(name, "One 4,096-tone compute job at one beat per clock")
    case.full_rate = True
    case.add_job(ref.ROLE_COMPUTE, 3, 4096, 0xFF, random_noise(rng), full_ru(4096), ctx=1)
    case.add_tones(rng, 3, range(4096))
    return case


ALL_CASES = [case_chain_masks, case_masked_fullscale, case_identical_columns, case_ru_streams,
             case_tap_ru_mask, case_framing, case_background, case_gram_direct, case_soft_reset,
             case_full_rate]
