#!/usr/bin/env python3
# Accuracy figures against the float64 MMSE

import argparse
import glob
import os
import sys
from collections import defaultdict

import numpy as np

import float_ref
import lgm_model as lm
from arith_wgen import ufloat12_value
from fixed import to_signed

SYMBOL_TARGET_DB = -40.0
SINR_TARGET_DB = 0.5
LLR_MARGIN = 10 ** (1 / 20)
X_HAT_LIMIT = 8.0 - 2.0 ** -12


class CaseError(Exception):
    pass


def read_lines(path):
    if not os.path.isfile(path):
        raise CaseError(f"missing {path}")
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def parse_hex(text, path):
    try:
        return int(text, 16)
    except ValueError:
        raise CaseError(f"unparsable field '{text}' in {path}")


def load_inputs(folder):
    meta = {}
    for fields in read_lines(os.path.join(folder, "meta.txt")):
        key, _, value = " ".join(fields).partition("=")
        meta[key] = value
    for key in ("cond", "snr", "bits"):
        if key not in meta:
            raise CaseError(f"{folder}/meta.txt has no {key}")

    model = lm.Model(lm.Config(int(meta["num_chains"]), int(meta["num_streams"]), int(meta["max_tones"]),
                               int(meta["num_rus"]), int(meta["wbuf_tones"])))
    for fields in read_lines(os.path.join(folder, "apb.txt")):
        if fields[0] == "W":
            model.apb_write(parse_hex(fields[1], "apb.txt"), parse_hex(fields[2], "apb.txt"))
    descs = [parse_hex(f[0], "desc.hex") for f in read_lines(os.path.join(folder, "desc.hex"))]
    packets = {}
    for index, desc in enumerate(descs):
        packet = model.accept(index, desc, [])
        packets[packet.tag] = packet
    chest = {}
    for fields in read_lines(os.path.join(folder, "chest.hex")):
        tuser = parse_hex(fields[0], "chest.hex")
        chest[(tuser >> 12) & 0xF, tuser & 0xFFF] = lm.unpack_chest(parse_hex(fields[2], "chest.hex"))
    data = {}
    for fields in read_lines(os.path.join(folder, "data.hex")):
        tuser = parse_hex(fields[0], "data.hex")
        key = ((tuser >> 24) & 0xF, (tuser >> 12) & 0xFFF, tuser & 0xFFF)
        data[key] = (lm.unpack_data(parse_hex(fields[2], "data.hex")),
                     to_signed(tuser >> 28, 16), to_signed(tuser >> 44, 16))
    return meta, model, packets, chest, data


def load_equalized(folder, from_model):
    """Return {(tag, symbol, tone): (reason, x_hat, sinr)}."""
    out = {}
    if from_model:
        path = os.path.join(folder, "eq_exp.hex")
        for fields in read_lines(path):
            if len(fields) != 6:
                raise CaseError(f"short line in {path}")
            tag, symbol, tone, reason, packed_x, packed_s = (parse_hex(f, path) for f in fields)
            out[tag, symbol, tone] = (reason, packed_x, packed_s)
    else:
        path = os.path.join(folder, "eq_seen.hex")
        for fields in read_lines(path):
            if len(fields) != 4:
                raise CaseError(f"short line in {path}")
            word = parse_hex(fields[3], path)
            key = (parse_hex(fields[0], path), parse_hex(fields[1], path), parse_hex(fields[2], path))
            out[key] = ((word >> 218) & 0xF, word & ((1 << 128) - 1), (word >> 128) & ((1 << 48) - 1))
    if not out:
        raise CaseError(f"no equalized tones in {folder}")
    decoded = {}
    for key, (reason, packed_x, packed_s) in out.items():
        x_hat = [complex(to_signed(packed_x >> (32 * k), 16), to_signed(packed_x >> (32 * k + 16), 16)) / 4096
                 for k in range(4)]
        sinr = [(packed_s >> (12 * k)) & 0xFFF for k in range(4)]
        decoded[key] = (reason, x_hat, sinr)
    return decoded


def load_llrs(folder, from_model):
    path = os.path.join(folder, "llr_exp.hex" if from_model else "llr_seen.hex")
    out = {}
    for fields in read_lines(path):
        if len(fields) != 3:
            raise CaseError(f"short line in {path}")
        tuser = parse_hex(fields[0], path)
        tdata = parse_hex(fields[2], path)
        key = ((tuser >> 16) & 0xF, (tuser >> 20) & 0xFFF, (tuser >> 32) & 0xFFF)
        out[key] = [[to_signed(tdata >> (96 * k + 8 * b), 8) for b in range(12)] for k in range(4)]
    if not out:
        raise CaseError(f"no LLR beats in {path}")
    return out


class Tally:
    def __init__(self):
        self.err = 0.0
        self.ref = 0.0
        self.sinr_err = [0.0] * 4
        self.llr_over = 0
        self.llr_total = 0
        self.tones = 0
        self.flagged = 0
        self.spread_tones = 0
        self.spread_flagged = 0


def measure(case_dir, dump_dir, tally):
    meta, model, packets, chest, data = load_inputs(case_dir)
    equalized = load_equalized(dump_dir, dump_dir == case_dir)
    llrs = load_llrs(dump_dir, dump_dir == case_dir)
    bits = int(meta["bits"])
    spread_every = int(meta.get("spread_every", 0))
    clamp = model.regs[lm.REG_SINR_CLAMP]
    sinr_min = ufloat12_value(clamp & 0xFFF)
    sinr_max = ufloat12_value((clamp >> 16) & 0xFFF)
    llr_scale = model.regs[lm.REG_LLR_SCALE] & 0xFFFF

    for (tag, symbol, tone), (samples, cos, sin) in data.items():
        if (tag, symbol, tone) not in equalized:
            raise CaseError(f"tone tag {tag} symbol {symbol} tone {tone} missing from the dumps")
        if (tag, symbol, tone) not in llrs:
            raise CaseError(f"LLR beat tag {tag} symbol {symbol} tone {tone} missing")
        packet = packets[tag]
        reason, x_hat, sinr = equalized[tag, symbol, tone]
        tally.tones += 1
        if reason != 0:
            tally.flagged += 1

        # Channels with the weak direction spread evenly over the streams
        if spread_every and tone % spread_every == spread_every - 1:
            tally.spread_tones += 1
            tally.spread_flagged += reason != 0
        if reason > 1:
            continue

        # Float reference on the same inputs
        active = [r for r in range(model.config.num_chains) if (packet.chain_mask >> r) & 1]
        _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, model.config.num_rus)
        streams = min(entry["streams_m1"] + 1, model.config.num_streams)
        h = np.array([[complex(*chest[tag, tone][r][s]) for s in range(streams)] for r in active]) / 32768
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        y = np.array([complex(*samples[r]) for r in active]) / 32768 * complex(cos, sin) / 32768
        x_float, sinr_float = float_ref.mmse(h, noise, y)

        # Saturate like the Q12 estimate, since a weak stream's unbiased value can pass 8
        x_float = (np.clip(x_float.real, -8.0, X_HAT_LIMIT) + 1j * np.clip(x_float.imag, -8.0, X_HAT_LIMIT))

        for k in range(streams):
            tally.err += abs(x_hat[k] - x_float[k]) ** 2
            tally.ref += abs(x_float[k]) ** 2
            seen = ufloat12_value(sinr[k])
            want = min(max(sinr_float[k], sinr_min), sinr_max)
            if seen <= 0:
                tally.sinr_err[k] = float("inf")
            else:
                tally.sinr_err[k] = max(tally.sinr_err[k], abs(10 * np.log10(seen / want)))
            float_llr = float_ref.llrs(x_float[k], sinr_float[k], bits, llr_scale)
            for b in range(bits):
                tally.llr_total += 1
                if abs(llrs[tag, symbol, tone][k][b]) > LLR_MARGIN * abs(float_llr[b]) + 1:
                    tally.llr_over += 1


def main():
    parser = argparse.ArgumentParser()
    here = os.path.dirname(os.path.abspath(__file__))
    parser.add_argument("--cases", default=os.path.join(here, "..", "tests", "cases"))
    parser.add_argument("--dumps", default="", help="folder holding one dump folder per case")
    parser.add_argument("--model", action="store_true", help="measure the model's own expected files")
    args = parser.parse_args()
    if not args.model and not args.dumps:
        print("accuracy: FAIL, give --dumps or --model")
        return 1

    case_dirs = sorted(glob.glob(os.path.join(args.cases, "acc_cond*_snr*")))
    if not case_dirs:
        print(f"accuracy: FAIL, no accuracy cases under {args.cases}")
        return 1

    tallies = defaultdict(Tally)
    failures = []
    for case_dir in case_dirs:
        name = os.path.basename(case_dir)
        dump_dir = case_dir if args.model else os.path.join(args.dumps, name)
        try:
            meta = dict(line.strip().split("=", 1) for line in open(os.path.join(case_dir, "meta.txt"))
                        if "=" in line)
            tally = tallies[int(meta["cond"]), int(meta["snr"])]
            measure(case_dir, dump_dir, tally)
            print(f"accuracy: {name} read", flush=True)
        except (CaseError, OSError, KeyError, ValueError) as error:
            failures.append(f"{name}: {error}")
            print(f"accuracy: {name} FAIL, {error}", flush=True)

    # Print per condition bin and SNR point
    print(f"{'cond':>6} {'snr':>4} {'symbol dB':>10} {'SINR error dB, streams 0 to 3':>30} {'LLR over':>14} "
          f"{'flagged':>8} {'spread':>8}  verdict")
    for (cond, snr), tally in sorted(tallies.items()):
        symbol_db = 10 * np.log10(tally.err / tally.ref) if tally.ref > 0 else float("nan")
        sinr_db = max(tally.sinr_err)
        flagged = tally.flagged / tally.tones if tally.tones else 0.0
        spread = f"{100 * tally.spread_flagged / tally.spread_tones:7.1f}%" if tally.spread_tones else "       -"
        ok = tally.tones > 0 and tally.llr_over == 0
        if cond <= 100:
            ok = ok and symbol_db <= SYMBOL_TARGET_DB and sinr_db <= SINR_TARGET_DB
        else:
            ok = ok and flagged == 1.0
        if not ok:
            failures.append(f"cond {cond} snr {snr} misses its target")
        streams = " ".join(f"{value:6.2f}" for value in tally.sinr_err)
        print(f"{cond:>6} {snr:>4} {symbol_db:>10.1f} {streams:>30} {tally.llr_over:>6}/{tally.llr_total:<7} "
              f"{100 * flagged:>7.1f}% {spread}  {'pass' if ok else 'FAIL'}")
    print(f"accuracy: {'FAIL' if failures else 'pass'}, {len(failures)} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
