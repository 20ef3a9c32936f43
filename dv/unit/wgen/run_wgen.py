#!/usr/bin/env python3
# Weight generator unit test runner
import argparse
import os
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
SOURCES = ["rtl/lgm_pkg.sv", "rtl/ingest/lgm_front_pkg.sv", "-f", "rtl/common.f", "-f",
           "rtl/macros.f", "rtl/wgen/lgm_wgen_pkg.sv", "rtl/wgen/lgm_wgen_lane.sv",
           "rtl/wgen/lgm_wgen_weights.sv", "rtl/wgen/lgm_wgen_stream.sv", "rtl/wgen/lgm_wgen.sv",
           "dv/checkers/lgm_wgen_checker.sv", "dv/unit/common/lgm_unit_pkg.sv",
           "dv/unit/wgen/tb_lgm_wgen.sv"]
BUILD_FAILED = 3

# Test name: vector seed, slot count, top parameters
TESTS = {
    "wgen_8x4": ("wgen_mixed", 3000, 8, 4),
    "wgen_2x2": ("wgen_small", 1000, 2, 2),
}


def run(label, command):
    print(f"run_wgen: {label}", flush=True)
    return subprocess.run(command, cwd=ROOT).returncode


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "unit"))
    parser.add_argument("tests", nargs="*", help="test names, all when none")
    args = parser.parse_args()

    failed = []
    unbuilt = []
    stop_at_fail = os.environ.get("LGM_STOP_AT_FAIL") == "1"
    for name in args.tests or sorted(TESTS):
        # Stop at the first failure when asked, as a mutant run needs only one
        if stop_at_fail and failed:
            break
        seed, slots, chains, streams = TESTS[name]
        work = os.path.join(os.path.abspath(args.build), name)
        vectors = os.path.join(work, "vectors")
        model_vectors = os.path.join(work, "vectors_model")
        os.makedirs(work, exist_ok=True)

        # Generate the vectors, build and run
        steps = [
            ("generating vectors for " + name, [sys.executable, "dv/unit/wgen/gen_wgen_vectors.py", "--out", vectors, "--seed", seed,
             "--slots", str(slots), "--chains", str(chains), "--streams", str(streams)]),
            ("building " + name, ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
             "-Werror-USERERROR", "-Werror-USERFATAL", "-j", "2", "-O2",
             "--timescale", "1ns/1ps", "--Mdir", work, "--top-module", "tb_lgm_wgen", "-o",
             "tb_lgm_wgen", f"-GNUM_CHAINS={chains}", f"-GNUM_STREAMS={streams}"] + SOURCES),
            ("running " + name, [os.path.join(work, "tb_lgm_wgen"), f"+vectors={vectors}"]),
            ("running " + name + " against the model's words", [os.path.join(work, "tb_lgm_wgen"),
             f"+vectors={model_vectors}"]),
        ]
        model = ("computing the model's words for " + name, [sys.executable, "dv/unit/wgen/ref_wgen_model.py",
                 "--vectors", vectors, "--out", model_vectors, "--chains", str(chains), "--streams", str(streams)])
        steps.insert(1, model)

        # A difference between the model and the generator is reported, and the runs go on
        for label, step in steps:
            if run(label, step) != 0:
                failed.append(name)
                if step is model[1]:
                    continue
                if not label.startswith("running"):
                    unbuilt.append(name)
                break

    for name in sorted(set(failed)):
        print(f"run_wgen: FAIL {name}" + (" (did not build)" if name in unbuilt else ""))
    print("run_wgen: " + ("FAIL" if failed else "PASS"))
    if unbuilt:
        return BUILD_FAILED
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
