#!/usr/bin/env python3
# Recovery after malformed input
import argparse
import importlib.util
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TARGET = 64
DIRECTED_KINDS = ("malformed", "data_timeout", "recover_unclean_flush", "recover_unclean_soft_reset")
LINE = re.compile(r"recovery( control)?: tag (\d+) first estimate beat taken after (\d+) cycles \((.*)\)")


def load_runner():
    spec = importlib.util.spec_from_file_location("lgm_tb_run", ROOT / "dv/tb/run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def recovery_runs(runner, cases):
    """Name every directed test and case folder that measures recovery, with its log."""
    runs = [("{}/{}".format(config, kind), pathlib.Path(config) / "runs" / kind)
            for config, kind, _ in runner.DIRECTED if kind in DIRECTED_KINDS]
    for meta in sorted(cases.glob("*/meta.txt")):
        text = meta.read_text()
        if "recovery_tag=" in text or "recovery_control_tag=" in text:
            config = runner.config_of_case(meta.parent)
            runs.append(("{}/case/{}".format(config, meta.parent.name), pathlib.Path("dumps") / meta.parent.name))
    return runs


def main():
    parser = argparse.ArgumentParser(description="Measure the cycles to the next packet after malformed input")
    parser.add_argument("--build", default=str(ROOT / "build/recovery"), help="build folder")
    parser.add_argument("--rtl-root", default=str(ROOT), help="checkout that holds rtl/")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build-jobs", type=int, default=0, help="Verilator build jobs, 0 for all cores")
    parser.add_argument("--report-only", action="store_true", help="read the logs of an earlier run")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build).resolve()
    runner = load_runner()
    runs = recovery_runs(runner, ROOT / "dv/tests/cases")

    # Run the tests through the top-level runner
    runs_failed = False
    if not args.report_only:
        sys.argv = [sys.argv[0], "--build", str(build_dir), "--rtl-root", args.rtl_root, "--jobs", str(args.jobs),
                    "--build-jobs", str(args.build_jobs), "--only"] + [name for name, _ in runs]
        print("recovery: running {} tests".format(len(runs)), flush=True)
        runs_failed = runner.main() != 0

    # Collect every measurement
    passed = failed = 0
    worst = None
    print("{:44s} {:>6s}  {}".format("run", "cycles", "packet"))
    for name, log in runs:
        path = build_dir / log / "sim.log"
        found = LINE.findall(path.read_text(errors="replace")) if path.exists() else []
        if not found:
            print("{:44s} {:>6s}  FAIL no measurement in {}".format(name, "-", path))
            failed += 1
            continue
        for control, tag, cycles, what in found:
            cycles = int(cycles)
            print("{:44s} {:6d}  tag {} after {}{}".format(name, cycles, tag, what, ", control" if control else ""))
            if control:
                continue
            if worst is None or cycles > worst[0]:
                worst = (cycles, name, what)

    # Compare the worst with the target
    if worst is not None:
        verdict = "PASS" if worst[0] <= TARGET else "FAIL"
        print("recovery: worst {} cycles ({}, {}), target {}: {}".format(worst[0], worst[1], worst[2], TARGET,
                                                                       verdict))
        if verdict == "PASS":
            passed += 1
        else:
            failed += 1
    if runs_failed:
        print("recovery: some runs failed, see the runner's lines above")
        failed += 1
    print("{} passed, {} failed".format(passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
