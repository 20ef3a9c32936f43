#!/usr/bin/env python3
# Code and cover-point coverage
"""Build the top-level testbench with coverage, run its tests and check the figures."""
import argparse
import collections
import importlib.util
import os
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
EXCLUSIONS = ROOT / "dv/coverage/exclusions.txt"
KNOWN = ROOT / "dv/known_issues.txt"
COVER_FILE = "dv/checkers/lgm_cover_points.sv"
CONTROL_FILE = "dv/coverage/lgm_coverage.vlt"
TARGET = 90.0
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]
CORES = len(os.sched_getaffinity(0))

# Compile each build on two cores, so that several builds share the cores and memory stays low
BUILD_JOBS = min(2, CORES)

# Compile the generated model without optimization, because the builds cost far more than the
# runs. The small build takes under a quarter of the CPU time it takes at -O1.
OPTIMIZE = "OPT_FAST=-O0"

# Arms of a decision: if, else if and else, case items, and both arms of ?:
BRANCH_KINDS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}


def load_runner():
    """Import the top-level runner so that the runs match it exactly."""
    spec = importlib.util.spec_from_file_location("lgm_tb_run", ROOT / "dv/tb/run.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def build_with_coverage(runner, config, build_dir, rtl_root, file_list, build_jobs):
    """Compile one configuration as run.py does, with coverage and the cover points added."""
    target = build_dir / config
    target.mkdir(parents=True, exist_ok=True)
    sources = runner.tb_sources(rtl_root, file_list)
    if str(ROOT / COVER_FILE) not in sources:
        sources.append(str(ROOT / COVER_FILE))
    command = runner.verilator_command(target, build_jobs) + ["-MAKEFLAGS", OPTIMIZE] + COVERAGE_FLAGS
    command += runner.config_params(config) + [str(ROOT / CONTROL_FILE)] + sources
    text = "verilator with {}, {}".format(" ".join(COVERAGE_FLAGS), OPTIMIZE)
    return runner.compile_config(command, config, target, rtl_root, text)


def read_points(path):
    """Parse a Verilator coverage data file into (fields, count) pairs."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Return the source lines a line-coverage point spans."""
    # An implicit else carries no span, because it has no statement of its own
    lines = []
    for part in fields.get("S", "").split(","):
        if "-" in part:
            first, last = part.split("-")
            lines += range(int(first), int(last) + 1)
        elif part:
            lines.append(int(part))
    return lines


def function_extent(path, name):
    """Return the first and last line of a function in a source file, or None."""
    first = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if first is None and re.search(r"\bfunction\b.*\b{}\s*\(".format(re.escape(name)), text):
            first = number
        elif first is not None and re.search(r"\bendfunction\b", text):
            return first, number
    return None


def read_exclusions(path, rtl_root):
    """Return the exclusions by kind, and the entries that carry no reason or match nothing."""
    excluded = {"unit": {}, "lines": [], "branch": {}, "cover": {}}
    missing = []
    if not path.exists():
        return excluded, missing
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if not text.strip() or text.startswith("#"):
            continue
        parts = text.split(None, 2)
        if len(parts) < 3:
            missing.append("{}:{}: no reason: {}".format(path.name, number, text.strip()))
            continue
        kind, target, reason = parts
        if kind == "unit":
            excluded["unit"][target] = reason
        elif kind == "lines":
            name, _, extent = target.rpartition(":")
            first, _, last = extent.partition("-")
            excluded["lines"].append((name, int(first), int(last or first), reason))
        elif kind == "branch":
            name, line, arm = target.rsplit(":", 2)
            excluded["branch"][(name, int(line), arm)] = reason
        elif kind == "function":
            name, _, function = target.rpartition(":")
            extent = function_extent(rtl_root / name, function) if (rtl_root / name).exists() else None
            if extent is None:
                missing.append("{}:{}: no function {} in {}".format(path.name, number, function, name))
                continue
            excluded["lines"].append((name, extent[0], extent[1], reason))
        elif kind == "cover":
            excluded["cover"][target] = reason
        else:
            missing.append("{}:{}: unknown kind {}".format(path.name, number, kind))
    return excluded, missing


def unit_of(relative):
    """Name the unit of an RTL file by its folder under rtl/."""
    parts = pathlib.PurePosixPath(relative).parts
    return parts[1] if len(parts) > 2 else "top"


def line_excluded(excluded, relative, line):
    return any(name == relative and first <= line <= last for name, first, last, _ in excluded["lines"])


def relative_name(name, rtl_root):
    """Return a source path relative to the RTL checkout or the repository, or None."""
    path = pathlib.Path(name).resolve()
    for base in (rtl_root, ROOT):
        try:
            return str(path.relative_to(base))
        except ValueError:
            continue
    return None


def summarize(points, excluded, rtl_root):
    """Merge instances and return per-unit line and branch figures, uncovered spots and cover points."""
    # Merge the instances of each point
    # A point counts as hit when any instance hits it, so a shared helper is judged as one module.
    merged = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    for fields, count in points:
        relative = relative_name(fields.get("f", ""), rtl_root)
        if relative is None:
            continue
        if fields.get("t") == "user" and relative == COVER_FILE:
            covers[fields.get("o", "")] += count
            continue
        if not relative.startswith("rtl/") or fields.get("t") not in ("line", "branch"):
            continue
        key = (relative, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""),
               tuple(span_lines(fields)))
        merged[key] += count

    # Count lines and branches per unit
    line_hits = collections.defaultdict(bool)
    branches = collections.defaultdict(lambda: [0, 0])
    uncovered_branches = []
    arms = set()
    for (relative, line, _, kind, spans), count in merged.items():
        arms.add((relative, line, kind))
        if (kind in BRANCH_KINDS and not line_excluded(excluded, relative, line)
                and (relative, line, kind) not in excluded["branch"]):
            unit = unit_of(relative)
            branches[unit][1] += 1
            if count:
                branches[unit][0] += 1
            else:
                uncovered_branches.append((relative, line, kind))
        for span in spans:
            if not line_excluded(excluded, relative, span):
                line_hits[(relative, span)] = line_hits[(relative, span)] or count > 0
    lines = collections.defaultdict(lambda: [0, 0])
    uncovered_lines = []
    for (relative, span), hit in line_hits.items():
        unit = unit_of(relative)
        lines[unit][1] += 1
        if hit:
            lines[unit][0] += 1
        else:
            uncovered_lines.append((relative, span))
    # Name every exclusion that matches no point
    stale = ["{} arm at {}:{}".format(arm, name, line)
             for name, line, arm in sorted(set(excluded["branch"]) - arms)]
    for name, first, last, _ in excluded["lines"]:
        if not any(relative == name and any(first <= span <= last for span in (line,) + spans)
                   for relative, line, _, _, spans in merged):
            stale.append("lines {}:{}-{}".format(name, first, last))
    return lines, branches, sorted(uncovered_lines), sorted(uncovered_branches), covers, stale


def source_line(path, number):
    """Return one line of a source file, or an empty string."""
    lines = path.read_text().splitlines() if path.exists() else []
    return lines[number - 1].strip() if 0 < number <= len(lines) else ""


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Measure line, branch and cover-point coverage")
    parser.add_argument("--build", default=str(ROOT / "build/cov"), help="build folder")
    parser.add_argument("--rtl-root", default=str(ROOT), help="checkout that holds rtl/")
    parser.add_argument("--file-list", default="",
                        help="RTL file list to use instead of rtl/macros.f and rtl/lgm.f")
    parser.add_argument("--jobs", type=int, default=max(2, CORES), help="runs at once")
    parser.add_argument("--only", nargs="*", default=[], help="run names to keep, as in run.py")
    parser.add_argument("--report-only", action="store_true", help="merge the data of an earlier run")
    args = parser.parse_args()
    build_dir = pathlib.Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    runner = load_runner()

    # Build with coverage and give every run its own data file
    if not args.report_only:
        for old_data in list(build_dir.glob("*/runs/*/coverage.dat")) + list(build_dir.glob("dumps/*/coverage.dat")):
            old_data.unlink()
        plain_run_one = runner.run_one

        def run_with_data(config, plusargs, out, build, seed, watchdog):
            plusargs = plusargs + ["+verilator+coverage+file+" + str(out / "coverage.dat")]
            return plain_run_one(config, plusargs, out, build, seed, watchdog)

        runner.build = lambda config, build, rtl_root, file_list, build_jobs: build_with_coverage(
            runner, config, build, rtl_root, file_list, build_jobs)
        runner.run_one = run_with_data
        sys.argv = [sys.argv[0], "--build", str(build_dir), "--rtl-root", args.rtl_root,
                    "--jobs", str(args.jobs), "--build-jobs", str(BUILD_JOBS)]
        if args.file_list:
            sys.argv += ["--file-list", args.file_list]
        if args.only:
            sys.argv += ["--only"] + args.only
        print("coverage: running the top-level tests", flush=True)
        runs_failed = runner.main() != 0

    # Merge the data files of the runs that finished
    data = sorted(build_dir.glob("*/runs/*/coverage.dat")) + sorted(build_dir.glob("dumps/*/coverage.dat"))
    print("coverage: merging {} data files".format(len(data)), flush=True)
    if not data:
        print("coverage: no coverage data written")
        print("0 passed, 1 failed")
        return 1
    merged = build_dir / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(d) for d in data], check=True)
    subprocess.run(["verilator_coverage", "--write-info", str(build_dir / "merged.info"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build_dir / "annotated"), "--annotate-min", "1",
                    str(merged)], check=True, stdout=subprocess.DEVNULL)

    rtl_root = pathlib.Path(args.rtl_root).resolve()
    excluded, missing = read_exclusions(EXCLUSIONS, rtl_root)
    lines, branches, uncovered_lines, uncovered_branches, covers, stale = summarize(
        read_points(merged), excluded, rtl_root)
    known = set()
    if KNOWN.exists():
        for entry in KNOWN.read_text().splitlines():
            if entry.strip() and not entry.startswith("#"):
                known.add(entry.split()[0])
    passed = failed = 0
    if not args.report_only and runs_failed:
        print("FAIL  top-level runs under coverage")
        failed += 1
    for entry in missing:
        print("FAIL  exclusion {}".format(entry))
        failed += 1
    for entry in stale:
        print("FAIL  exclusion of {} matches no coverage point".format(entry))
        failed += 1

    # Show the excluded regions so that a stale line number stands out
    for name, first, last, reason in excluded["lines"]:
        text = source_line(rtl_root / name, first)
        print("excluded {}:{}-{} ({}): {}".format(name, first, last, text, reason))
    for (name, line, arm), reason in excluded["branch"].items():
        text = source_line(rtl_root / name, line)
        print("excluded {}:{} {} arm ({}): {}".format(name, line, arm, text, reason))

    # Report each unit against the target
    print("{:10s} {:>16s} {:>16s}  {}".format("unit", "lines", "branches", "verdict"))
    for unit in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines[unit]
        branch_hit, branch_total = branches[unit]
        line_pct = percent(line_hit, line_total)
        branch_pct = percent(branch_hit, branch_total)
        if unit in excluded["unit"]:
            verdict = "excluded: " + excluded["unit"][unit]
        elif line_pct >= TARGET and branch_pct >= TARGET:
            verdict = "PASS"
            passed += 1
        elif "coverage/" + unit in known:
            verdict = "KNOWN below {:.0f}% (listed in dv/known_issues.txt)".format(TARGET)
        else:
            verdict = "FAIL below {:.0f}%".format(TARGET)
            failed += 1
        print("{:10s} {:5d}/{:5d} {:5.1f}% {:5d}/{:5d} {:5.1f}%  {}".format(
            unit, line_hit, line_total, line_pct, branch_hit, branch_total, branch_pct, verdict))

    # Report every cover point
    print("{:36s} {:>10s}  {}".format("cover point", "hits", "verdict"))
    for name in sorted(covers):
        if covers[name]:
            verdict = "PASS"
            passed += 1
        elif name in excluded["cover"]:
            verdict = "excluded: " + excluded["cover"][name]
        elif "cover/" + name in known:
            verdict = "KNOWN never hit (listed in dv/known_issues.txt)"
        else:
            verdict = "FAIL never hit"
            failed += 1
        print("{:36s} {:10d}  {}".format(name, covers[name], verdict))
    for name in sorted(set(excluded["cover"]) - set(covers)):
        print("FAIL  excluded cover point {} does not exist".format(name))
        failed += 1

    # Keep the uncovered spots for review
    with open(build_dir / "uncovered.txt", "w") as listing:
        for relative, line in uncovered_lines:
            listing.write("line   {}:{}\n".format(relative, line))
        for relative, line, kind in uncovered_branches:
            listing.write("branch {}:{} {}\n".format(relative, line, kind))
    print("coverage: {} uncovered lines and {} uncovered branches listed in {}".format(
        len(uncovered_lines), len(uncovered_branches), build_dir / "uncovered.txt"))
    print("coverage: annotated sources in {}".format(build_dir / "annotated"))
    print("{} passed, {} failed".format(passed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
