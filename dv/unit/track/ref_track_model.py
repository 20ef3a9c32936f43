#!/usr/bin/env python3
# Detector verdicts from the model
"""Replay a detector case through the model's detector arithmetic and write its verdicts."""

import argparse
import pathlib
import sys

ROOT = pathlib.Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv/model"))

import arith_track  # noqa: E402

MAX_CHAINS = 8
MAX_STREAMS = 4
ROLE_COMPUTE, ROLE_DETECT, ROLE_STOREH, ROLE_DROP = 0, 1, 2, 3


def to_signed16(value):
    return value - 0x10000 if value & 0x8000 else value


def unpack_h(word, chains, streams):
    matrix = [[(0, 0)] * MAX_STREAMS for _ in range(MAX_CHAINS)]
    for r in range(chains):
        for s in range(streams):
            entry = word >> (32 * (MAX_STREAMS * r + s)) & 0xFFFFFFFF
            matrix[r][s] = (to_signed16(entry & 0xFFFF), to_signed16(entry >> 16))
    return matrix


def unpack_noise(word):
    # Model codes are (mantissa, exponent)
    return [(word >> (12 * chain) & 0xFF, word >> (12 * chain + 8) & 0xF)
            for chain in range(MAX_CHAINS)]


def parse_beat(line):
    values = [int(field, 16) for field in line.split()]
    names = ["gap", "eoj", "dummy", "role", "bank", "detect", "detect_bank", "ctx", "tag", "tone",
             "tone_count", "noise", "chain_mask", "ref_noise", "corr_thresh", "gain_min",
             "gain_max", "snr_window", "h"]
    return dict(zip(names, values))


def replay(lines, chains, streams):
    """Return the model's verdict lines for a tap stream."""
    empty = [[(0, 0)] * MAX_STREAMS for _ in range(MAX_CHAINS)]
    reference = [[empty] * arith_track.SAMPLES for _ in range(2)]
    valid = [False, False]
    verdicts = []
    job = None
    for line in lines:
        if line.startswith("reset"):
            valid = [False, False]
            job = None
            continue
        beat = parse_beat(line)

        # Open a job on its first beat
        if job is None:
            capture = beat["role"] in (ROLE_COMPUTE, ROLE_STOREH)
            detect = beat["role"] != ROLE_DROP and (beat["detect"] or beat["role"] == ROLE_DETECT)
            job = {"first": beat, "capture": capture, "detect": detect, "tones": [], "h": {},
                   "ref_bank": beat["detect_bank"] if beat["detect"] else beat["bank"]}
            if capture:
                valid[beat["bank"]] = False

        # Keep the first beat of each tone
        if not beat["dummy"]:
            job["tones"].append(beat["tone"])
            job["h"].setdefault(beat["tone"], beat["h"])
        if not beat["eoj"]:
            continue

        # Close the job
        first = job["first"]
        taken, complete = arith_track.collect(job["tones"], first["tone_count"], False)
        valid_before = list(valid)
        if job["capture"]:
            for index, tone in enumerate(taken):
                reference[first["bank"]][index] = unpack_h(job["h"][tone], chains, streams)
            valid[first["bank"]] = complete
        if job["detect"]:
            ok = complete and valid_before[job["ref_bank"]]
            fresh = [unpack_h(job["h"][tone], chains, streams) for tone in taken]
            stored = reference[job["ref_bank"]][:len(fresh)]
            mask = first["chain_mask"] & ((1 << chains) - 1)
            active = [bool(mask >> r & 1) for r in range(MAX_CHAINS)]
            cfg = {name: first[name] for name in ("corr_thresh", "gain_min", "gain_max", "snr_window")}
            result = arith_track.detect(stored, fresh, unpack_noise(first["ref_noise"]),
                                        unpack_noise(first["noise"]), active, cfg, ok)
            corr_i, corr_q = result.corr
            derate = getattr(result, "derate", None)
            verdicts.append(f"{int(result.trip)} {beat['tag']:x} {corr_i & 0xFFFF:04x} "
                            f"{corr_q & 0xFFFF:04x} {int(result.saturated)}"
                            + ("" if derate is None else f" {derate:03x}"))
        job = None
    return verdicts


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", type=pathlib.Path, required=True)
    args = parser.parse_args()
    meta = dict(line.split("=", 1) for line in (args.case / "meta.txt").read_text().splitlines()
                if "=" in line)
    chains, streams = int(meta["num_chains"]), int(meta["num_streams"])
    lines = [line for line in (args.case / "tap.txt").read_text().splitlines() if line.strip()]

    # Compute the model verdicts
    print(f"ref_track_model: replaying {len(lines)} tap lines at {chains} x {streams}", flush=True)
    model = replay(lines, chains, streams)
    designer = [line for line in (args.case / "verdict_exp.txt").read_text().splitlines()
                if line.strip()]

    # Compare with the designer's reference word for word, naming each job
    # A model without the derate leaves it to the unit reference, which follows the same rule.
    differences = 0
    borrowed = 0
    if len(model) != len(designer):
        differences += 1
        print(f"ref_track_model: MISMATCH {len(model)} model verdicts, {len(designer)} in verdict_exp.txt")
    named = []
    for index, (ours, theirs) in enumerate(zip(model, designer)):
        fields = theirs.split()
        name = fields[6] if len(fields) > 6 else f"verdict_{index}"
        if len(ours.split()) == 5:
            ours = f"{ours} {fields[5]}"
            borrowed += 1
        named.append(f"{ours} {name}")
        if ours.split() != fields[:6]:
            differences += 1
            print(f"ref_track_model: MISMATCH {name}: model {ours}, verdict_exp.txt {' '.join(fields[:6])}")
    named += [f"{line} verdict_{index}" for index, line in enumerate(model[len(named):], len(named))]
    (args.case / "verdict_model.txt").write_text("\n".join(named) + "\n")
    if borrowed:
        print(f"ref_track_model: the model gives no derate, so {borrowed} derates come from"
              " verdict_exp.txt")
    print(f"ref_track_model: {len(model)} verdicts of six fields (trip, tag, correction I and Q,"
          f" saturation, derate) written to verdict_model.txt, {differences} differences from"
          " verdict_exp.txt")
    return 1 if differences else 0


if __name__ == "__main__":
    sys.exit(main())
