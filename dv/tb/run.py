#!/usr/bin/env python3
# Top-level testbench runner

import argparse
import concurrent.futures
import fnmatch
import hashlib
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

CONFIGS = {
    "2x2": dict(NUM_CHAINS=2, NUM_STREAMS=2, MAX_TONES=4096, NUM_RUS=1, WBUF_TONES=4096),
    "8x4": dict(NUM_CHAINS=8, NUM_STREAMS=4, MAX_TONES=4096, NUM_RUS=16, WBUF_TONES=4096),
    "small": dict(NUM_CHAINS=2, NUM_STREAMS=2, MAX_TONES=16, NUM_RUS=2, WBUF_TONES=16),
    "odd3": dict(NUM_CHAINS=4, NUM_STREAMS=3, MAX_TONES=32, NUM_RUS=4, WBUF_TONES=32),
    "odd1": dict(NUM_CHAINS=3, NUM_STREAMS=1, MAX_TONES=16, NUM_RUS=2, WBUF_TONES=16),
    "one": dict(NUM_CHAINS=1, NUM_STREAMS=1, MAX_TONES=16, NUM_RUS=2, WBUF_TONES=16),
    "wide2": dict(NUM_CHAINS=8, NUM_STREAMS=2, MAX_TONES=32, NUM_RUS=4, WBUF_TONES=32),
    "pnr": dict(NUM_CHAINS=8, NUM_STREAMS=4, MAX_TONES=4096, NUM_RUS=16, WBUF_TONES=1024),
}

DIRECTED = [
    ("2x2", "csr", "csr_patterns"),
    ("8x4", "csr", "csr_patterns"),
    ("2x2", "hard_reset", "hard_reset_mid_packet"),
    ("8x4", "hard_reset", "hard_reset_mid_packet"),
    ("2x2", "soft_reset", "soft_reset_mid_packet"),
    ("8x4", "soft_reset", "soft_reset_mid_packet"),
    ("2x2", "malformed", "malformed_light_backpressure"),
    ("8x4", "malformed", "malformed_light_backpressure"),
    ("2x2", "throughput", "throughput_ready_sink"),
    ("8x4", "throughput", "throughput_ready_sink"),
    ("2x2", "conservation", "conservation_mixed_policies"),
    ("8x4", "conservation", "conservation_mixed_policies"),
    ("8x4", "latency", "latency_full_packet"),
    ("2x2", "flush", "flush_open_packets"),
    ("8x4", "flush", "flush_open_packets"),
    ("2x2", "data_timeout", "data_timeout_idle"),
    ("8x4", "data_timeout", "data_timeout_idle"),
    ("2x2", "soft_reset_held", "soft_reset_sink_held"),
    ("8x4", "soft_reset_held", "soft_reset_sink_held"),
    ("2x2", "long_delay_discard", "long_delay_discard_sweep"),
    ("2x2", "reg_collisions", "reg_collisions_stall"),
    ("8x4", "reg_collisions", "reg_collisions_stall"),
    ("small", "reg_collisions", "reg_collisions_stall"),
    ("2x2", "reset_edges", "reset_edges_first_cycle"),
    ("8x4", "reset_edges", "reset_edges_first_cycle"),
    ("small", "reset_edges", "reset_edges_first_cycle"),
    ("2x2", "flush_boundary", "flush_boundary_handshake"),
    ("8x4", "flush_boundary", "flush_boundary_handshake"),
    ("small", "flush_boundary", "flush_boundary_handshake"),
    ("2x2", "snapshot_boundary", "snapshot_boundary_sweep"),
    ("8x4", "snapshot_boundary", "snapshot_boundary_sweep"),
    ("small", "snapshot_boundary", "snapshot_boundary_sweep"),
    ("2x2", "enable_in_flight", "enable_in_flight_cut"),
    ("8x4", "enable_in_flight", "enable_in_flight_cut"),
    ("small", "enable_in_flight", "enable_in_flight_cut"),
    ("2x2", "timeout_write", "timeout_write_open"),
    ("8x4", "timeout_write", "timeout_write_open"),
    ("small", "timeout_write", "timeout_write_open"),
    ("2x2", "reuse_fallback", "reuse_fallback_mismatch"),
    ("8x4", "reuse_fallback", "reuse_fallback_mismatch"),
    ("small", "reuse_fallback", "reuse_fallback_mismatch"),
    ("2x2", "reset_cuts", "reset_cuts_mid_action"),
    ("8x4", "reset_cuts", "reset_cuts_mid_action"),
    ("small", "reset_cuts", "reset_cuts_mid_action"),
    ("2x2", "tag_release", "tag_release_sweep"),
    ("8x4", "tag_release", "tag_release_sweep"),
    ("small", "tag_release", "tag_release_sweep"),
    ("2x2", "late_binding", "late_binding_sweep"),
    ("8x4", "late_binding", "late_binding_sweep"),
    ("small", "late_binding", "late_binding_sweep"),
    ("2x2", "counter_merge", "counter_merge_lanes"),
    ("8x4", "counter_merge", "counter_merge_lanes"),
    ("small", "counter_merge", "counter_merge_lanes"),
    ("2x2", "intake_writes", "intake_writes_handshake"),
    ("8x4", "intake_writes", "intake_writes_handshake"),
    ("small", "intake_writes", "intake_writes_handshake"),
    ("2x2", "port_timing", "port_timing_counters"),
    ("small", "port_timing", "port_timing_counters"),
    ("2x2", "stale_build", "stale_build_table_write"),
    ("2x2", "enable_waits", "enable_waits_boundaries"),
    ("8x4", "enable_waits", "enable_waits_boundaries"),
    ("small", "enable_waits", "enable_waits_boundaries"),
    ("2x2", "irq_flags", "irq_flags_each_bit"),
    ("8x4", "irq_flags", "irq_flags_each_bit"),
    ("small", "irq_flags", "irq_flags_each_bit"),
    ("2x2", "reset_window", "reset_window_reuse"),
    ("8x4", "reset_window", "reset_window_reuse"),
    ("small", "reset_window", "reset_window_reuse"),
    ("odd3", "csr", "csr_patterns"),
    ("odd1", "csr", "csr_patterns"),
    ("odd3", "malformed", "malformed_light_backpressure"),
    ("odd3", "conservation", "conservation_mixed_policies"),
    ("odd1", "conservation", "conservation_mixed_policies"),
    ("one", "csr", "csr_patterns"),
    ("wide2", "csr", "csr_patterns"),
    ("one", "conservation", "conservation_mixed_policies"),
    ("wide2", "conservation", "conservation_mixed_policies"),
    ("wide2", "malformed", "malformed_light_backpressure"),
    ("one", "malformed", "malformed_light_backpressure"),
    ("one", "flush", "flush_open_packets"),
    ("wide2", "flush", "flush_open_packets"),
    ("one", "hard_reset", "hard_reset_mid_packet"),
    ("one", "flush_desc_error", "flush_desc_error_held_sink"),
    ("wide2", "flush_desc_error", "flush_desc_error_held_sink"),
    ("small", "flush_desc_error", "flush_desc_error_held_sink"),
    ("one", "flush_leftover", "flush_leftover_upstream"),
    ("8x4", "flush_leftover", "flush_leftover_upstream"),
    ("one", "contexts_timing", "contexts_timing_handshake"),
    ("one", "recover_unclean_flush", "recover_unclean_flush_window"),
    ("2x2", "recover_unclean_flush", "recover_unclean_flush_window"),
    ("one", "recover_unclean_soft_reset", "recover_unclean_soft_reset_window"),
    ("2x2", "recover_unclean_soft_reset", "recover_unclean_soft_reset_window"),
    ("one", "reset_verdict", "reset_verdict_sweep"),
    ("2x2", "reset_verdict", "reset_verdict_sweep"),
    ("one", "reset_held", "reset_held_upstream"),
    ("2x2", "reset_held", "reset_held_upstream"),
    ("one", "idle_build", "idle_build_every_kind"),
    ("2x2", "idle_build", "idle_build_every_kind"),
]

# Random seeds of every run, generated by the model at run time
RANDOM = [
    "random_mixed_policies_1",
    "random_long_delay_1",
    "random_mixed_rus_1",
    "random_backpressure_1",
    "random_framing_errors_1",
    "random_saturation_1",
    "random_aborted_builds_1",
    "random_small_1",
    "random_odd3_1",
    "random_odd1_1",
    "random_odd3_11",
    "random_odd3_12",
    "random_one_1",
    "random_wide2_1",
    "random_tag_reuse_1",
    "random_ld_faults_1",
    "random_data_stall_1",
    "random_data_stall_115",
    "random_data_stall_small_1",
    "random_data_stall_8x4_1",
    "random_tag_leave_small_1",
    "random_tag_leave_small_2",
    "random_tag_leave_8x4_1",
]

# Profiles that run on a build of their own instead of 8x4
SEED_BUILDS = {"small": "small", "odd3": "odd3", "odd1": "odd1", "one": "one", "wide2": "wide2",
               "tag_reuse": "2x2", "ld_faults": "pnr", "data_stall": "2x2", "data_stall_small": "small",
               "tag_leave_small": "small"}

META_KEYS = ("num_chains", "num_streams", "max_tones", "num_rus", "wbuf_tones")


def read_list(path, root):
    # Expand a file list with nested -f entries
    files = []
    for line in pathlib.Path(path).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith("#"):
            continue
        if line.startswith("-f "):
            files += read_list(root / line[3:].strip(), root)
        else:
            files.append(str(root / line))
    return files


def config_of_seed(seed):
    # Run a sized profile on its own build and every other profile at 8x4
    profile = seed[len("random_"):].rpartition("_")[0]
    return SEED_BUILDS.get(profile, "8x4")


def case_meta(folder):
    meta = {}
    for line in (folder / "meta.txt").read_text().splitlines():
        if "=" in line and not line.startswith("#"):
            key, value = line.split("=", 1)
            meta[key.strip()] = value.strip()
    return meta


def config_of_case(folder):
    meta = case_meta(folder)
    sizes = dict(zip(CONFIGS["8x4"].keys(), (int(meta.get(k, 0)) for k in META_KEYS)))
    for name, params in CONFIGS.items():
        if params == sizes:
            return name
    name = "{NUM_CHAINS}x{NUM_STREAMS}_{MAX_TONES}_{NUM_RUS}_{WBUF_TONES}".format(**sizes)
    CONFIGS[name] = sizes
    return name


def build_size(config):
    # Rank a configuration by the size of its datapath and its buffers
    params = CONFIGS[config]
    return params["NUM_CHAINS"] * params["NUM_STREAMS"], params["MAX_TONES"], params["WBUF_TONES"]


def tb_sources(rtl_root, file_list):
    # Collect the RTL and testbench files of a build
    sources = []
    if file_list:
        sources += read_list(file_list, rtl_root)
    else:
        if (rtl_root / "rtl/macros.f").exists():
            sources += read_list(rtl_root / "rtl/macros.f", rtl_root)
        sources += read_list(rtl_root / "rtl/lgm.f", rtl_root)
    sources += read_list(ROOT / "dv/tb/lgm_tb.f", ROOT)
    return sources


def config_params(config):
    return ["-G{}={}".format(k, v) for k, v in CONFIGS[config].items()]


def verilator_command(target, build_jobs):
    # Keep $error and $fatal at elaboration errors, because -Wno-fatal would let the build go on
    return ["verilator", "--binary", "--timing", "--assert", "--timescale", "1ps/1ps",
            "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
            "-Werror-USERERROR", "-Werror-USERFATAL",
            "-j", str(build_jobs), "-I" + str(ROOT / "dv/tb"), "--top-module", "lgm_tb_top",
            "--Mdir", str(target / "obj"), "-o", "sim"]


def compile_config(command, config, target, rtl_root, text):
    # Run one Verilator build and log it in the build folder
    print("build {}: {}".format(config, text), flush=True)
    started = time.time()
    with open(target / "build.log", "w") as log:
        result = subprocess.run(command, cwd=rtl_root, stdout=log, stderr=subprocess.STDOUT)
    print("build {}: {} in {:.0f} s".format(config, "done" if result.returncode == 0 else "FAILED",
                                           time.time() - started), flush=True)
    return result.returncode == 0


def build(config, build_dir, rtl_root, file_list, build_jobs):
    # Compile one configuration of the testbench
    target = build_dir / config
    target.mkdir(parents=True, exist_ok=True)
    command = verilator_command(target, build_jobs) + config_params(config) + tb_sources(rtl_root, file_list)
    return compile_config(command, config, target, rtl_root, "verilator")


def run_one(config, plusargs, out, build_dir, seed, watchdog):
    # Run one test and return its verdict with the first error
    out.mkdir(parents=True, exist_ok=True)
    number = int(hashlib.sha256(seed.encode()).hexdigest()[:7], 16) + 1
    command = [str(build_dir / config / "obj" / "sim"), "+seed=" + seed, "+out=" + str(out),
               "+verilator+rand+reset+2", "+verilator+seed+{}".format(number)] + plusargs
    if watchdog:
        command.append("+watchdog={}".format(watchdog))
    started = time.time()
    with open(out / "sim.log", "w") as log:
        result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    text = (out / "sim.log").read_text(errors="replace")
    passed = result.returncode == 0 and "] PASS" in text
    first = next((l.strip() for l in text.splitlines() if "FAIL" in l or "%Error" in l), "")
    if not passed and not first:
        first = "exit code {}".format(result.returncode)
    return passed, first, time.time() - started, out / "sim.log"


def run_probe(case_run, folder, out):
    # Check a probe case's dumped LLRs against the float64 MMSE once its run has ended
    case_run.result()
    started = time.time()
    log_path = out / "probe.log"
    if not (out / "llr_seen.hex").exists():
        return False, "no LLR dump from the case run", time.time() - started, log_path
    with open(log_path, "w") as log:
        result = subprocess.run([sys.executable, str(ROOT / "dv/model/probe_llr.py"), "--case", str(folder),
                                 "--dumps", str(out)], cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    text = log_path.read_text(errors="replace")

    # Report the closing count of LLRs over the bound, pass or fail
    closing = "probe: {} ".format(folder.name)
    first = next((l.strip() for l in reversed(text.splitlines()) if l.startswith(closing)), "")
    if result.returncode != 0 and not first:
        first = "exit code {}".format(result.returncode)
    return result.returncode == 0, first, time.time() - started, log_path


def generate_random(seed, cases):
    # Write one random case folder with the model's expected outputs
    cases.mkdir(parents=True, exist_ok=True)
    log_path = cases / (seed + ".log")
    with open(log_path, "w") as log:
        result = subprocess.run([sys.executable, str(ROOT / "dv/model/gen_random.py"), seed, "--out", str(cases)],
                                cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    return result.returncode == 0, log_path


def run_random(generated, config, plusargs, out, build_dir, seed, watchdog):
    # Wait for the seed's case folder, then run it like a committed case
    started = time.time()
    ok, log_path = generated.result()
    if not ok:
        return False, "model generation failed, see {}".format(log_path), time.time() - started, log_path
    return run_one(config, plusargs, out, build_dir, seed, watchdog)


def known_failure(probe, first, listing):
    # A listed run counts as known only when it ran, and a probe only with the count it is listed with
    if first.startswith("build failed") or first.startswith("no LLR dump"):
        return False
    if not probe:
        return True
    seen = re.search(r" FAIL, (\d+) of \d+ LLRs over the bound", first)
    if not seen:
        return False
    listed = re.match(r"(\d+) LLRs? over", listing)
    return listed is None or int(listed.group(1)) == int(seen.group(1))


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                name, _, reason = line.strip().partition(" ")
                known[name] = reason.strip()
    return known


def main():
    parser = argparse.ArgumentParser(description="Build and run the top-level testbench")
    parser.add_argument("--build", default=str(ROOT / "build/tb"), help="build folder")
    parser.add_argument("--rtl-root", default=str(ROOT), help="checkout that holds rtl/")
    parser.add_argument("--file-list", default="", help="RTL file list to use instead of rtl/macros.f and rtl/lgm.f")
    parser.add_argument("--only", nargs="*", default=[], help="run names to keep, for example 2x2/csr")
    parser.add_argument("--seed", default="", help="seed name for every run")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=0, help="Verilator build jobs, 0 for all cores")
    parser.add_argument("--watchdog", type=int, default=0, help="idle cycles before a run fails")
    parser.add_argument("--no-cases", action="store_true", help="skip the model cases")
    parser.add_argument("--cases", default=str(ROOT / "dv/tests/cases"), help="folder of model cases")
    parser.add_argument("--random", nargs="*", default=None, help="random seed names instead of the fixed list")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build).resolve()
    rtl_root = pathlib.Path(args.rtl_root).resolve()

    # Collect the runs
    runs = [("{}/{}".format(c, t), c, ["+test=" + t], build_dir / c / "runs" / t, seed) for c, t, seed in DIRECTED]
    probes = {}
    if not args.no_cases:
        for folder in sorted(pathlib.Path(args.cases).resolve().glob("*/meta.txt")):
            folder = folder.parent
            # Skip unit-level cases, which carry no top-level streams
            if not all((folder / name).exists() for name in ("desc.hex", "chest.hex", "data.hex", "llr_exp.hex")):
                continue
            config = config_of_case(folder)
            runs.append(("{}/case/{}".format(config, folder.name), config,
                         ["+case=" + str(folder)], build_dir / "dumps" / folder.name,
                         folder.name))
            # Follow a probe case's run with its float check
            if "probe" in case_meta(folder):
                name = "{}/probe/{}".format(config, folder.name)
                probes[name] = ("{}/case/{}".format(config, folder.name), folder)
                runs.append((name, config, [], build_dir / "dumps" / folder.name, folder.name))
    random_cases = build_dir / "random" / "cases"
    for seed in RANDOM if args.random is None else args.random:
        config = config_of_seed(seed)
        runs.append(("{}/random/{}".format(config, seed), config, ["+case=" + str(random_cases / seed)],
                     build_dir / "dumps" / seed, seed))
    if args.only:
        kept = {r[0] for r in runs
                if any(r[0] == o or r[0].startswith(o + "/") or fnmatch.fnmatch(r[0], o) for o in args.only)}
        kept |= {probes[name][0] for name in kept if name in probes}
        runs = [r for r in runs if r[0] in kept]
    known = read_known(ROOT / "dv/known_issues.txt")

    # Generate the random cases while the builds run
    generator = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs))
    generated = {r[0]: generator.submit(generate_random, r[4], random_cases)
                 for r in runs if "/random/" in r[0]}

    # Build each configuration once, the largest first, and start its runs when it is built.
    # Each build runs on --build-jobs cores, so only as many builds run at once as fit the cores.
    configs = sorted({r[1] for r in runs}, key=build_size, reverse=True)
    cores = len(os.sched_getaffinity(0))
    builds_at_once = max(1, cores // args.build_jobs) if args.build_jobs else len(configs)
    runs_of = {config: [r for r in runs if r[1] == config] for config in configs}
    passed = failed = listed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=min(builds_at_once, len(configs) or 1)) as builder:

        def build_then_start(config):
            if not build(config, build_dir, rtl_root, args.file_list, args.build_jobs):
                return None
            started = {}
            for name, _config, plusargs, out, seed in runs_of[config]:
                seed = args.seed or seed
                if name in generated:
                    started[name] = pool.submit(run_random, generated[name], config, plusargs, out, build_dir,
                                                seed, args.watchdog)
                elif name in probes:
                    case_name, folder = probes[name]
                    started[name] = pool.submit(run_probe, started[case_name], folder, out)
                else:
                    started[name] = pool.submit(run_one, config, plusargs, out, build_dir, seed, args.watchdog)
            return started

        launched = {config: builder.submit(build_then_start, config) for config in configs}

        # Report in list order
        for name, config, _, _, _ in runs:
            started = launched[config].result()
            if started is None:
                ok, first, seconds, log = False, "build failed, see {}".format(build_dir / config / "build.log"), 0, ""
            else:
                ok, first, seconds, log = started[name].result()
            key = "tb/" + name
            if key in known and not ok and not known_failure(name in probes, first, known[key]):
                failed += 1
                print("FAIL  {:40s} {:6.1f} s  {} (listed as: {})".format(name, seconds, first, known[key]),
                      flush=True)
            elif key in known and not ok:
                listed += 1
                print("KNOWN {:40s} {}".format(name, known[key]), flush=True)
                if name in probes:
                    print("      {}".format(first), flush=True)
            elif ok:
                passed += 1
                note = " (listed in known_issues.txt)" if key in known else ""
                if name in probes:
                    note += "  " + first
                print("PASS  {:40s} {:6.1f} s{}".format(name, seconds, note), flush=True)
            else:
                failed += 1
                print("FAIL  {:40s} {:6.1f} s  {}".format(name, seconds, first), flush=True)
                if log:
                    print("      log: {}".format(log), flush=True)
    generator.shutdown()
    if listed:
        print("{} known".format(listed))
    print("{} passed, {} failed".format(passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
