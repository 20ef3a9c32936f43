#!/usr/bin/env python3
# Test runner
"""Run the unit, model and top-level test suites and print one closing count."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[1]
KNOWN = ROOT / "dv/known_issues.txt"

# Exit codes of a test that did not build or ran out of wall-clock time
BUILD_FAILED = 3
TIMED_OUT = 4

# Test name, suite and command; {build} is the build folder of the run
TESTS = [
    ("model_selftest", "model", ["{python}", "dv/model/selftest.py"]),
    ("model_cond_equal_basis", "model", ["{python}", "dv/model/inv_corners.py", "--case", "cond_equal_basis"]),
    ("model_singular_low_load", "model", ["{python}", "dv/model/inv_corners.py", "--case", "singular_low_load"]),
    ("model_equal_columns_load", "model", ["{python}", "dv/model/inv_corners.py", "--case", "equal_columns_load"]),
    ("model_chosen_channels", "model", ["{python}", "dv/model/inv_corners.py", "--case", "chosen_channels"]),
    ("model_one_stream", "model", ["{python}", "dv/model/inv_corners.py", "--case", "one_stream"]),
    ("unit_common", "unit", ["{python}", "dv/unit/common/run_unit.py", "--build", "{build}/unit_common"]),
    # Slowest first, as they run in parallel
    ("unit_wgen", "unit", ["{python}", "dv/unit/wgen/run_wgen.py", "--build", "{build}/unit_wgen"]),
    ("unit_front", "unit", ["{python}", "dv/unit/front/run_front.py", "--build-dir", "{build}/unit_front"]),
    ("unit_back", "unit", ["{python}", "dv/unit/back/run_back.py", "--build", "{build}/unit_back"]),
    ("unit_seq", "unit", ["{python}", "dv/unit/seq/run_seq.py", "--build", "{build}/unit_seq",
                          "--seeds", "1", "2", "--size", "unit", "small", "--small-seeds", "1"]),
    ("unit_inv", "unit", ["{python}", "dv/unit/inv/run_inv.py", "--build", "{build}/unit_inv"]),
    ("unit_track", "unit", [
        ["{python}", "dv/unit/track/gen_track_cases.py", "--out", "{build}/unit_track/case"],
        ["{python}", "dv/unit/track/ref_track_model.py", "--case", "{build}/unit_track/case"],
        ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Mdir", "{build}/unit_track/obj",
         "-f", "rtl/macros.f", "rtl/lgm_pkg.sv", "-f", "rtl/common.f", "rtl/track/lgm_track_pkg.sv",
         "rtl/track/lgm_track_ref.sv", "rtl/track/lgm_track_lane.sv",
         "rtl/track/lgm_track_total.sv", "rtl/track/lgm_track_sum.sv", "rtl/track/lgm_track_scale.sv",
         "rtl/track/lgm_track_decide.sv", "rtl/track/lgm_track_derate.sv", "rtl/track/lgm_track_residual.sv",
         "rtl/track/lgm_track_cell_cut.sv", "rtl/track/lgm_track_cell_band.sv", "rtl/track/lgm_track_cells.sv",
         "rtl/track/lgm_track_verdict.sv", "rtl/track/lgm_track.sv", "dv/checkers/lgm_track_checker.sv",
         "dv/checkers/lgm_track_residual_checker.sv",
         "dv/checkers/lgm_track_cells_checker.sv",
         "dv/unit/track/lgm_track_tb.sv", "--top-module", "lgm_track_tb"],
        ["{build}/unit_track/obj/Vlgm_track_tb", "+case={build}/unit_track/case",
         "+expected=verdict_model.txt"]]),
    ("unit_track_2x2", "unit", [
        ["{python}", "dv/unit/track/gen_track_cases.py", "--chains", "2", "--streams", "2",
         "--out", "{build}/unit_track_2x2/case"],
        ["{python}", "dv/unit/track/ref_track_model.py", "--case", "{build}/unit_track_2x2/case"],
        ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-GNUM_CHAINS=2", "-GNUM_STREAMS=2",
         "-Mdir", "{build}/unit_track_2x2/obj", "-f", "rtl/macros.f", "rtl/lgm_pkg.sv", "-f", "rtl/common.f",
         "rtl/track/lgm_track_pkg.sv", "rtl/track/lgm_track_ref.sv", "rtl/track/lgm_track_lane.sv",
         "rtl/track/lgm_track_total.sv", "rtl/track/lgm_track_sum.sv", "rtl/track/lgm_track_scale.sv",
         "rtl/track/lgm_track_decide.sv", "rtl/track/lgm_track_derate.sv", "rtl/track/lgm_track_residual.sv",
         "rtl/track/lgm_track_cell_cut.sv", "rtl/track/lgm_track_cell_band.sv", "rtl/track/lgm_track_cells.sv",
         "rtl/track/lgm_track_verdict.sv", "rtl/track/lgm_track.sv",
         "dv/checkers/lgm_track_checker.sv", "dv/checkers/lgm_track_residual_checker.sv",
         "dv/checkers/lgm_track_cells_checker.sv",
         "dv/unit/track/lgm_track_tb.sv", "--top-module", "lgm_track_tb"],
        ["{build}/unit_track_2x2/obj/Vlgm_track_tb", "+case={build}/unit_track_2x2/case",
         "+expected=verdict_model.txt"]]),
    ("unit_csr", "unit", [
        ["verilator", "--binary", "--timing", "--assert", "-j", "2", "-Mdir", "{build}/unit_csr",
         "rtl/lgm_pkg.sv", "rtl/csr/lgm_regs_pkg.sv", "rtl/csr/lgm_csr.sv", "dv/unit/csr/lgm_csr_tb.sv",
         "--top-module", "lgm_csr_tb"],
        ["{build}/unit_csr/Vlgm_csr_tb"]]),
    ("top", "top", ["{python}", "dv/tb/run.py", "--build", "{build}/tb"]),
]
DEFAULT_SUITES = ("model", "unit", "top")


def known_failures():
    """Return the names listed as known failures."""
    names = set()
    if KNOWN.exists():
        for line in KNOWN.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                names.add(line.split()[0].rstrip(":"))
    return names


def run_test(name, commands, build):
    """Run the commands of one test and return the last result with its output, stop and time."""
    if isinstance(commands[0], str):
        commands = [commands]
    started = time.time()
    output = ""
    stop = "run"
    for step, command in enumerate(commands):
        command = [part.format(python=sys.executable, build=build) for part in command]
        print(f"run_tests: {name}: {' '.join(command)}", flush=True)
        result = subprocess.run(command, cwd=ROOT, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        output += result.stdout
        if result.returncode != 0:
            # Every command before the last of a list builds the test, and a runner of
            # its own gives the reason in its exit code
            runner = len(commands) == 1
            if step < len(commands) - 1 or (runner and result.returncode == BUILD_FAILED):
                stop = "build"
            elif runner and result.returncode == TIMED_OUT:
                stop = "time"
            break
    (build / f"{name}.log").write_text(output)
    result.stdout = output
    return result, stop, time.time() - started


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--suite", action="append", help="suites to run (model, unit, top)")
    parser.add_argument("--only", action="append", help="test names to run")
    parser.add_argument("--jobs", type=int, default=0,
                        help="tests run at once, half the usable cores when 0")
    args = parser.parse_args()
    build = pathlib.Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    suites = args.suite or DEFAULT_SUITES
    selected = [test for test in TESTS
                if (args.only and test[0] in args.only) or (not args.only and test[1] in suites)]
    if args.only and len(selected) != len(args.only):
        print(f"run_tests: unknown test in {args.only}")
        return 2
    known = known_failures()

    # Run the selected tests in parallel and report them in list order
    jobs = args.jobs or max(1, len(os.sched_getaffinity(0)) // 2)
    passed = failed = 0
    stops = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        outcomes = [pool.submit(run_test, name, commands, build) for name, _suite, commands in selected]
        for (name, _suite, _commands), outcome in zip(selected, outcomes):
            result, stop, elapsed = outcome.result()
            log_path = build / f"{name}.log"
            closing = re.findall(r"^(\d+) passed, (\d+) failed", result.stdout, re.M)
            failed_before = failed

            # Fold a runner's own counts in; otherwise count the run once
            if closing:
                sub_passed, sub_failed = (int(value) for value in closing[-1])
                passed += sub_passed
                failed += sub_failed
                if result.returncode != 0 and sub_failed == 0:
                    failed += 1
                verdict = f"{sub_passed} passed, {sub_failed} failed, exit {result.returncode}"
            elif result.returncode == 0:
                passed += 1
                verdict = "PASS"
            elif name in known:
                verdict = "KNOWN (listed in dv/known_issues.txt)"
            else:
                failed += 1
                verdict = f"FAIL (exit {result.returncode}, log {log_path})"
                print("\n".join(result.stdout.splitlines()[-15:]))
            print(f"run_tests: {name}: {verdict} in {elapsed:.0f} s", flush=True)
            if failed > failed_before:
                stops.append(stop)
                if stop != "run":
                    print(f"run_tests: {name} stopped at {stop}", flush=True)

    print(f"{passed} passed, {failed} failed")
    if "build" in stops:
        return BUILD_FAILED
    if stops and all(stop == "time" for stop in stops):
        return TIMED_OUT
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
