#!/usr/bin/env python3
"""Build and run the front-end unit test, then check every output against ref_front."""

import argparse
import os
import subprocess
import sys
from pathlib import Path

import cases_front
import ref_front as ref

ROOT = Path(__file__).resolve().parents[3]
WRITE_LATENCY = 6
SETUP_LATENCY = 8
TAP_LATENCY = 2
TONE_LATENCY = 5
GRAM_LATENCY = 16
GRAM_Q_LATENCY = 6
BG_FIRST_READ = 5
BUILD_FAILED = 3

# Top parameters of each build and the cases it runs
CONFIGS = {
    "full": dict(num_chains=8, num_streams=4, max_tones=4096, num_rus=16, cases=None),
    "e2e": dict(num_chains=2, num_streams=2, max_tones=4096, num_rus=1,
                cases=["chain_masks_all", "framing_errors", "ru_streams", "tap_ru_mask",
                       "gram_direct"]),
    "small": dict(num_chains=2, num_streams=2, max_tones=16, num_rus=2,
                  cases=["chain_masks_all", "framing_errors", "ru_streams", "tap_ru_mask",
                         "storeh_background", "gram_direct"]),
}
FILE_LIST = "dv/unit/front/front.f"
TESTBENCH = "dv/unit/front/tb_front.sv"
CHECKERS = ["dv/checkers/lgm_ingest_checker.sv", "dv/checkers/lgm_gram_checker.sv"]

# Packed layouts, most significant field first
HDR = [("eoj", 1), ("dummy", 1), ("bg", 1), ("ctx", 3), ("bank", 1), ("tag", 4), ("tone", 12),
       ("nstreams", 3), ("reason", 4)]
HDR_W = 30
H_W = 1024
STATUS = [("closed_by_tag", 1), ("early_last", 1), ("order_error", 1), ("range_error", 1),
          ("extra_beats", 1), ("watermark", 13)]


# Bit packing

def pack(fields):
    value = 0
    for width, item in fields:
        value = (value << width) | (item & ((1 << width) - 1))
    return value


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


class Reader:
    """Take fields from the most significant end of a packed value."""

    def __init__(self, value, width):
        self.value = value
        self.left = width

    def take(self, width, is_signed=False):
        self.left -= width
        item = (self.value >> self.left) & ((1 << width) - 1)
        return signed(item, width) if is_signed else item


def pack_noise(noise):
    return [(12, (e << 8) | m) for m, e in reversed(noise)]


def pack_ru_table(table):
    entries = list(table) + [None] * (16 - len(table))
    fields = []
    for entry in reversed(entries):
        if entry is None:
            fields.append((32, 0))
        else:
            fields.append((32, pack([(1, entry["valid"]), (1, entry["reserved"]),
                                     (4, entry["bits_m1"]), (2, entry["streams_m1"]),
                                     (12, entry["length_m1"]), (12, entry["start"])])))
    return fields


def pack_h(h):
    return [(32, ((q & 0xFFFF) << 16) | (i & 0xFFFF)) for i, q in reversed(h)]


def pack_job(job):
    fields = [(2, job.role), (1, job.bank), (4, job.tag), (13, job.tone_count), (8, job.chain_mask)]
    fields += pack_noise(job.noise_var) + pack_ru_table(job.ru_table) + [(3, job.ctx)]
    return pack(fields)


def pack_cfg(cfg):
    floor_m, floor_e = cfg["noise_floor"]
    fields = [(16, 0x2000), (16, 0), (32, cfg["load_floor"]), (12, (floor_e << 8) | floor_m),
              (16, 0), (16, 0), (16, 0), (16, 0), (12, 0), (12, 0), (8, 0), (16, 0), (8, 0), (16, 0)]
    return pack(fields)


def pack_bg(bg):
    return pack([(1, bg["bank"]), (4, bg["tag"]), (13, bg["tone_count"]), (8, bg["interval"])])


def pack_gram_in(tone):
    fields = [(1, tone["eoj"]), (1, tone["dummy"]), (1, tone["bg"]), (3, tone["ctx"]),
              (1, tone["bank"]), (4, tone["tag"]), (12, tone["tone"]), (3, tone["nstreams"]),
              (4, tone["reason"]), (6, tone["tone_exp"]), (38, tone["s_ref"])]
    return pack(fields + pack_h(tone["h"]))


# Decoding of the dumps

def read_hdr(reader):
    return {name: reader.take(width) for name, width in HDR}


def read_h(reader):
    entries = []
    for _ in range(32):
        word = reader.take(32)
        entries.append((signed(word & 0xFFFF, 16), signed(word >> 16, 16)))
    return list(reversed(entries))


def decode_gram_in(value):
    reader = Reader(value, HDR_W + 6 + 38 + H_W)
    tone = read_hdr(reader)
    tone["tone_exp"] = reader.take(6, True)
    tone["s_ref"] = reader.take(38)
    tone["h"] = read_h(reader)
    return tone


def decode_tap(value):
    reader = Reader(value, 1 + 1 + 2 + 1 + 3 + 4 + 12 + 13 + 96 + H_W)
    tap = {}
    for name, width in [("eoj", 1), ("dummy", 1), ("role", 2), ("bank", 1), ("ctx", 3),
                        ("tag", 4), ("tone", 12), ("tone_count", 13)]:
        tap[name] = reader.take(width)
    noise = []
    for _ in range(8):
        word = reader.take(12)
        noise.append((word & 0xFF, word >> 8))
    tap["noise_eff"] = list(reversed(noise))
    tap["h"] = read_h(reader)
    return tap


def decode_complex(reader, width):
    q = reader.take(width, True)
    i = reader.take(width, True)
    return i, q


def decode_inv(value):
    reader = Reader(value, HDR_W + 104 + 200 + 104 + 264)
    blocks = {"hdr": read_hdr(reader)}
    for name in ("a", "b", "d"):
        exponent = reader.take(8, True)
        if name == "b":
            entries = [decode_complex(reader, 24) for _ in range(4)]
            entries.reverse()
            mantissas = [part for entry in entries for part in entry]
        else:
            d11 = reader.take(24, True)
            d22 = reader.take(24, True)
            off_i, off_q = decode_complex(reader, 24)
            mantissas = [d11, d22, off_i, off_q]
        blocks[name] = (exponent, mantissas)
    exponent = reader.take(8, True)
    diagonals = [reader.take(16, True) for _ in range(4)]
    off = [reader.take(16, True) for _ in range(12)]
    blocks["p0"] = (exponent, diagonals + list(reversed(off)))
    return blocks


def decode_q(value):
    reader = Reader(value, HDR_W + 6 + 32 + H_W)
    q = {"hdr": read_hdr(reader)}
    q["tone_exp"] = reader.take(6, True)
    exponent = reader.take(8, True)
    mantissa = reader.take(24)
    q["load"] = (exponent, mantissa)
    q["h"] = read_h(reader)
    return q


def decode_hword(value):
    reader = Reader(value, 1024)
    reader.take(50)
    word = {"nstreams": reader.take(3), "reason": reader.take(4), "valid": reader.take(1),
            "tone_exp": reader.take(6, True)}
    elements = [reader.take(15, True) for _ in range(64)]
    elements.reverse()
    word["h"] = [(elements[2 * e], elements[2 * e + 1]) for e in range(32)]
    return word


def decode_status(value):
    reader = Reader(value, 18)
    return {name: reader.take(width) for name, width in STATUS}


def read_all_records(path):
    records = []
    if path.exists():
        for line in path.read_text().split("\n"):
            if line.strip():
                records.append(line.split())
    return records


# Case files

def write_case(case, folder):
    folder.mkdir(parents=True, exist_ok=True)
    for stale in folder.glob("out_*.txt"):
        stale.unlink()
    (folder / "meta.txt").write_text(
        f"{case.desc_pending_until} {case.soft_reset_at} {case.restart_job}\n")
    (folder / "cfg.hex").write_text("".join(f"{pack_cfg(cfg):x}\n" for cfg in case.cfgs))
    lines = []
    for beat, gap in zip(case.beats, case.gaps):
        user = (beat.tag << 12) | beat.index
        lines.append(f"{gap} {user:x} {beat.last} {pack(pack_h(beat.h)):x}\n")
    (folder / "beats.hex").write_text("".join(lines))
    (folder / "jobs.hex").write_text("".join(f"{pack_job(job):x}\n" for job in case.jobs))
    (folder / "bg.hex").write_text("".join(f"{after} {abort} {pack_bg(bg):x}\n"
                                           for after, abort, bg in case.bg))
    direct = folder / "direct.hex"
    if case.direct:
        direct.write_text("".join(f"{gap} {pack_gram_in(tone):x}\n"
                                  for tone, gap in zip(case.direct, case.direct_gaps)))
    elif direct.exists():
        direct.unlink()


# Checking

class Checker:
    def __init__(self, name):
        self.name = name
        self.errors = []
        self.checks = 0

    def expect(self, condition, message):
        self.checks += 1
        if not condition and len(self.errors) < 2000:
            self.errors.append(message)

    def equal(self, seen, expected, message):
        self.expect(seen == expected, f"{message}: expected {expected}, seen {seen}")


def check_case(case, folder, check, cfg):
    chains = cfg["num_chains"]
    streams = cfg["num_streams"]
    events = {line[0]: int(line[1]) for line in read_all_records(folder / "out_events.txt")}
    check.expect(bool(events), "no event summary, the simulation did not finish")
    if not events:
        return

    check.equal(events.get("ready_in_hard_reset"), 0, "estimate TREADY high while rst_ni is low")

    # Restart the reference after a soft reset
    start_cycle = -1
    beat_offset = 0
    jobs = case.jobs
    if case.soft_reset_at >= 0:
        start_cycle = case.soft_reset_at
        beat_offset = events.get("reset_beat", 0)
        jobs = case.jobs[case.restart_job:]
        check.equal(events.get("ready_in_reset"), 0, "TREADY or job ready high during soft reset")
    out = ref.run_framing(jobs, case.beats[beat_offset:], case.cfgs, chains, streams,
                          cfg["max_tones"])

    def read_records(path):
        return [r for r in read_all_records(path) if int(r[0]) > start_cycle]

    # Stimulus use
    check.equal(events.get("beats_left"), len(case.beats) - beat_offset - out.consumed,
                "beats left unconsumed")
    check.expect(events.get("cycles", 0) < 400000, "cycle limit reached")

    # Framing status
    dones = read_records(folder / "out_done.txt")
    check.equal(len(dones), len(out.statuses), "number of done pulses")
    for number, (record, expected) in enumerate(zip(dones, out.statuses)):
        check.equal(decode_status(int(record[1], 16)), expected, f"status of job {number}")

    # Events
    check.equal(events.get("dropped"), out.dropped, "dropped beats")
    for key, code in (("order", 5), ("range", 6), ("early", 7), ("extra", 8), ("nolast", 9)):
        check.equal(events.get(f"malformed{code}"), out.malformed[key], f"malformed {key} count")
    check.equal(events.get("ingest_sat"), 0, "ingest saturation")

    # Tag writes
    tags = read_records(folder / "out_tag.txt")
    check.equal(len(tags), len(out.tag_writes), "number of tag writes")
    for record, (bank, scales, noise) in zip(tags, out.tag_writes):
        scale_value = int(record[2], 16)
        seen_scales = [(scale_value >> (16 * r)) & 0xFFFF for r in range(8)]
        noise_value = int(record[3], 16)
        seen_noise = [((noise_value >> (12 * r)) & 0xFF, (noise_value >> (12 * r + 8)) & 0xF)
                      for r in range(8)]
        check.equal(int(record[1]), bank, "tag write bank")
        check.equal(seen_scales, scales, "whitening scales")
        check.equal(seen_noise, noise, "effective noise variances")

    # Track tap
    accepts = {int(r[1]) - beat_offset: int(r[0]) for r in read_records(folder / "out_accept.txt")}
    taps = read_records(folder / "out_tap.txt")
    expected_taps = [slot for slot in out.slots if slot.role != ref.ROLE_DROP]
    check.equal(len(taps), len(expected_taps), "number of tap slots")
    for record, slot in zip(taps, expected_taps):
        tap = decode_tap(int(record[1], 16))
        ru_table = slot.job.ru_table if slot.job else []
        want = dict(eoj=slot.eoj, dummy=slot.dummy, role=slot.role, bank=slot.bank, ctx=slot.ctx,
                    tag=slot.tag, tone=slot.tone & 0xFFF, tone_count=slot.tone_count,
                    noise_eff=slot.setup.noise_eff if not slot.dummy else [(0, 0)] * 8,
                    h=ref.tap_h(slot, ru_table, streams, cfg["num_rus"]))
        check.equal(tap, want, f"tap slot tone {slot.tone} tag {slot.tag}")
        if slot.beat >= 0 and slot.beat in accepts:
            check.equal(int(record[0]) - accepts[slot.beat], TAP_LATENCY, "tap latency")

    # Tones into the Gram unit and bank writes
    expected_gin = []
    expected_wr = []
    for slot in out.slots:
        ru_table = slot.job.ru_table if slot.job else []
        tone = ref.ingest_tone(slot, ru_table, streams, cfg["num_rus"])
        if slot.role == ref.ROLE_COMPUTE:
            expected_gin.append((tone, slot))
        elif slot.role == ref.ROLE_STOREH:
            expected_wr.append((tone, slot))
    gins = [r for r in read_records(folder / "out_gin.txt")]
    direct = bool(case.direct)
    main_gin = []
    bg_gin = []
    for record in gins:
        tone = decode_gram_in(int(record[1], 16))
        (bg_gin if tone["bg"] and not direct else main_gin).append((int(record[0]), tone))
    if not direct:
        check.equal(len(main_gin), len(expected_gin), "number of compute tones")
        for (cycle, tone), (want, slot) in zip(main_gin, expected_gin):
            check.equal(tone, want, f"gram input tone {want['tone']} tag {want['tag']}")
            if slot.beat >= 0 and slot.beat in accepts:
                check.equal(cycle - accepts[slot.beat], TONE_LATENCY, "ingest tone latency")

    writes = read_records(folder / "out_wr.txt")
    check.equal(len(writes), len(expected_wr), "number of bank writes")
    bank_words = []
    for record, (want, slot) in zip(writes, expected_wr):
        word = decode_hword(int(record[4], 16))
        check.equal((int(record[1]), int(record[2]), int(record[3]), int(record[5])),
                    (slot.bank, want["tone"], want["eoj"], int(not slot.dummy)),
                    "bank write address, end of job and write strobe")
        if not slot.dummy:
            check.equal(word, ref.hword_of(want), f"bank word tone {want['tone']}")
            bank_words.append((int(record[0]), slot.bank, want["tone"], word))

    # One beat per clock, and the span from the first beat to the last block
    if case.full_rate and accepts:
        cycles = [accepts[index] for index in sorted(accepts)]
        gaps = sum(1 for first, second in zip(cycles, cycles[1:]) if second - first != 1)
        check.equal(gaps, 0, "idle cycles between beats of a full-rate job")
        blocks_out = read_records(folder / "out_inv.txt")
        if blocks_out:
            span = int(blocks_out[-1][0]) - cycles[0]
            print(f"  first beat to last Gram block: {span} cycles for {len(cycles)} tones")

    # Job start latency
    handshakes = read_records(folder / "out_handshake.txt")
    accept_cycles = sorted(accepts.values())
    for record in handshakes:
        cycle = int(record[0])
        job = case.jobs[int(record[1])]
        following = [c for c in accept_cycles if c > cycle]
        opened = any(s.tag == job.tag and not s.dummy for s in out.slots)
        if opened and following:
            check.equal(following[0] - cycle, SETUP_LATENCY, f"job {record[1]} start latency")

    # Background builds
    if not direct:
        check_background(case, folder, check, bank_words, bg_gin, chains)

    # Gram outputs against the reference on the recorded inputs
    inputs = [(int(r[0]), decode_gram_in(int(r[1], 16))) for r in gins]
    invs = read_records(folder / "out_inv.txt")
    qs = read_records(folder / "out_q.txt")
    check.equal(len(invs), len(inputs), "number of block outputs")
    check.equal(len(qs), len(inputs), "number of Q outputs")
    saturation_cycles = set()
    for (cycle, tone), inv_record, q_record in zip(inputs, invs, qs):
        load_floor = case.cfgs[tone["ctx"]]["load_floor"] if tone["ctx"] < 5 else 0
        blocks, q, load_saturated, diag_saturated = ref.gram(tone, load_floor, chains, streams)
        if load_saturated:
            saturation_cycles.add(cycle + 2)
        if diag_saturated:
            saturation_cycles.add(cycle + 9)
        seen = decode_inv(int(inv_record[1], 16))
        hdr = {k: tone[k] for k, _ in HDR}
        check.equal(seen["hdr"], hdr, f"block header tone {tone['tone']}")
        for name in ("a", "b", "d", "p0"):
            check.equal(seen[name], blocks[name], f"block {name} tone {tone['tone']}")
        check.equal(int(inv_record[0]) - cycle, GRAM_LATENCY, "Gram block latency")
        seen_q = decode_q(int(q_record[1], 16))
        check.equal(seen_q["hdr"], hdr, f"Q header tone {tone['tone']}")
        check.equal(seen_q["tone_exp"], q["tone_exp"], f"Q tone exponent tone {tone['tone']}")
        check.equal(seen_q["load"], q["load"], f"Q loading tone {tone['tone']}")
        check.equal(seen_q["h"], q["h"], f"Q channel tone {tone['tone']}")
        check.equal(int(q_record[0]) - cycle, GRAM_Q_LATENCY, "Gram Q latency")
    seen_saturation = {int(r[0]) for r in read_records(folder / "out_sat.txt")}
    check.equal(sorted(seen_saturation), sorted(saturation_cycles), "Gram saturation pulses")


def check_background(case, folder, check, bank_words, bg_gin, chains):
    events = read_all_records(folder / "out_bg.txt")
    reads = [(int(r[0]), int(r[1]), int(r[2])) for r in read_all_records(folder / "out_rd.txt")]
    takes = [int(r[0]) for r in events if r[1] == "take"]
    aborts = [int(r[0]) for r in events if r[1] == "abort"]
    check.equal(len(takes), len(case.bg), "background jobs taken")
    tone_stream = iter(bg_gin)
    for number, (take, (_, abort_delay, bg)) in enumerate(zip(takes, case.bg)):
        window_end = takes[number + 1] if number + 1 < len(takes) else 1 << 30
        mine = [r for r in reads if take < r[0] < window_end]
        interval = max(bg["interval"], 2)
        issued = set(r[0] for r in reads)
        mine_aborts = [cycle for cycle in aborts if take < cycle < window_end]
        early_abort = 0 <= abort_delay < BG_FIRST_READ
        check.expect(bool(mine) or early_abort, f"background job {number} issued no read")
        for position, (cycle, bank, tone) in enumerate(mine):
            check.equal((bank, tone), (bg["bank"], position), "background read address")
            check.expect(cycle - WRITE_LATENCY not in issued, f"read at {cycle} meets a write")
            if position == 0:
                check.equal(cycle - take, BG_FIRST_READ, "first background read")
            else:
                gap = cycle - mine[position - 1][0]
                blocked = (mine[position - 1][0] + interval - WRITE_LATENCY) in issued
                check.equal(gap, interval + 1 if blocked else interval, "background read spacing")
        if abort_delay < 0:
            check.equal(len(mine), bg["tone_count"], "background reads of a full build")
        else:
            check.expect(len(mine) < bg["tone_count"], "aborted build read every tone")
            check.expect(bool(mine_aborts) and all(r[0] < mine_aborts[0] for r in mine),
                         "read issued after the abort")

        # Expected tones of this build
        job = next(j for j in case.jobs if j.role == ref.ROLE_STOREH and j.bank == bg["bank"]
                   and j.tag == bg["tag"])
        noise_eff = ref.whitening_setup(job.chain_mask, job.noise_var,
                                        case.cfgs[job.ctx]["noise_floor"], chains).noise_eff
        s_ref = ref.bg_s_ref(job.chain_mask, noise_eff, chains)
        for position in range(len(mine)):
            eoj = int(position == bg["tone_count"] - 1)
            word = dict(valid=0, nstreams=0, reason=0, tone_exp=0, h=[])
            for cycle, bank, tone, stored in bank_words:
                if cycle < mine[position][0] and (bank, tone) == (bg["bank"], position):
                    word = stored
            want = ref.bg_tone(word, position, eoj, bg["bank"], bg["tag"], s_ref)
            seen = next(tone_stream, (0, None))[1]
            check.equal(seen, want, f"background tone {position} of build {number}")
        if len(mine) < bg["tone_count"]:
            want = dict(eoj=1, dummy=1, bg=1, ctx=ref.BG_CTX, bank=bg["bank"], tag=bg["tag"],
                        tone=len(mine), nstreams=0, reason=0, tone_exp=0, s_ref=0, h=[(0, 0)] * 32)
            seen = next(tone_stream, (0, None))[1]
            check.equal(seen, want, f"end-of-build dummy of build {number}")
    check.expect(next(tone_stream, None) is None, "extra background tones")


def build(obj_dir, source_root, cfg):
    print(f"run_front: building the testbench with Verilator, {cfg['num_chains']} chains, "
          f"{cfg['num_streams']} streams, {cfg['max_tones']} tones, {cfg['num_rus']} RUs",
          flush=True)
    command = ["verilator", "--binary", "--timing", "-j", "2", "-Wno-fatal", "-Wno-lint",
               "-Wno-style", "-Werror-USERERROR", "-Werror-USERFATAL", "--top-module", "tb_front",
               "-Mdir", str(obj_dir.resolve()), "-o", "tb_front"]
    command += [f"-GNUM_CHAINS={cfg['num_chains']}", f"-GNUM_STREAMS={cfg['num_streams']}",
                f"-GMAX_TONES={cfg['max_tones']}", f"-GNUM_RUS={cfg['num_rus']}"]
    command += ["--assert", "-f", FILE_LIST] + CHECKERS + [TESTBENCH]
    result = subprocess.run(command, cwd=source_root, capture_output=True, text=True)
    if result.returncode != 0:
        print(result.stdout[-4000:])
        print(result.stderr[-4000:])
        return False
    return True


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build-dir", default=str(ROOT / "build" / "front"))
    parser.add_argument("--case", action="append", help="run only the named cases")
    parser.add_argument("--config", action="append", choices=sorted(CONFIGS),
                        help="run only the named builds")
    parser.add_argument("--source-root", default=str(ROOT),
                        help="tree that holds rtl/ and dv/, for example a mutant copy")
    args = parser.parse_args()
    build_dir = Path(args.build_dir)
    stop_at_fail = os.environ.get("LGM_STOP_AT_FAIL") == "1"
    failed = []
    for config_name, cfg in CONFIGS.items():
        # Stop at the first failure when asked, as a mutant run needs only one
        if stop_at_fail and failed:
            break
        if args.config and config_name not in args.config:
            continue
        obj_dir = build_dir / f"obj_{config_name}"
        obj_dir.mkdir(parents=True, exist_ok=True)
        if not build(obj_dir, Path(args.source_root), cfg):
            print(f"run_front: build {config_name} failed")
            failed.append(f"{config_name} build")
            continue
        for make_case in cases_front.ALL_CASES:
            if stop_at_fail and failed:
                break
            case = make_case()
            if args.case and case.name not in args.case:
                continue
            if cfg["cases"] is not None and case.name not in cfg["cases"]:
                continue
            folder = build_dir / "cases" / config_name / case.name
            write_case(case, folder)
            print(f"run_front: {config_name} case {case.name}: {case.description}", flush=True)
            result = subprocess.run([str(obj_dir / "tb_front"), f"+case={folder}"],
                                    capture_output=True, text=True)
            for line in (result.stdout + result.stderr).split("\n"):
                if line.startswith("tb_front") or "Error" in line or "_checker" in line:
                    print(f"  {line}")
            check = Checker(case.name)
            check.expect(result.returncode == 0, f"simulator exit code {result.returncode}")
            check_case(case, folder, check, cfg)
            if check.errors:
                failed.append(f"{config_name} {case.name}")
                print(f"  FAIL: {len(check.errors)} of {check.checks} checks")
                for message in check.errors[:20]:
                    print(f"    {message}")
            else:
                print(f"  pass: {check.checks} checks")
    if failed:
        print(f"run_front: FAIL ({', '.join(failed)})")
        return BUILD_FAILED if any(name.endswith(" build") for name in failed) else 1
    print("run_front: PASS")
    return 0


if __name__ == "__main__":
    os.environ.setdefault("TMPDIR", "/tmp")
    sys.exit(main())
