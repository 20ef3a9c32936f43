#!/usr/bin/env python3
# Reuse sweep at 8 x 4 over RU streams, chain masks and estimation errors

import argparse
import multiprocessing
import os
import shutil
import sys
from collections import Counter

import arith_track
import gen_cases
import lgm_model as lm
import probe_llr
from probe_residual import MODEL_DETECT, MODEL_RUN, Recorder

RU_SETTINGS = ((1, "low"), (1, "level"), (2, "low"), (2, "level"), (3, "low"), (3, "level"), (4, None))
ERROR_SHARES = (4, 8, 16, 64)
NW_CODES = {4: 1, 16: 3}
CHAIN_COUNTS = (5, 6, 7, 8)
STALE_KINDS = ("correlation", "gain", "noise", "combined")


def ru_label(streams, unused):
    return f"ru{streams}_{unused or 'full'}"


def emitted(case, root):
    """Emit a case under the recorder and return its model packets, verdict records and LLR tallies."""
    recorder = Recorder()
    arith_track.detect = recorder.detect
    lm.Model.run = lambda model, *args, **kwargs: recorder.run(model, *args, **kwargs)
    try:
        case.emit(root)
    finally:
        arith_track.detect = MODEL_DETECT
        lm.Model.run = MODEL_RUN
    folder = os.path.join(root, case.name)
    _, tallies = probe_llr.check(folder, folder)
    shutil.rmtree(folder)
    return recorder.models[-1].packets, recorder.verdicts, tallies


def describe(record):
    if record["rho"] is None:
        return f"trip {int(record['trip'])} without sums"
    return f"trip {int(record['trip'])} rho {record['rho']:.3f} bin {record['bin']} cell {record['cell']:.3f}"


def reuse_rows(case, root):
    """One row per reuse packet: tag, verdict record, erased tones, LLRs over and lanes."""
    packets, verdicts, tallies = emitted(case, root)
    rows = []
    for packet in packets:
        record = verdicts.get(id(packet.bank.reference)) if packet.bank else None
        if record is None:
            continue
        tally = tallies.get(packet.tag, probe_llr.Tally())
        rows.append((packet.tag, record, tally.tripped, tally.over, tally.lanes, tally.scale_db))
    return rows, tallies


def sweep_setting(job):
    """Run every seed of one setting with its compute twin and return the summary line and one line per seed
    with an erased reuse packet or an LLR over the bound."""
    streams, unused, share, nw, chains, root = job
    label = f"{ru_label(streams, unused)} n/{share} Nw {nw} {chains} chains"
    root = os.path.join(root, label.replace(" ", "_").replace("/", ""))
    packets = erased = tripped = over = lanes = twin_over = twin_lanes = 0
    bins = Counter()
    over_bits = Counter()
    rhos = []
    finds = []
    for seed in gen_cases.SIZED_REUSE_SEEDS:
        name = gen_cases.sized_reuse_name(streams, unused, share, nw, chains, seed)
        case = gen_cases.sized_reuse_case(name, chains, streams, unused, share, NW_CODES[nw])
        rows, _ = reuse_rows(case, root)
        _, twin = reuse_rows(gen_cases.sized_reuse_case(name, chains, streams, unused, share, NW_CODES[nw],
                                                        compute=True), root)
        notes = []
        for tag, record, trip_tones, tag_over, tag_lanes, _ in rows:
            packets += 1
            erased += trip_tones > 0
            tripped += record["trip"]
            bins[record["bin"]] += 1
            if record["rho"] is not None:
                rhos.append(record["rho"])
            over += tag_over
            lanes += tag_lanes
            over_bits[case.meta["bits"]] += tag_over
            if trip_tones:
                notes.append(f"tag {tag} erased ({describe(record)})")
            elif tag_over:
                notes.append(f"tag {tag} {tag_over} over")
        seed_twin = sum(twin[tag].over for tag in range(2, 16))
        twin_over += seed_twin
        twin_lanes += sum(twin[tag].lanes for tag in range(2, 16))
        if notes:
            finds.append(f"  {seed} ({case.meta['bits']} bits, {float(case.meta['snr_db']):.1f} dB, mask "
                         f"{case.meta['chain_mask']}, compute twin {seed_twin} over): {', '.join(notes)}")
    text = ",".join(f"{'trip' if b == 8 else 'none' if b == -1 else b}:{count}" for b, count in sorted(bins.items()))
    bits_text = ",".join(f"{bits}b:{count}" for bits, count in sorted(over_bits.items()) if count)
    line = (f"sweep: {label:30s} seeds {len(gen_cases.SIZED_REUSE_SEEDS)} reuse {packets} tripped {tripped} "
            f"erased {erased} rho {min(rhos, default=0):.3f} to {max(rhos, default=0):.3f} bins {text} "
            f"over reuse {over} of {lanes} ({bits_text or 'none'}) compute {twin_over} of {twin_lanes}")
    return line, finds


def change_setting(job):
    """Run every seed of one change and return its summary line and the passing packets over the bound."""
    kind, streams, unused, share, root = job
    label = f"{kind} {ru_label(streams, unused)} n/{share}"
    root = os.path.join(root, label.replace(" ", "_").replace("/", ""))
    packets = tripped = passed_over = lanes = scale_over = 0
    finds = []
    for index, seed in enumerate(gen_cases.SIZED_REUSE_SEEDS):
        chains = CHAIN_COUNTS[index % len(CHAIN_COUNTS)]
        if kind.startswith("stale"):
            policy = 1 if "short" in kind else 2
            windows = gen_cases.TIGHT_WINDOWS if "tight" in kind else gen_cases.RESET_WINDOWS
            name = f"probe_{kind}_8x4_{ru_label(streams, unused)}_n{share}_{seed}"
            case = gen_cases.sized_stale_case(name, chains, streams, unused, policy, windows, share)
        else:
            name = f"probe_reuse_{kind}_8x4_{ru_label(streams, unused)}_n{share}_{seed}"
            case = gen_cases.sized_reuse_case(name, chains, streams, unused, share, packets=2, change=kind)
        rows, _ = reuse_rows(case, root)
        for tag, record, trip_tones, tag_over, tag_lanes, scale_db in rows:
            packets += 1
            tripped += record["trip"]
            passed_over += tag_over
            lanes += tag_lanes
            # Hold the pure gain and noise drifts of the stale probes to the SINR target as well
            pure = kind.startswith("stale") and STALE_KINDS[(tag - 2) % 4] in ("gain", "noise")
            scale = pure and not record["trip"] and scale_db > gen_cases.SINR_TARGET_DB
            scale_over += scale
            if tag_over or scale:
                finds.append(f"  {name} tag {tag}: {describe(record)} {tag_over} of {tag_lanes} LLRs over, SINR {scale_db:+.2f} dB")
    line = (f"change: {label:38s} seeds {len(gen_cases.SIZED_REUSE_SEEDS)} reuse {packets} tripped {tripped} "
            f"over {passed_over} of {lanes} SINR over target {scale_over}")
    return line, finds


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description="Sweep reuse packets of an unchanged channel and of changed "
                                                 "channels at 8 x 4 over RU streams, chain masks, errors and Nw")
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_reuse_full"),
                        help="scratch folder for the cases")
    parser.add_argument("--jobs", type=int, default=2, help="settings run at once")
    parser.add_argument("--part", choices=("sweep", "change", "all"), default="all")
    parser.add_argument("--only", default="", help="settings whose label contains this")
    parser.add_argument("--shares", type=int, nargs="*", default=list(ERROR_SHARES),
                        help="error shares of the sweep, 0 for exact estimates")
    args = parser.parse_args()
    if len(gen_cases.SIZED_REUSE_SEEDS) < 40:
        print("sweep: FAIL, fewer than 40 seeds", flush=True)
        return 1
    jobs = []
    if args.part in ("sweep", "all"):
        jobs += [(sweep_setting, (streams, unused, share, nw, chains, args.out))
                 for streams, unused in RU_SETTINGS for share in args.shares for nw in NW_CODES
                 for chains in CHAIN_COUNTS]
    if args.part in ("change", "all"):
        kinds = ("column_step", "band_step", "mix", "stale_short_reset", "stale_long_reset", "stale_short_tight",
                 "stale_long_tight")
        jobs += [(change_setting, (kind, streams, unused, share, args.out))
                 for kind in kinds for streams, unused in RU_SETTINGS for share in (0, 16)]
    jobs = [(work, job) for work, job in jobs if args.only in " ".join(map(str, job[:-1]))]
    with multiprocessing.Pool(args.jobs) as pool:
        for line, finds in pool.imap(run_job, jobs):
            print(line, flush=True)
            for find in finds:
                print(find, flush=True)
    return 0


def run_job(item):
    work, job = item
    return work(job)


if __name__ == "__main__":
    sys.exit(main())
