#!/usr/bin/env python3
# Mutant runs
"""Apply each mutant of a landed unit to a copy of the tree and run its test."""
import argparse
import csv
import os
import pathlib
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
LANDED = ROOT / "dv/mutants/landed_units.txt"
WAIVERS = ROOT / "dv/mutants/waivers.txt"
EQUIVALENT = ROOT / "dv/mutants/equivalent.txt"
MAX_WAIVERS = 2
TEST_TIMEOUT = 3600

# Exit codes of dv/run_tests.py
VERDICTS = {0: "survived", 1: "killed", 3: "test-build-error", 4: "time-out"}


def read_reasons(path):
    """Return {mutant id: reason} from a file of "id reason" lines."""
    reasons = {}
    if path.exists():
        for line in path.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                mutant, _, reason = line.strip().partition(" ")
                reasons[mutant] = reason.strip()
    return reasons


def copy_tree(destination):
    """Copy the tracked and untracked source files, without build output."""
    if destination.exists():
        shutil.rmtree(destination)
    files = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.split()
    for name in files:
        source = ROOT / name
        if source.is_file():
            target = destination / name
            target.parent.mkdir(parents=True, exist_ok=True)
            shutil.copy2(source, target)


def run_test(tree, test, stop_at_fail):
    """Run one test in a tree and return its verdict and the tail of its output."""
    env = dict(os.environ, LGM_STOP_AT_FAIL="1" if stop_at_fail else "0")
    try:
        result = subprocess.run([sys.executable, "dv/run_tests.py", "--only", test,
                                 "--build", str(tree / "build")],
                                cwd=tree, capture_output=True, text=True, timeout=TEST_TIMEOUT,
                                env=env)
    except subprocess.TimeoutExpired:
        return "time-out", f"no verdict within {TEST_TIMEOUT} s"
    verdict = VERDICTS.get(result.returncode, f"error (exit {result.returncode})")
    detail = "" if verdict in ("survived", "killed") else result.stdout[-600:]
    return verdict, detail


def run_baseline(test, build):
    """Return (test, verdict, detail) for a test on the unchanged tree."""
    tree = build / f"baseline_{test}"
    copy_tree(tree)
    verdict, detail = run_test(tree, test, False)
    return test, verdict, detail


def run_one(row, build):
    """Return (id, verdict, detail) for one mutant."""
    tree = build / row["id"]
    copy_tree(tree)
    path = tree / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that other edits have moved, when its text is still unique in the file
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row["id"], "gone", "line no longer matches the table"
        index = matches[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # A mutant that does not elaborate is a build error, not a kill
    check = subprocess.run(["slang", "-q", "--top", "lgm_top", "-f", "rtl/macros.f", "-f", "rtl/lgm.f"],
                           cwd=tree, capture_output=True, text=True)
    if check.returncode != 0:
        return row["id"], "no-build", check.stdout[-400:] + check.stderr[-400:]

    # Only a test that builds and then fails kills the mutant
    verdict, detail = run_test(tree, row["test"], True)

    # Remove the copy of a killed mutant, because every copy holds its own builds
    if verdict == "killed":
        shutil.rmtree(tree, ignore_errors=True)
    return row["id"], verdict, detail


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2),
                        help="rows run at once, each build on two cores")
    parser.add_argument("--only", nargs="*", default=[], help="mutant ids to run")
    parser.add_argument("--skip-baseline", action="store_true",
                        help="leave out the runs on the unchanged tree, when an earlier run of the "
                             "same tree passed them")
    args = parser.parse_args()
    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    landed = set(LANDED.read_text().split()) if LANDED.exists() else set()
    with TABLE.open() as handle:
        rows = [row for row in csv.DictReader(handle)
                if row["unit"] in landed and (not args.only or row["id"] in args.only)]
    print(f"mutants: {len(rows)} rows of landed units {sorted(landed)}")

    waivers = read_reasons(WAIVERS)
    equivalent = read_reasons(EQUIVALENT)
    passed = failed = set_aside = 0
    if len(waivers) > MAX_WAIVERS:
        print(f"mutants: FAIL, {len(waivers)} waivers where at most {MAX_WAIVERS} are allowed")
        failed += 1
    # Run every named test on the unchanged tree first, since a kill means nothing otherwise
    tests = sorted({row["test"] for row in rows})
    clean = set(tests) if args.skip_baseline else set()
    if args.skip_baseline:
        print("mutants: runs on the unchanged tree skipped on request", flush=True)
        tests = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for test, verdict, detail in pool.map(lambda name: run_baseline(name, build), tests):
            if verdict == "survived":
                clean.add(test)
                print(f"mutants: {test} passes on the unchanged tree", flush=True)
            else:
                print(f"mutants: {test} does not pass on the unchanged tree ({verdict}) {detail}",
                      flush=True)
    for row in rows:
        if row["test"] not in clean:
            failed += 1
            print(f"mutants: {row['id']} not run, {row['test']} fails without it", flush=True)
    rows = [row for row in rows if row["test"] in clean]

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for mutant, verdict, detail in pool.map(lambda row: run_one(row, build), rows):
            # A survivor counts only when it is proved equivalent or waived with a reason
            if verdict == "survived" and mutant in equivalent:
                set_aside += 1
                print(f"mutants: {mutant} survived, proved equivalent: {equivalent[mutant]}")
                continue
            if verdict == "survived" and mutant in waivers:
                set_aside += 1
                print(f"mutants: {mutant} survived, waived: {waivers[mutant]}")
                continue
            ok = verdict == "killed"
            passed += ok
            failed += not ok
            print(f"mutants: {mutant} {verdict} {detail}".rstrip(), flush=True)
    print(f"mutants: {set_aside} survivors proved equivalent or waived")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
