#!/usr/bin/env python3
# Control plane proof runner
import argparse
import concurrent.futures
import os
import re
import signal
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
SBY_FILE = "lgm_formal.sby"
KNOWN = os.path.join(ROOT, "dv", "known_issues.txt")

# Task and the labelled assertions it checks
PROPERTIES = [
    ("latency", ["latency_credit", "latency_admit", "latency_issue", "latency_tone"]),
    ("latency_cover", ["cover_packet"]),
    ("erase", ["erase_desc_error", "erase_flush"]),
    ("erase_cover", ["cover_packet", "cover_malformed", "cover_flush_close",
                     "cover_malformed_next"]),
    ("erase_flush", ["erase_flush"]),
    ("recover", ["recover_bound"]),
    ("recover_cover", ["cover_recover_weights", "cover_recover_tone"]),
    ("order", ["order_no_extra", "order_conserve", "order_tag", "order_index", "order_last",
               "order_packet"]),
    ("bank_system", ["bank_one_access", "bank_build_alone", "bank_read_write"]),
    ("erase_back", ["erase_reason", "erase_zero", "back_order", "back_no_extra", "back_conserve"]),
    ("back_credit", ["back_no_drop"]),
    ("bank_wbuf", ["bank_write_state", "bank_read_state", "bank_read_write"]),
    ("bank_ru", ["bank_ru_fresh"]),
    ("progress", ["progress_gap"]),
    ("progress_cover", ["cover_short_trip", "cover_short_rebind", "cover_long_trip",
                        "cover_long_handover"]),
    ("erase_error", ["erase_desc_error"]),
    ("latency_step", ["latency_credit", "latency_issue", "latency_tone"]),
    ("drop_data", ["drop_data"]),
    ("drop_chest", ["drop_chest"]),
    ("drop_ingest", ["drop_ingest"]),
]

# Cover task and the bounded task whose depth its covers must fit
COVERED = {"erase_cover": "erase", "recover_cover": "recover", "latency_cover": "latency",
           "progress_cover": "progress"}

# Tasks by falling run time
SLOWEST = ["progress_cover", "erase", "erase_cover", "latency", "latency_cover", "progress",
           "recover_cover", "recover", "bank_system", "order"]


def task_options():
    # Read the mode, depth and engine of every task from the script
    modes = {}
    depths = {}
    engines = {}
    with open(os.path.join(HERE, SBY_FILE)) as handle:
        section = None
        for line in handle:
            line = line.strip()
            if line.startswith("["):
                section = line
                continue
            if section == "[engines]" and ":" in line:
                task, engine = line.split(":", 1)
                engines[task] = engine.strip()
            if section != "[options]" or ":" not in line:
                continue
            task, setting = line.split(":", 1)
            key, value = setting.split()
            if key == "mode":
                modes[task] = value
            elif key == "depth":
                depths[task] = int(value)
    return modes, depths, engines


def known_failures():
    # Read the listed failures, keyed formal/<task>/<label>
    known = {}
    if os.path.exists(KNOWN):
        with open(KNOWN) as handle:
            for line in handle:
                if line.strip() and not line.startswith("#"):
                    name, _, reason = line.strip().partition(" ")
                    known[name.rstrip(":")] = reason.strip()
    return known


def run_task(task, build, timeout):
    workdir = os.path.join(build, task)
    log = os.path.join(build, task + ".log")
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.time()
    print(f"formal: start {task}", flush=True)

    # Start sby in its own process group so that a timeout also stops its solvers
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "-d", workdir, SBY_FILE, task], cwd=HERE,
                                   stdout=out, stderr=subprocess.STDOUT, env=env,
                                   start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            code = None

    # Read the verdict and the names of failed assertions
    status = "ERROR"
    status_file = os.path.join(workdir, "status")
    if code is None:
        status = "TIMEOUT"
    elif os.path.exists(status_file):
        with open(status_file) as handle:
            words = handle.read().split()
        if words:
            status = words[0]
    failed = []
    reached = {}
    steps = None
    if os.path.exists(log):
        with open(log) as handle:
            for text in handle:
                match = (re.search(r"failed assertion (\S+) at", text)
                         or re.search(r"Assert failed in \S+ (\S+)", text))
                if match:
                    failed.append(match.group(1).split(".")[-1])
                match = re.search(r"failed assertion \S+ at \S+ step (\d+)", text)
                if match:
                    steps = int(match.group(1)) + 1
                match = re.search(r"Reached cover statement in step (\d+) at \S+ (\S+)", text)
                if match:
                    reached[match.group(2).split(".")[-1]] = int(match.group(1))
    seconds = time.time() - start
    detail = f", counterexample for {' '.join(failed)}" if failed else ""
    print(f"formal: {task} {status} in {seconds:.0f} s{detail}", flush=True)
    return task, status, failed, reached, log, seconds, steps


def main():
    parser = argparse.ArgumentParser(description="Run every proof task")
    parser.add_argument("tasks", nargs="*", help="tasks to run, all when empty")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--jobs", type=int, default=max(2, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    begin = time.time()
    args.build = os.path.abspath(args.build)
    modes, depths, engines = task_options()
    selected = [entry for entry in PROPERTIES if not args.tasks or entry[0] in args.tasks]
    if not selected:
        print("formal: no such task", flush=True)
        return 1
    os.makedirs(args.build, exist_ok=True)

    # Start the slowest tasks first, so that the longest one never starts last
    outcomes = {}
    order = sorted(selected, key=lambda entry: SLOWEST.index(entry[0]) if entry[0] in SLOWEST
                   else len(SLOWEST))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, entry[0], args.build, args.timeout) for entry in order]
        for future in concurrent.futures.as_completed(futures):
            task, status, failed, reached, log, seconds, steps = future.result()
            outcomes[task] = (status, failed, reached, log, seconds, steps)

    # Report one line per property, and a listed failure as known
    known = known_failures()
    counts = {"PASS": 0, "FAIL": 0, "KNOWN": 0}

    def report(task, label, verdict):
        key = f"formal/{task}/{label}"
        if not verdict.startswith("PASS") and key in known:
            verdict = f"KNOWN {verdict[5:]} (listed in dv/known_issues.txt)"
        counts[verdict.split()[0]] += 1
        print(f"{task:13s} {label:21s} {verdict}", flush=True)

    for task, labels in selected:
        status, failed, reached, log, seconds, steps = outcomes[task]
        if modes.get(task) == "cover":
            # A cover must be reached, and within the depth of the proof it stands for
            bound = depths.get(COVERED.get(task), 0)
            for label in labels:
                if failed:
                    verdict = f"FAIL, assertion {' '.join(failed)} failed first, see {log}"
                elif label not in reached:
                    verdict = f"FAIL not reached within {depths.get(task, 0)} cycles ({status.lower()})"
                elif reached[label] + 1 > bound:
                    verdict = (f"FAIL reached in cycle {reached[label] + 1}, beyond the depth "
                               f"{bound} of {COVERED[task]}")
                else:
                    verdict = f"PASS reached in cycle {reached[label] + 1} of {bound}"
                report(task, label, verdict)
            continue
        if modes.get(task) == "prove" and engines.get(task, "").startswith("smtbmc"):
            reach = f"proved by {depths.get(task, 0)}-induction"
        elif modes.get(task) == "prove":
            reach = "proved"
        else:
            reach = f"depth {depths.get(task, 0)}"
        for label in labels:
            if status == "PASS":
                verdict = f"PASS {reach}"
            elif status == "FAIL" and label in failed:
                length = f" of {steps} cycles" if steps else ""
                verdict = f"FAIL counterexample{length} in {os.path.join(args.build, task)}"
            elif status == "FAIL":
                verdict = "FAIL undecided, the task stopped at another counterexample"
            else:
                verdict = f"FAIL {status.lower()}, see {log}"
            report(task, label, verdict)

    for task, _labels in selected:
        print(f"{task:13s} {outcomes[task][4]:.0f} s", flush=True)
    listed = f", {counts['KNOWN']} known" if counts["KNOWN"] else ""
    print(f"{counts['PASS']} passed, {counts['FAIL']} failed{listed} in {time.time() - begin:.0f} s",
          flush=True)
    return 1 if counts["FAIL"] else 0


if __name__ == "__main__":
    sys.exit(main())
