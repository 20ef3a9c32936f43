#!/usr/bin/env python3
"""Build the lgm_inv4 unit testbench and run the inv_* cases: every case on the block-path build
(NUM_STREAMS 4), and the cases of at most two streams on the 2x2 build (NUM_STREAMS 2)."""

import argparse
import os
import pathlib
import subprocess
import sys

from ref_inv_model import compare

UNIT_DIR = pathlib.Path("dv/unit/inv")
CASE_ROOT = pathlib.Path("dv/tests/cases")
TOP = "tb_lgm_inv4"
BUILD_FAILED = 3
TIMED_OUT = 4


# Builds: NUM_STREAMS and the sub-folder of the build folder
BUILDS = ((4, ""), (2, "ns2"))


def build(source_root, build_dir, num_streams=4):
    """Verilate the testbench, return the binary or None."""
    obj_dir = build_dir / "obj"
    files = [str(source_root / line.strip())
             for line in (source_root / UNIT_DIR / "inv.f").read_text().splitlines()
             if line.strip()]
    files.append(str(source_root / "dv/checkers/lgm_inv_sub_checker.sv"))
    files.append(str(source_root / UNIT_DIR / "tb_lgm_inv4.sv"))
    command = ["verilator", "--binary", "--timing", "--assert", "--x-assign", "unique",
               "--x-initial", "unique", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "-Werror-USERERROR", "-Werror-USERFATAL",
               "-j", "2", "--top-module", TOP, "-GNUM_STREAMS=%d" % num_streams,
               "-Mdir", str(obj_dir), "-o", TOP] + files
    log = build_dir / "build.log"
    print("building %s at NUM_STREAMS %d (log in %s)" % (TOP, num_streams, log), flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT)
    if result.returncode != 0:
        print("build failed:")
        print("\n".join(log.read_text().splitlines()[-20:]))
        return None
    return obj_dir / TOP


def max_streams(case_dir):
    """Largest stream count of a real slot in the case."""
    counts = [int(line.split()[3]) for line in (case_dir / "stim.txt").read_text().splitlines()
              if line.strip() and not line.startswith("#") and line.split()[0] == "0"]
    return max(counts, default=0)


def run_case(binary, case_dir, build_dir, num_streams=4):
    """Run one case, print its figures and return True when it passes."""
    dump = build_dir / (case_dir.name + ".dump")
    log = build_dir / (case_dir.name + ".log")
    print("running %s at NUM_STREAMS %d" % (case_dir.name, num_streams), flush=True)
    try:
        # Start every flop and RAM entry at a random value, as the top-level runs do
        result = subprocess.run([str(binary), "+case=%s" % case_dir, "+dump=%s" % dump,
                                 "+verilator+rand+reset+2"],
                                capture_output=True, text=True, timeout=600)
        output = result.stdout + result.stderr
        code = result.returncode
    except subprocess.TimeoutExpired:
        output = "wall-clock time-out"
        code = None
    log.write_text(output)
    lines = output.splitlines()
    table = False
    shown = 0
    for line in lines:
        if line.startswith("bin "):
            table = True
        if line.startswith("slot ") and shown < 10:
            print("  " + line)
            shown += 1
        elif table and not line.startswith("-") and not line.startswith("["):
            print("  " + line)
    if code is None:
        print("  %s: wall-clock time-out, see %s" % (case_dir.name, log))
        return None
    passed = code == 0 and any(line.startswith("PASS") for line in lines)
    if not passed and not any(line.startswith("FAIL") for line in lines):
        print("  FAIL %s: no verdict (exit %d), see %s" % (case_dir.name, code, log))

    # Compare every slot word for word with the model
    slots, words, bad = compare(case_dir, dump, log, num_streams=num_streams)
    print("  model: %d slots, %d words compared, %d slots differ" % (slots, words, len(bad)))
    return passed and not bad


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/inv", help="build folder")
    parser.add_argument("--case", nargs="*", help="case names without the inv_ prefix")
    parser.add_argument("--generate", action="store_true", help="regenerate the cases first")
    parser.add_argument("--source-root", default=".", help="tree that holds rtl/ and dv/")
    parser.add_argument("--num-streams", type=int, nargs="*", choices=[n for n, _ in BUILDS],
                        help="builds to run, by NUM_STREAMS (default all)")
    args = parser.parse_args()

    source_root = pathlib.Path(args.source_root).resolve()
    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    case_root = source_root / CASE_ROOT

    if args.generate:
        print("generating cases", flush=True)
        result = subprocess.run([sys.executable, str(source_root / UNIT_DIR / "gen_inv_cases.py"),
                                 "--out", str(case_root)])
        if result.returncode != 0:
            print("0 passed, 1 failed")
            return 1

    if args.case:
        cases = [case_root / ("inv_" + name) for name in args.case]
    else:
        # Skip top-level cases that share the prefix; they hold descriptors
        cases = [case for case in sorted(case_root.glob("inv_*")) if not (case / "desc.hex").exists()]
    missing = [case for case in cases if not (case / "stim.txt").exists()]
    if not cases or missing:
        print("missing cases: %s" % ", ".join(str(case) for case in missing or [case_root]))
        print("0 passed, 1 failed")
        return 1

    passed = 0
    failed = []
    timed_out = []
    stop_at_fail = os.environ.get("LGM_STOP_AT_FAIL") == "1"
    for num_streams, sub in BUILDS:
        if args.num_streams and num_streams not in args.num_streams:
            continue
        # Stop at the first failure when asked, as a mutant run needs only one
        if stop_at_fail and (failed or timed_out):
            break
        build_cases = [case for case in cases if max_streams(case) <= num_streams]
        if not build_cases:
            continue
        sub_dir = build_dir / sub if sub else build_dir
        sub_dir.mkdir(parents=True, exist_ok=True)
        binary = build(source_root, sub_dir, num_streams)
        if binary is None:
            print("%d passed, %d failed" % (passed, len(failed) + len(timed_out) + len(build_cases)))
            return BUILD_FAILED
        for case in build_cases:
            if stop_at_fail and failed:
                break
            verdict = run_case(binary, case, sub_dir, num_streams)
            name = case.name if num_streams == 4 else "%s@%d" % (case.name, num_streams)
            if verdict:
                passed += 1
            elif verdict is None:
                timed_out.append(name)
            else:
                failed.append(name)
    if failed:
        print("failing cases: %s" % ", ".join(failed))
    if timed_out:
        print("timed-out cases: %s" % ", ".join(timed_out))
    print("%d passed, %d failed" % (passed, len(failed) + len(timed_out)))
    if failed:
        return 1
    return TIMED_OUT if timed_out else 0


if __name__ == "__main__":
    sys.exit(main())
