#!/usr/bin/env python3
# Sequencer unit test runner
import argparse
import os
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD_FAILED = 3
TIMED_OUT = 4

TESTS = [
    "recompute_b2b",
    "rate",
    "malformed",
    "short_nw2_trip",
    "long_nw2",
    "long_nw16",
    "long_trip",
    "ctx_change_long",
    "unclean_opener",
    "fill_unclean",
    "fill_mismatch",
    "early_data",
    "est_dropout",
    "data_faults",
    "erased_reads",
    "flush_mid",
    "flush_long",
    "soft_reset_mid",
    "short_dual_trip",
    "short_handover_trip",
    "long_dual_trip",
    "flush_no_est",
    "data_before_desc",
    "flush_est_stop",
    "flush_est_stop_long",
    "flush_no_data",
    "ru_write_256",
    "ru_write_in_window",
    "ru_write_before_take",
    "ru_write_just_before_take",
    "ru_write_at_take",
    "ru_write_in_claim",
    "slot_build_hold",
    "mask_high_bits",
    "reset_tready",
    "data_timeout_exact",
    "ended_tag_est",
    "ended_tag_data",
    "ended_tag_full",
    "held_beat_closes_error",
    "idle_builds",
]

SIZES = {
    "unit": [],
    "small": ["-GMAX_TONES=16", "-GWBUF_TONES=16", "-GNUM_CHAINS=2", "-GNUM_STREAMS=2",
              "-GNUM_RUS=2"],
    "full": ["-GMAX_TONES=4096", "-GWBUF_TONES=4096", "-GNUM_CHAINS=8", "-GNUM_RUS=16"],
}


def verilate(source_root, obj, log, file_list, options):
    # Build the testbench from a file list and return its binary, or None when it does not build
    cmd = [
        "verilator", "--binary", "--timing", "--assert", "-j", "2",
        "-Wno-lint", "-Wno-style",
        "-f", file_list,
        "--top-module", "tb_lgm_seq",
        "-Mdir", obj, "-o", "tb_lgm_seq",
    ] + options
    with open(log, "w") as out:
        result = subprocess.run(cmd, cwd=source_root, stdout=out, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print(f"build: FAIL, see {log}", flush=True)
        return None
    return os.path.join(obj, "tb_lgm_seq")


def build(source_root, build_dir, size):
    obj = os.path.join(build_dir, "obj_" + size)
    print(f"build: {size} sizes into {obj}", flush=True)
    log = os.path.join(build_dir, f"build_{size}.log")
    return verilate(source_root, obj, log, "dv/unit/seq/tb_lgm_seq.f", SIZES[size])


def run(binary, build_dir, test, seed, timeout, size="unit"):
    name = test if size == "unit" else f"{test}_{size}"
    log = os.path.join(build_dir, f"{name}_seed{seed}.log")
    with open(log, "w") as out:
        try:
            result = subprocess.run([binary, f"+test={test}", f"+seed={seed}"],
                                    stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
            code = result.returncode
        except subprocess.TimeoutExpired:
            code = -1
    with open(log) as text:
        lines = text.read().splitlines()
    verdict = [line for line in lines if line.startswith(("PASS", "FAIL"))]
    passed = code == 0 and verdict and verdict[0].startswith("PASS")
    if code == -1:
        print(f"    wall-clock time-out after {timeout} s", flush=True)
    if not passed:
        errors = [line for line in lines if "ERROR" in line or "Error" in line]
        for line in errors[:5]:
            print("    " + line, flush=True)
    return passed, code == -1, log


def main():
    parser = argparse.ArgumentParser(description="Run the lgm_seq unit tests")
    parser.add_argument("tests", nargs="*", help="tests to run, all when none is named")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "seq"))
    parser.add_argument("--source-root", default=ROOT, help="tree holding rtl/ and dv/")
    parser.add_argument("--seeds", type=int, nargs="+", default=[1, 2, 3])
    parser.add_argument("--size", choices=sorted(SIZES), nargs="+", default=["unit"],
                        help="sizes to build and run, in turn")
    parser.add_argument("--small-seeds", type=int, nargs="+",
                        help="seeds of the small size, --seeds when not given")
    parser.add_argument("--timeout", type=int, default=300, help="seconds per run")
    args = parser.parse_args()

    tests = args.tests or TESTS
    unknown = [test for test in tests if test not in TESTS]
    if unknown:
        print("unknown test: " + " ".join(unknown))
        return 2

    build_dir = os.path.abspath(args.build)
    os.makedirs(build_dir, exist_ok=True)

    # Stop at the first failing run when asked, as a mutant run needs only one
    stop_at_fail = os.environ.get("LGM_STOP_AT_FAIL") == "1"
    failed = []
    timed_out = []
    runs = 0
    for size in args.size:
        if stop_at_fail and failed:
            break
        binary = build(os.path.abspath(args.source_root), build_dir, size)
        if binary is None:
            return BUILD_FAILED
        seeds = args.small_seeds if (size == "small" and args.small_seeds) else args.seeds
        where = "" if size == "unit" else f" at {size} size"
        for test in tests:
            if stop_at_fail and failed:
                break
            for seed in seeds:
                if stop_at_fail and failed:
                    break
                passed, late, log = run(binary, build_dir, test, seed, args.timeout, size)
                runs += 1
                print(f"{'PASS' if passed else 'FAIL'} {test} seed {seed}{where}", flush=True)
                if late:
                    timed_out.append(f"{test} seed {seed}{where} ({log})")
                elif not passed:
                    failed.append(f"{test} seed {seed}{where} ({log})")

    print(f"{runs - len(failed) - len(timed_out)} of {runs} runs passed", flush=True)
    for line in failed:
        print("failed: " + line)
    for line in timed_out:
        print("timed out: " + line)

    # Report a wall-clock time-out apart, since it is no failure of the design
    if failed:
        return 1
    return TIMED_OUT if timed_out else 0


if __name__ == "__main__":
    sys.exit(main())
