#!/usr/bin/env python3
# Inversion slots from the model
"""Compare an lgm_inv4 output dump with the model's block inversion, slot by slot and word by word."""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))

import arith_inv  # noqa: E402
from arith_back import reason_merge  # noqa: E402
from fixed import to_signed  # noqa: E402
from lgm_model import INV_INVALID  # noqa: E402

INV_W = 24
COND_W = 16
EXP_W = 8
HEADER = (("reason", 4), ("nstreams", 3), ("tone", 12), ("tag", 4), ("bank", 1), ("ctx", 3),
          ("bg", 1), ("dummy", 1), ("eoj", 1))


def take(word, width):
    return word & ((1 << width) - 1), word >> width


def unpack_out(word):
    """Split an inv_out_t word, least significant field first."""
    fields = {}
    off = []
    for _ in range(6):
        real, word = take(word, INV_W)
        imag, word = take(word, INV_W)
        off.append((to_signed(real, INV_W), to_signed(imag, INV_W)))
    diag = []
    for _ in range(4):
        value, word = take(word, INV_W)
        diag.append(to_signed(value, INV_W))
    exponent, word = take(word, EXP_W)
    fields["exponent"] = to_signed(exponent, EXP_W)
    for name in ("invalid", "det_floored", "ill_cond"):
        fields[name], word = take(word, 1)
    for name, width in HEADER:
        fields[name], word = take(word, width)
    fields["diag"] = diag
    fields["off"] = off
    return fields


def parse_slot(line):
    tokens = line.split()
    header = {"dummy": int(tokens[0]), "eoj": int(tokens[1]), "ctx": int(tokens[2]),
              "nstreams": int(tokens[3]), "tone": int(tokens[4], 16), "tag": int(tokens[5], 16),
              "reason": int(tokens[6], 16), "bank": 0, "bg": 0}
    values = [int(token, 16) for token in tokens[7:]]

    def herm(start):
        m = [to_signed(v, INV_W) for v in values[start + 1:start + 5]]
        return {"h11": m[0], "h22": m[1], "h12": (m[2], m[3]), "exp": to_signed(values[start], EXP_W)}

    b = [to_signed(v, INV_W) for v in values[6:14]]
    p0 = [to_signed(v, COND_W) for v in values[20:36]]
    blocks = {"a": herm(0),
              "b": {"k": [(b[2 * n], b[2 * n + 1]) for n in range(4)], "exp": to_signed(values[5], EXP_W)},
              "d": herm(14),
              "p0": {"diag": p0[:4], "off": [(p0[4 + 2 * j], p0[5 + 2 * j]) for j in range(6)],
                     "exp": to_signed(values[19], EXP_W)}}
    return header, blocks


def expected_slot(header, blocks, floors):
    """Expected inv_out_t fields of one slot."""
    expected = dict(header)
    if header["dummy"]:
        expected.update(ill_cond=0, det_floored=0, invalid=0, exponent=0, diag=[0] * 4, off=[(0, 0)] * 6)
        return expected, False
    det_floor, pivot_limit = floors[header["ctx"]]
    result = arith_inv.inv4(blocks, header["nstreams"], det_floor, pivot_limit)
    if result.invalid:
        expected["reason"] = reason_merge(header["reason"], INV_INVALID)
    expected.update(ill_cond=int(result.ill_cond), det_floored=int(result.det_floored),
                    invalid=int(result.invalid), exponent=result.exponent, diag=list(result.diag),
                    off=[tuple(pair) for pair in result.off])
    return expected, result.saturated


def field(fields, name):
    if name.startswith("diag"):
        return fields["diag"][int(name[4:])]
    if name.startswith("off"):
        return fields["off"][int(name[3:])]
    return fields[name]


def trim_to_block_a(expected):
    """Zero the entries of R outside block A, as the 2x2 build of NUM_STREAMS 1 and 2 leaves
    them. Return True when the full build would have filled one of them."""
    filled = any(expected["diag"][2:]) or any(any(pair) for pair in expected["off"][1:])
    expected["diag"] = expected["diag"][:2] + [0, 0]
    expected["off"] = expected["off"][:1] + [(0, 0)] * 5
    return filled


def compare(case_dir, dump_path, log_path, verbose=10, num_streams=4):
    """Return (slots compared, words compared, mismatching slots). A saturation event count in
    the log that differs from the model's count of real tones with a saturation adds slot -2."""
    floors = [tuple(int(token, 16) for token in line.split())
              for line in (case_dir / "cfg.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#")]
    slots = [parse_slot(line) for line in (case_dir / "stim.txt").read_text().splitlines()
             if line.strip() and not line.startswith("#")]
    dump = [int(line, 16) for line in dump_path.read_text().split()] if dump_path.exists() else []

    # Leave out the slots a soft reset dropped
    indices = list(range(len(slots)))
    log = log_path.read_text() if log_path.exists() else ""
    for before, dropped in re.findall(r"soft reset before slot (\d+) drops (\d+) slots", log):
        lost = set(range(int(before) - int(dropped), int(before)))
        indices = [index for index in indices if index not in lost]

    words = 0
    bad = []
    trimmed = 0
    if len(dump) != len(indices):
        bad.append(-1)
        print("  model: %d slots dumped, %d expected" % (len(dump), len(indices)))

    # One saturation event per real tone that leaves with any saturation cause
    saturated = sum(1 for index in indices if expected_slot(*slots[index], floors)[1])
    events = re.findall(r"events: ill_cond \d+, inv_invalid \d+, sat (\d+)", log)
    if events and int(events[-1]) != saturated:
        bad.append(-2)
        print("  model: %s saturation events, %d real tones with a saturation" % (events[-1], saturated))

    for index, word in zip(indices, dump):
        header, blocks = slots[index]
        expected, _saturated = expected_slot(header, blocks, floors)
        if num_streams <= 2 and trim_to_block_a(expected):
            trimmed += 1
        seen = unpack_out(word)
        names = [name for name, _ in HEADER] + ["ill_cond", "det_floored", "invalid", "exponent"]
        wrong = [name for name in names if seen[name] != expected[name]]
        wrong += ["diag%d" % k for k in range(4) if seen["diag"][k] != expected["diag"][k]]
        wrong += ["off%d" % k for k in range(6) if seen["off"][k] != expected["off"][k]]
        words += len(names) + 4 + 12
        if wrong:
            bad.append(index)
            if len(bad) <= verbose:
                print("  model: slot %d tone %03x differs in %s" % (index, header["tone"], " ".join(wrong)))
                for name in wrong[:4]:
                    print("    %s seen %s model %s" % (name, field(seen, name), field(expected, name)))
    if trimmed:
        print("  model: %d slots with R entries outside block A, zero in the 2x2 build" % trimmed)
    return len(indices), words, bad


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--case", type=pathlib.Path, required=True)
    parser.add_argument("--dump", type=pathlib.Path, required=True)
    parser.add_argument("--log", type=pathlib.Path, required=True)
    parser.add_argument("--num-streams", type=int, default=4, help="NUM_STREAMS of the build")
    args = parser.parse_args()
    slots, words, bad = compare(args.case, args.dump, args.log, num_streams=args.num_streams)
    print("model: %d slots, %d words compared, %d slots differ" % (slots, words, len(bad)))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
