#!/usr/bin/env python3
# Proof properties in the sequencer unit testbench
import argparse
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.dont_write_bytecode = True
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "seq"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "back"))

import run_back  # noqa: E402
import run_seq  # noqa: E402

PROPS = ["dv/formal/lgm_formal_ru_track.sv", "dv/checkers/lgm_formal_props.sv",
         "dv/checkers/lgm_formal_wbuf_props.sv", "dv/checkers/lgm_formal_drop_props.sv"]
BACK_PROPS = ["dv/formal/lgm_formal_back_pkg.sv", "dv/checkers/lgm_formal_back_props.sv"]
COVERS = ["cover_packet", "cover_malformed", "cover_flush_close", "cover_recover_weights",
          "cover_recover_tone", "cover_short_trip", "cover_short_rebind", "cover_long_trip",
          "cover_long_handover"]


def build(build_dir):
    # Add the property checkers to the unit file list
    file_list = os.path.join(build_dir, "tb_lgm_seq_props.f")
    with open(os.path.join(ROOT, "dv", "unit", "seq", "tb_lgm_seq.f")) as handle:
        entries = [line.strip() for line in handle if line.strip()]
    top = entries.pop()
    with open(file_list, "w") as handle:
        handle.write("\n".join(entries + PROPS + [top]) + "\n")

    obj = os.path.join(build_dir, "obj_props")
    print(f"build: unit testbench with the proof properties into {obj}", flush=True)
    log = os.path.join(build_dir, "build_props.log")
    return run_seq.verilate(ROOT, obj, log, file_list, ["--coverage-user"])


def read_covers(path, hits):
    # Add the hit counts of the cover properties in one coverage file
    if not os.path.exists(path):
        return False
    with open(path, errors="replace") as handle:
        for line in handle:
            match = re.search(r"lgm_formal_props\.(cover_\w+)'\s+(\d+)", line)
            if match and match.group(1) in hits:
                hits[match.group(1)] += int(match.group(2))
    return True


def run_back_tests(build_dir):
    # Build the back-end unit testbench with the back-end properties and run its cases
    failed = []
    built = {}
    for name, (case, chains, streams) in run_back.TESTS.items():
        case_dir = os.path.join(build_dir, "back_cases", name)
        print(f"back: generating {name}", flush=True)
        generator = [sys.executable, "dv/unit/back/gen_back.py", "--case", case, "--out", case_dir,
                     "--chains", str(chains), "--streams", str(streams)]
        if subprocess.run(generator, cwd=ROOT).returncode != 0:
            failed.append(name)
            continue

        config = f"back_{chains}x{streams}"
        obj = os.path.join(build_dir, config)
        if config not in built:
            print(f"build: back-end testbench {chains}x{streams} with the proof properties", flush=True)
            log = os.path.join(build_dir, f"build_{config}.log")
            with open(log, "w") as out:
                built[config] = subprocess.run(run_back.back_command(obj, chains, streams, BACK_PROPS), cwd=ROOT,
                                               stdout=out, stderr=subprocess.STDOUT).returncode == 0
            if not built[config]:
                print(f"build: FAIL, see {log}", flush=True)
        if not built[config]:
            failed.append(name)
            continue

        with open(os.path.join(case_dir, "plusargs.txt")) as handle:
            plusargs = handle.read().split()
        log = os.path.join(build_dir, f"back_{name}.log")
        with open(log, "w") as out:
            result = subprocess.run([os.path.join(obj, "tb_lgm_back")] + plusargs, cwd=ROOT,
                                    stdout=out, stderr=subprocess.STDOUT)
        with open(log) as text:
            errors = [line for line in text if "lgm_formal_back_props" in line]
        passed = result.returncode == 0 and not errors
        for line in errors[:5]:
            print("    " + line.rstrip(), flush=True)
        print(f"{'PASS' if passed else 'FAIL'} back {name}", flush=True)
        if not passed:
            failed.append(name)
    return len(run_back.TESTS) - len(failed), len(failed)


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

    # Run each test in its own directory, where it leaves its cover counts
    tests = args.tests or run_seq.TESTS
    failed = 0
    hits = {name: 0 for name in COVERS}
    start = os.getcwd()
    for test in tests:
        for seed in args.seeds:
            run_dir = os.path.join(build_dir, "runs", f"{test}_seed{seed}")
            os.makedirs(run_dir, exist_ok=True)
            coverage = os.path.join(run_dir, "coverage.dat")
            if os.path.exists(coverage):
                os.remove(coverage)
            os.chdir(run_dir)
            try:
                passed, _late, log = run_seq.run(binary, build_dir, test, seed, args.timeout)
            finally:
                os.chdir(start)
            if not read_covers(coverage, hits):
                print(f"    no cover counts from {test} seed {seed}", flush=True)
                passed = False
            print(f"{'PASS' if passed else 'FAIL'} {test} seed {seed}", flush=True)
            failed += 0 if passed else 1
    runs = len(tests) * len(args.seeds)

    # Count a cover that no test reached as a failure
    missed = 0
    for name in COVERS:
        print(f"{'PASS' if hits[name] else 'FAIL'} {name} reached {hits[name]} times", flush=True)
        missed += 0 if hits[name] else 1
    back_passed, back_failed = run_back_tests(build_dir)
    passes = runs - failed + back_passed + len(COVERS) - missed
    failures = failed + back_failed + missed
    print(f"{passes} passed, {failures} failed", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
