#!/usr/bin/env python3
# Soft-bit probe against the float64 MMSE

import argparse
import os
import sys
from collections import defaultdict

import numpy as np

import float_ref
import lgm_model as lm
from accuracy import LLR_MARGIN, X_HAT_LIMIT, CaseError, load_equalized, load_llrs, parse_hex, read_lines
from arith_back import LLR_CEILING_EXP
from arith_wgen import ufloat12_value
from fixed import to_signed

TRIP_REASON = 8


def read_meta(folder):
    meta = {}
    for fields in read_lines(os.path.join(folder, "meta.txt")):
        key, _, value = " ".join(fields).partition("=")
        meta[key] = value
    return meta


def accept_packets(folder, model):
    """Accept every descriptor with the register writes of apb.txt applied where the testbench makes them."""
    descs = [parse_hex(f[0], "desc.hex") for f in read_lines(os.path.join(folder, "desc.hex"))]
    before = defaultdict(list)
    sent = 0
    for fields in read_lines(os.path.join(folder, "apb.txt")):
        if fields[0] == "S":
            sent += int(fields[1])
        elif fields[0] == "W":
            before[sent].append((parse_hex(fields[1], "apb.txt"), parse_hex(fields[2], "apb.txt")))
        elif fields[0] in ("D", "B"):
            before[parse_hex(fields[1], "apb.txt") + 1].append(
                (parse_hex(fields[-2], "apb.txt"), parse_hex(fields[-1], "apb.txt")))
    packets = {}
    for index, desc in enumerate(descs):
        for addr, value in before[index]:
            model.apb_write(addr, value)
        packet = model.accept(index, desc, [])
        packets[packet.tag] = packet
    return packets


def load_channels(path):
    channels = {}
    for fields in read_lines(path):
        tuser = parse_hex(fields[0], os.path.basename(path))
        channels[(tuser >> 12) & 0xF, tuser & 0xFFF] = lm.unpack_chest(parse_hex(fields[2], os.path.basename(path)))
    return channels


def load_streams(folder):
    # Take the channel that the data were sent through where the case lists it apart from the estimates
    chest = load_channels(os.path.join(folder, "chest.hex"))
    if os.path.isfile(os.path.join(folder, "sent.hex")):
        chest.update(load_channels(os.path.join(folder, "sent.hex")))
    data = {}
    for fields in read_lines(os.path.join(folder, "data.hex")):
        tuser = parse_hex(fields[0], "data.hex")
        key = ((tuser >> 24) & 0xF, (tuser >> 12) & 0xFFF, tuser & 0xFFF)
        data[key] = (lm.unpack_data(parse_hex(fields[2], "data.hex")),
                     to_signed(tuser >> 28, 16), to_signed(tuser >> 44, 16))
    return chest, data


class Tally:
    def __init__(self):
        self.tones = 0
        self.lanes = 0
        self.over = 0
        self.worst = None
        self.scale_db = -np.inf
        self.tripped = 0
        self.erased = 0
        self.overs = []
        self.errors = []


def check(case_dir, dump_dir):
    meta = read_meta(case_dir)
    config = lm.Config(int(meta["num_chains"]), int(meta["num_streams"]), int(meta["max_tones"]),
                       int(meta["num_rus"]), int(meta["wbuf_tones"]))
    model = lm.Model(config)
    packets = accept_packets(case_dir, model)
    chest, data = load_streams(case_dir)
    equalized = load_equalized(dump_dir, dump_dir == case_dir)
    llrs = load_llrs(dump_dir, dump_dir == case_dir)
    tallies = defaultdict(Tally)

    for (tag, symbol, tone), (samples, cos, sin) in sorted(data.items()):
        if (tag, symbol, tone) not in equalized or (tag, symbol, tone) not in llrs:
            raise CaseError(f"tag {tag} symbol {symbol} tone {tone} missing from the dumps")
        reason, _, sinr = equalized[tag, symbol, tone]
        if reason > 1:
            tallies[tag].erased += 1
            tallies[tag].tripped += reason == TRIP_REASON
            continue
        packet = packets[tag]
        _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, config.num_rus)
        if entry is None:
            continue
        streams = min(entry["streams_m1"] + 1, config.num_streams)
        bits = entry["bits_m1"] + 1
        active = [r for r in range(config.num_chains) if (packet.chain_mask >> r) & 1]

        # Float MMSE of the channel that this packet's own estimates give, or of the channel it was sent through
        h = np.array([[complex(*chest[tag, tone][r][s]) for s in range(streams)] for r in active]) / 32768
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        y = np.array([complex(*samples[r]) for r in active]) / 32768 * complex(cos, sin) / 32768
        x_float, sinr_float = float_ref.mmse(h, noise, y)
        x_float = np.clip(x_float.real, -8.0, X_HAT_LIMIT) + 1j * np.clip(x_float.imag, -8.0, X_HAT_LIMIT)
        derate = packet.cfg["ill_derate"] / 256 if reason == 1 else 1.0

        tally = tallies[tag]
        tally.tones += 1
        _, x_hat, _ = equalized[tag, symbol, tone]
        for k in range(streams):
            # A stream with an all-zero column has no float symbol, and its float LLRs count as zero
            float_llr = np.nan_to_num(np.asarray(float_ref.llrs(x_float[k], sinr_float[k], bits,
                                                                packet.cfg["llr_scale"]), dtype=float), nan=0.0)
            tally.errors.append((abs(x_hat[k] - x_float[k]) ** 2, sinr_float[k], k, reason))
            used = ufloat12_value(sinr[k]) * derate
            if reason == 1:
                used = min(used, 2.0 ** LLR_CEILING_EXP * 256 / packet.cfg["llr_scale"])
            if sinr_float[k] > 0 and used > 0:
                tally.scale_db = max(tally.scale_db, 10 * np.log10(used / sinr_float[k]))
            for b in range(bits):
                seen = llrs[tag, symbol, tone][k][b]
                tally.lanes += 1
                if abs(seen) > LLR_MARGIN * abs(float_llr[b]) + 1:
                    tally.over += 1
                    excess = abs(seen) - (LLR_MARGIN * abs(float_llr[b]) + 1)
                    tally.overs.append((excess, symbol, tone, k, b, seen, float_llr[b], reason, sinr_float[k]))
                    if tally.worst is None or excess > tally.worst[0]:
                        tally.worst = (excess, symbol, tone, k, b, seen, float_llr[b], reason)
    return meta, tallies


def main():
    parser = argparse.ArgumentParser(description="Check the LLRs of a probe case against the float64 MMSE")
    parser.add_argument("--case", required=True, help="case folder")
    parser.add_argument("--dumps", default="", help="run folder holding llr_seen.hex and eq_seen.hex")
    parser.add_argument("--model", action="store_true", help="check the model's own expected files")
    args = parser.parse_args()
    dump_dir = args.case if args.model else args.dumps
    name = os.path.basename(os.path.normpath(args.case))
    try:
        meta, tallies = check(args.case, dump_dir)
    except (CaseError, OSError, KeyError, ValueError) as error:
        print(f"probe: {name} FAIL, {error}")
        return 1

    print(f"probe: {name}: {meta.get('stimulus', '')}")
    print(f"probe: bound {meta.get('bound', '')}")
    scale_tags = [int(tag) for tag in meta.get("scale_tags", "").split()]
    scale_limit = float(meta.get("scale_limit_db", "inf"))
    if scale_tags:
        print(f"probe: bound {meta.get('scale_bound', '')}")
    keep_tags = [int(tag) for tag in meta.get("keep_tags", "").split()]
    if keep_tags:
        print(f"probe: bound {meta.get('keep_bound', '')}")
    over = lanes = scale_over = keep_over = 0
    worst = None
    for tag, tally in sorted(tallies.items()):
        over += tally.over
        lanes += tally.lanes
        if tally.worst and (worst is None or tally.worst[0] > worst[1][0]):
            worst = (tag, tally.worst)
        line = (f"probe: tag {tag:2d} {tally.tones:4d} tones {tally.over:5d} of {tally.lanes:5d} LLRs over, "
                f"{tally.tripped:4d} tones tripped, LLR scale at most {tally.scale_db:+6.2f} dB over the float SINR")
        if tally.worst:
            excess, symbol, tone, k, b, seen, want, reason = tally.worst
            line += (f", worst symbol {symbol} tone {tone} stream {k} lane {b} reason {reason}: "
                     f"{seen} against float {want:.2f}")
        print(line, flush=True)

        # Check the SINR against the windows where the step leaves the channel's shape alone
        if tag in scale_tags and tally.scale_db > scale_limit:
            scale_over += 1
            print(f"probe: tag {tag:2d} FAIL, SINR {tally.scale_db:+.2f} dB over the float SINR, "
                  f"above {scale_limit:.2f} dB", flush=True)

        # Check that a packet which keeps the channel's shape passes the detector
        if tag in keep_tags and tally.erased:
            keep_over += 1
            print(f"probe: tag {tag:2d} FAIL, {tally.erased} tones erased, {tally.tripped} of them by a detector "
                  "trip", flush=True)
    if not lanes:
        print(f"probe: {name} FAIL, no LLR with reason 0 or 1 to check")
        return 1
    if scale_tags:
        print(f"probe: {len(scale_tags) - scale_over} of {len(scale_tags)} packets with a gain or noise step "
              f"within {scale_limit:.2f} dB")
    missing = [tag for tag in keep_tags if tag not in tallies]
    if missing:
        print(f"probe: {name} FAIL, no tones of tags {' '.join(map(str, missing))}")
        return 1
    if keep_tags:
        print(f"probe: {len(keep_tags) - keep_over} of {len(keep_tags)} packets that keep the channel's shape "
              "not erased")
    failed = over or scale_over or keep_over
    tripped = sum(t.tripped for t in tallies.values())
    closing = (f"probe: {name} {'FAIL' if failed else 'PASS'}, {over} of {lanes} LLRs over the bound, "
               f"{tripped} tones tripped")
    if worst:
        tag, (_, symbol, tone, k, b, seen, want, _) = worst
        closing += f", worst tag {tag} tone {tone} stream {k} lane {b}: {seen} against float {want:.2f}"
    if scale_tags:
        closing += f", {scale_over} of {len(scale_tags)} stepped packets over the SINR limit"
    if keep_tags:
        closing += f", {keep_over} of {len(keep_tags)} packets that keep the shape erased"
    print(closing, flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
