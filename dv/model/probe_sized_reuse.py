#!/usr/bin/env python3
# Reuse sweep at the small builds

import argparse
import multiprocessing
import os
import sys
from collections import Counter, defaultdict

import numpy as np

import arith_track
import float_ref
import gen_cases
import lgm_model as lm
import probe_llr
from accuracy import LLR_MARGIN, X_HAT_LIMIT
from probe_residual import Recorder

SEEDS = ("acorn", "alder", "almond", "apple", "ash", "aspen", "bamboo", "basil", "beech", "birch", "bramble",
         "briar", "cedar", "cherry", "clover", "cypress", "daisy", "elder", "elm", "fennel", "fern", "fir",
         "gorse", "hawthorn", "hazel", "heather", "holly", "ivy", "juniper", "larch", "laurel", "lilac", "linden",
         "maple", "myrtle", "oak", "olive", "poplar", "rowan", "willow")
SHARES = (4, 8, 16, 64)
WINDOWS = {4: 1, 16: 3}
PROFILES = ("spread", "quiet")
CHANGES = tuple(gen_cases.SMALL_REUSE_CHANGES)
CHANGE_SHARES = (0, 16)
STALE_KINDS = ("correlation", "gain", "noise", "combined")


def settings(only):
    """Yield (label, keyword arguments of small_reuse_case) of every setting whose label contains only."""
    for build, (config, _, layouts) in gen_cases.SMALL_REUSE_BUILDS.items():
        profiles = PROFILES if config.num_chains > 1 else PROFILES[:1]
        for layout in layouts:
            for profile in profiles:
                for window, code in WINDOWS.items():
                    for share in SHARES:
                        label = f"{build} {layout} {profile} Nw {window} n/{share}"
                        if only in label:
                            yield label, dict(build=build, layout=layout, nw_code=code, share=share, profile=profile)
            for change in CHANGES:
                for share in CHANGE_SHARES:
                    label = f"{build} {layout} {change} " + (f"n/{share}" if share else "exact")
                    if only in label:
                        yield label, dict(build=build, layout=layout, nw_code=3, share=share, profile="spread",
                                          change=change, packets=2)
            for policy, delay in ((1, "short"), (2, "long")):
                for windows, setting in ((gen_cases.RESET_WINDOWS, "reset"), (gen_cases.TIGHT_WINDOWS, "tight")):
                    label = f"{build} {layout} stale {delay} {setting}"
                    if only in label:
                        yield label, dict(build=build, layout=layout, stale=(policy, windows, setting))


def run_case(case, root):
    """Emit a case under the recorder and return its model packets, verdict records and LLR tallies."""
    recorder = Recorder()
    detect, run = arith_track.detect, lm.Model.run
    arith_track.detect = recorder.detect
    lm.Model.run = lambda model, *args, **kwargs: recorder.run(model, *args, **kwargs)
    try:
        case.emit(root)
    finally:
        arith_track.detect, lm.Model.run = detect, run
    folder = os.path.join(root, case.name)
    _, tallies = probe_llr.check(folder, folder)
    return case.model.packets, recorder.verdicts, tallies


def ideal_overs(folder, packets):
    """Count, for every reuse packet, the lanes that an ideal float detector puts over the bound: the float64
    MMSE of the bank's estimates turned by the exact gain over the packet's estimates, with its SINR derated by
    the packet's d, against the float64 MMSE of the true channel."""
    meta = probe_llr.read_meta(folder)
    config = lm.Config(*(int(meta[key]) for key in ("num_chains", "num_streams", "max_tones", "num_rus",
                                                     "wbuf_tones")))
    estimates = probe_llr.load_channels(os.path.join(folder, "chest.hex"))
    truth = probe_llr.load_channels(os.path.join(folder, "sent.hex"))
    _, data = probe_llr.load_streams(folder)
    counts = Counter()
    for packet in packets:
        if packet.read is packet.bank:
            continue
        source = packet.read.source.tag
        active = [r for r in range(config.num_chains) if (packet.chain_mask >> r) & 1]
        noise = float_ref.effective_noise([packet.noise[r] for r in active], packet.cfg["noise_floor"])
        plan = {}
        for tone in range(packet.tone_count):
            _, entry = lm.arith_front.ru_lookup(packet.ru_table, tone, config.num_rus)
            if entry is not None:
                plan[tone] = (min(entry["streams_m1"] + 1, config.num_streams), entry["bits_m1"] + 1)

        # Fit the gain over the RU columns of every tone
        def matrix(source_map, tag, tone):
            return np.array([[complex(*source_map[tag, tone][r][s]) for s in range(plan[tone][0])]
                             for r in active]) / 32768
        a = np.concatenate([matrix(estimates, source, t).ravel() for t in plan])
        b = np.concatenate([matrix(estimates, packet.tag, t).ravel() for t in plan])
        alpha = np.vdot(a, b) / np.vdot(a, a)

        for (tag, symbol, tone), (samples, cos, sin) in data.items():
            if tag != packet.tag or tone not in plan:
                continue
            streams, bits = plan[tone]
            y = np.array([complex(*samples[r]) for r in active]) / 32768 * complex(cos, sin) / 32768
            x_true, sinr_true = float_ref.mmse(matrix(truth, tag, tone), noise, y)
            x_ideal, sinr_ideal = float_ref.mmse(alpha * matrix(estimates, source, tone), noise, y)
            for k in range(streams):
                want = float_ref.llrs(np.clip(x_true[k].real, -8.0, X_HAT_LIMIT)
                                      + 1j * np.clip(x_true[k].imag, -8.0, X_HAT_LIMIT), sinr_true[k], bits,
                                      packet.cfg["llr_scale"])
                seen = float_ref.llrs(np.clip(x_ideal[k].real, -8.0, X_HAT_LIMIT)
                                      + 1j * np.clip(x_ideal[k].imag, -8.0, X_HAT_LIMIT),
                                      sinr_ideal[k] * packet.derate / 256, bits, packet.cfg["llr_scale"])
                counts[tag] += int(np.sum(np.abs(seen) > LLR_MARGIN * np.abs(want) + 1))
    return counts


def measure(task):
    """Run one seed of a setting and its recompute twin, and return one row per packet."""
    label, kwargs, seed, out, ideal_check = task
    if "stale" in kwargs:
        return label, measure_stale(kwargs, seed, out)
    name = gen_cases.small_reuse_name(kwargs["build"], kwargs["layout"], kwargs["nw_code"], kwargs["share"], seed,
                                      kwargs["profile"], kwargs.get("change"))
    root = os.path.join(out, str(os.getpid()))
    case = gen_cases.small_reuse_case(name, every_packet=True, **kwargs)
    packets, verdicts, tallies = run_case(case, root)
    ideal = ideal_overs(os.path.join(root, name), packets) if ideal_check else Counter()
    twin = gen_cases.small_reuse_case(name + "_recompute", every_packet=True, policy=0, stimulus=name,
                                      **kwargs)
    _, _, twin_tallies = run_case(twin, root)
    rows = []
    for packet in packets:
        record = verdicts.get(id(packet.bank.reference))
        tally = tallies[packet.tag]
        twin_tally = twin_tallies[packet.tag]
        rows.append(dict(seed=seed, tag=packet.tag, detected=record is not None,
                         **({"ideal_over": ideal[packet.tag]} if ideal_check else {}), reused=packet.read is not packet.bank, record=record, erased=tally.tripped,
                         over=tally.over, lanes=tally.lanes, excess=max((o[0] for o in tally.overs), default=0),
                         twin_over=twin_tally.over, twin_lanes=twin_tally.lanes,
                         twin_excess=max((o[0] for o in twin_tally.overs), default=0)))
    return label, rows


def measure_stale(kwargs, seed, out):
    """Run one seed of a stale setting and return one row per packet with its drift."""
    policy, windows, setting = kwargs["stale"]
    delay = "short" if policy == 1 else "long"
    name = f"probe_stale_sized_{kwargs['build']}_{kwargs['layout']}_{delay}_{setting}_{seed}"
    case = gen_cases.small_stale_case(name, kwargs["build"], kwargs["layout"], policy, windows, setting)
    packets, verdicts, tallies = run_case(case, os.path.join(out, str(os.getpid())))
    rows = []
    for index, packet in enumerate(packets):
        record = verdicts.get(id(packet.bank.reference))
        tally = tallies[packet.tag]
        rows.append(dict(seed=seed, tag=packet.tag, kind="compute" if not index else STALE_KINDS[(index - 1) % 4],
                         detected=record is not None, record=record, erased=tally.tripped, over=tally.over,
                         lanes=tally.lanes, scale_db=tally.scale_db))
    return rows


def summarize_stale(label, rows):
    """Print one line per drift of a stale setting."""
    seeds = sorted({row["seed"] for row in rows})
    for kind in ("compute",) + STALE_KINDS:
        group = [row for row in rows if row["kind"] == kind]
        checked = [row for row in group if row["detected"]]
        tripped = sum(row["record"]["trip"] for row in checked)
        passed = [row for row in checked if not row["record"]["trip"]]
        scale = max((row["scale_db"] for row in passed), default=float("-inf"))
        print(f"sweep: {label:34s} seeds {len(seeds)} {kind:11s} packets {len(group)} checked {len(checked)}"
              f" tripped {tripped} erased {sum(1 for row in checked if row['erased'])}"
              f" over {sum(row['over'] for row in group)} of {sum(row['lanes'] for row in group)}"
              f" passed scale at most {scale:+.2f} dB", flush=True)
        for row in group:
            if row["over"]:
                print(f"sweep:   {row['seed']}: tag {row['tag']} {row['over']} over", flush=True)


def summarize(label, rows):
    """Print one line per setting and return the seeds with a finding."""
    seeds = sorted({row["seed"] for row in rows})
    checked = [row for row in rows if row["detected"]]
    records = [row["record"] for row in checked if row["record"]["rho"] is not None]
    reused = [row for row in checked if row["reused"]]
    erased = [row for row in checked if row["erased"]]
    tripped = sum(row["record"]["trip"] for row in checked)

    # Name the test behind each trip: residual above rho = 1, a cell part above its limit, or another
    residual = sum(1 for r in records if r["trip"] and r["bin"] == 8)
    cell = sum(1 for r in records if r["trip"] and r["bin"] != 8 and r["cell"] > 1)
    computed = [row for row in rows if not row["detected"]]
    bins = Counter(record["bin"] for record in records)
    rhos = [record["rho"] for record in records]
    text = (f"sweep: {label:34s} seeds {len(seeds)} reuse {len(checked)} tripped {tripped} (residual {residual},"
            f" cell {cell}) erased {len(erased)} bins {' '.join(f'{b}:{n}' for b, n in sorted(bins.items()))}")
    if rhos:
        cells = [record["cell"] for record in records]
        text += f" rho {min(rhos):.3g} to {max(rhos):.3g} cell {min(cells):.3g} to {max(cells):.3g}"
    over = sum(row["over"] for row in reused)
    lanes = sum(row["lanes"] for row in reused)
    twin_over = sum(row["twin_over"] for row in reused)
    twin_lanes = sum(row["twin_lanes"] for row in reused)
    excess = max((row["excess"] for row in reused), default=0)
    twin_excess = max((row["twin_excess"] for row in reused), default=0)
    text += (f" over reuse {over} of {lanes} (worst {excess:.2f}) compute twin {twin_over} of {twin_lanes}"
             f" (worst {twin_excess:.2f})"
             f" compute packets {sum(r['over'] for r in computed)} of {sum(r['lanes'] for r in computed)}")
    if any("ideal_over" in row for row in reused):
        text += f" ideal float {sum(row['ideal_over'] for row in reused)}"
    print(text, flush=True)
    flagged = defaultdict(list)
    for row in reused:
        if row["over"]:
            flagged[row["seed"]].append(f"tag {row['tag']} {row['over']} over (twin {row['twin_over']})")
    for row in erased:
        flagged[row["seed"]].append(f"tag {row['tag']} erased")
    for seed, notes in sorted(flagged.items()):
        print(f"sweep:   {seed}: {', '.join(notes)}", flush=True)
    return flagged


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description="Measure trips, residual bins and LLRs over the float bound of "
                                                 "reuse packets at the small builds, from the model")
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_sized_reuse"),
                        help="folder for the generated cases")
    parser.add_argument("--only", default="", help="settings whose label contains this")
    parser.add_argument("--seeds", type=int, default=len(SEEDS), help="seeds per setting")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--ideal", action="store_true",
                        help="count the lanes over the bound of an ideal float detector on the same estimates too")
    args = parser.parse_args()
    tasks = [(label, kwargs, seed, args.out, args.ideal) for label, kwargs in settings(args.only)
             for seed in SEEDS[:args.seeds]]
    if not tasks:
        print(f"sweep: FAIL, no setting matches '{args.only}'")
        return 1
    results = defaultdict(list)
    done = Counter()
    with multiprocessing.Pool(args.jobs) as pool:
        for label, rows in pool.imap(measure, tasks):
            # Print a setting once its last seed is in
            results[label] += rows
            done[label] += 1
            if done[label] == args.seeds:
                (summarize_stale if " stale " in label else summarize)(label, results.pop(label))
    return 0


if __name__ == "__main__":
    sys.exit(main())
