#!/usr/bin/env python3
# Proof properties in the sequencer unit testbench
import argparse
import os
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "seq"))

import run_seq  # noqa: E402

PROPS = ["dv/checkers/lgm_formal_props.sv", "dv/checkers/lgm_formal_wbuf_props.sv"]


def build(build_dir):
    # Add the property checkers to the unit file list
    file_list = os.path.join(build_dir, "tb_lgm_seq_props.f")
    with open(os.path.join(ROOT, "dv", "unit", "seq", "tb_lgm_seq.f")) as handle:
        entries = [line.strip() for line in handle if line.strip()]
    top = entries.pop()
    with open(file_list, "w") as handle:
        handle.write("\n".join(entries + PROPS + [top]) + "\n")

    obj = os.path.join(build_dir, "obj_props")
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", "2",
        "-Wno-lint", "-Wno-style",
        "-f", file_list,
        "--top-module", "tb_lgm_seq",
        "-Mdir", obj, "-o", "tb_lgm_seq",
    ]
    print(f"build: unit testbench with the proof properties into {obj}", flush=True)
    log = os.path.join(build_dir, "build_props.log")
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"build: FAIL, see {log}", flush=True)
        return None
    return os.path.join(obj, "tb_lgm_seq")


def main():
    parser = argparse.ArgumentParser(description="Run the proof properties in simulation")
    parser.add_argument("tests", nargs="*", help="tests to run, all when none is named")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal", "sim"))
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--timeout", type=int, default=300)
    args = parser.parse_args()

    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)
    binary = build(build_dir)
    if binary is None:
        return 1

    tests = args.tests or run_seq.TESTS
    failed = 0
    for test in tests:
        for seed in args.seeds:
            passed, log = run_seq.run(binary, build_dir, test, seed, args.timeout)
            print(f"{'PASS' if passed else 'FAIL'} {test} seed {seed}", flush=True)
            failed += 0 if passed else 1
    runs = len(tests) * len(args.seeds)
    print(f"{runs - failed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
