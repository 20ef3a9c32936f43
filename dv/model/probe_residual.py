#!/usr/bin/env python3
# Residual figures of the reuse probes

import argparse
import os
import sys
from collections import defaultdict

import arith_track
import gen_cases
import lgm_model as lm
import probe_llr

MODEL_DETECT = arith_track.detect
MODEL_RUN = lm.Model.run
ERROR_SHARES = (4, 8, 16, 64)
STALE_KINDS = ("correlation", "gain", "noise", "combined")


class Recorder:
    """Keep rho, bin, d_x, the largest cell part, derate and trip of every verdict, keyed by the new estimates it
    was given."""

    def __init__(self):
        self.verdicts = {}
        self.models = []

    def detect(self, reference, fresh, ref_noise, new_noise, bank_active, cfg, ok):
        verdict = MODEL_DETECT(reference, fresh, ref_noise, new_noise, bank_active, cfg, ok)
        record = {"trip": verdict.trip, "derate": verdict.derate, "rho": None, "bin": None, "dx": None,
                  "cell": None}
        c_re, c_im, e_ref, e_new = arith_track.job_sums(reference, fresh)
        cells, samples = arith_track.cell_sums(reference, fresh)
        chains = [r for r in range(8) if bank_active[r]]
        if ok and e_ref and chains and samples:
            # Measure rho and the largest cell part in units of the quietest chain's noise
            n_min = min(new_noise[r][0] * 2.0 ** (22 - 2 * new_noise[r][1]) for r in chains)
            residual = e_new - (c_re * c_re + c_im * c_im) / e_ref
            scale = samples * len(chains) * n_min
            record["rho"] = residual / scale if n_min else float("inf")
            parts = [((g_re * e_ref - c_re * g_ref) ** 2 + (g_im * e_ref - c_im * g_ref) ** 2) / (g_ref * e_ref ** 2)
                     for g_re, g_im, g_ref in cells.values() if g_ref]
            record["cell"] = 32 * max(parts, default=0) / scale if n_min else float("inf")
            limit = arith_track.noise_limit(arith_track.to_float(e_ref, 0), samples, new_noise, bank_active)
            trip, derate = arith_track.residual_test(c_re, c_im, e_ref, e_new, limit)
            record["dx"] = derate
            record["bin"] = 8 if trip else arith_track.RESIDUAL_DERATE.index(derate) if derate < 256 else -1
        self.verdicts[id(fresh)] = record
        return verdict

    def run(self, model, *args, **kwargs):
        self.models.append(model)
        return MODEL_RUN(model, *args, **kwargs)


def add_compute_channel(folder):
    """Add tag 1 to sent.hex with the channel of tag 2, so that the compute packet is checked against it too."""
    path = os.path.join(folder, "sent.hex")
    with open(path) as f:
        lines = f.read().splitlines()
    extra = []
    for line in lines:
        fields = line.split()
        if line.startswith("#") or (int(fields[0], 16) >> 12) != 2:
            continue
        tuser = (int(fields[0], 16) & 0xFFF) | (1 << 12)
        extra.append(f"{tuser:04x} {fields[1]} {fields[2]}")
    with open(path, "w") as f:
        f.write("\n".join(lines + extra) + "\n")


def measure(case, out, label):
    """Return one row per reuse packet of the case: label, tag, record, LLRs over and lanes."""
    recorder = Recorder()
    arith_track.detect = recorder.detect
    lm.Model.run = lambda model, *args, **kwargs: recorder.run(model, *args, **kwargs)
    try:
        case.emit(out)
    finally:
        arith_track.detect = MODEL_DETECT
        lm.Model.run = MODEL_RUN
    folder = os.path.join(out, case.name)
    _, tallies = probe_llr.check(folder, folder)
    rows = []
    for packet in recorder.models[-1].packets:
        tally = tallies.get(packet.tag)
        over = tally.over if tally else 0
        lanes = tally.lanes if tally else 0
        record = recorder.verdicts.get(id(packet.bank.reference)) if packet.bank else None
        rows.append((label(packet.tag), packet.tag, record, over, lanes))

    # Count the compute packet against the channel it was sent through as well
    if isinstance(case, gen_cases.SentCase):
        add_compute_channel(folder)
        _, tallies = probe_llr.check(folder, folder)
        tally = tallies.get(1)
        rows.append(("compute, against H", 1, None, tally.over if tally else 0, tally.lanes if tally else 0))
    return rows


def summarize(family, rows):
    groups = defaultdict(list)
    for label, _, record, over, lanes in rows:
        groups[label].append((record, over, lanes))
    for label, entries in groups.items():
        records = [r for r, _, _ in entries if r is not None and r["rho"] is not None]
        over = sum(o for _, o, _ in entries)
        lanes = sum(n for _, _, n in entries)
        text = f"residual: {family:38s} {label:19s}"

        # Count the packets that computed after an earlier trip ended their window
        computed = sum(r is None for r, _, _ in entries)
        if computed and not label.startswith("compute"):
            text += f" {computed} computed"
        if records:
            rhos = [r["rho"] for r in records]
            bins = sorted({r["bin"] for r in records})
            dxs = sorted({r["dx"] for r in records})
            derates = [r["derate"] for r in records if not r["trip"]]
            trips = sum(r["trip"] for r in records)
            cells = [r["cell"] for r in records]
            text += (f" rho {min(rhos):8.3g} to {max(rhos):8.3g}  bin {','.join(map(str, bins)):7s}"
                     f" d_x {','.join(map(str, dxs)):15s} cell {min(cells):8.3g} to {max(cells):8.3g}"
                     f" tripped {trips} of {len(records)}")
            if derates:
                text += f"  d {min(derates)} to {max(derates)}"
        text += f"  LLRs over {over} of {lanes}"
        print(text, flush=True)


def families():
    """Yield (family, cases, label of a packet by tag) for every reuse probe."""
    probes = gen_cases.soft_bit_probe_cases()

    def named(prefix):
        return [c for c in probes if c.name.startswith(prefix)]

    def packet(tag):
        return "compute" if tag == 1 else f"reuse tag {tag}"

    for prefix in ("probe_reuse_estimate_error_8x4_", "probe_reuse_estimate_error_one_",
                   "probe_reuse_unused_columns_8x4_", "probe_reuse_column_step_8x4_", "probe_reuse_band_step_8x4_",
                   "probe_reuse_band_step_one_", "probe_reuse_mix_8x4_", "probe_reuse_mix_one_",
                   "probe_reuse_clean_8x4_", "probe_reuse_clean_one_", "probe_reuse_gain_control_8x4_",
                   "probe_reuse_gain_control_one_"):
        yield prefix.rstrip("_"), named(prefix), packet
    for name in ("probe_reuse_gain_step_8x4", "probe_reuse_gain_step_one", "probe_reuse_gain_step_long_delay_8x4",
                 "probe_reuse_gain_step_long_delay_one", "probe_reuse_noise_rise_8x4", "probe_reuse_noise_rise_one",
                 "probe_reuse_one_stream_step_small", "probe_reuse_half_band_step_small"):
        yield name, named(name), packet

    # Group the stale packets by their drift
    def stale(tag):
        return "compute" if tag == 1 else STALE_KINDS[(tag - 2) % 4]

    for name in ("probe_stale_short_delay_reset_8x4", "probe_stale_long_delay_reset_8x4",
                 "probe_stale_short_delay_tight_8x4", "probe_stale_long_delay_tight_8x4"):
        yield name, named(name), stale

    # Sweep the estimation error at 8 x 4 over the same seeds
    for share in ERROR_SHARES:
        cases = [gen_cases.estimate_error_case(f"probe_reuse_estimate_error_8x4_{seed}", gen_cases.FULL, 8, 4,
                                               share=share) for seed in gen_cases.ESTIMATE_ERROR_SEEDS]
        yield f"estimate error n/{share} at 8 x 4", cases, packet


def main():
    here = os.path.dirname(os.path.abspath(__file__))
    parser = argparse.ArgumentParser(description="Print rho, its bin and d_x, the largest cell part against its "
                                                 "limit, the trips and the LLRs over the bound of every reuse "
                                                 "probe, from the model")
    parser.add_argument("--out", default=os.path.join(here, "..", "..", "build", "probe_residual"),
                        help="folder for the regenerated cases")
    parser.add_argument("--only", default="", help="families whose name contains this")
    args = parser.parse_args()
    for family, cases, label in families():
        if args.only not in family:
            continue
        rows = []
        for case in cases:
            # Keep the sweep apart from the committed cases of the same seeds
            rows += measure(case, os.path.join(args.out, family.replace(" ", "_").replace("/", "")), label)
        summarize(family, rows)
    return 0


if __name__ == "__main__":
    sys.exit(main())
