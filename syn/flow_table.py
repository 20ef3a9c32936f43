#!/usr/bin/env python3
# Flow run summary
"""Print one table per design run under an OpenROAD-flow-scripts work folder."""
import argparse
import json
import pathlib
import re
import sys


class Missing(Exception):
    """A report, log or section that the table needs is absent."""


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text(errors="replace")


def read_metric(path, key):
    try:
        data = json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise Missing(f"unreadable {path}: {error}") from error
    value = data.get(key)
    if not isinstance(value, (int, float)):
        raise Missing(f"no {key} in {path}")
    return value


def find_line(path, pattern):
    found = re.findall(pattern, read_text(path), re.MULTILINE)
    if not found:
        raise Missing(f"no line matching '{pattern}' in {path}")
    return found[-1]


def corner_figures(corner_report, corner):
    """Return the rows of one corner from the corner report, or raise Missing."""
    number = r"-?\d+(?:\.\d+)?"
    rows = []
    for check in ("setup", "hold", "recovery", "removal"):
        found = re.findall(rf"^{corner} {check} ({number}|NA) ({number})$",
                           read_text(corner_report), re.MULTILINE)
        if not found:
            raise Missing(f"no {corner} {check} line in {corner_report}")
        worst, total = found[-1]
        if worst == "NA" and check in ("setup", "hold"):
            raise Missing(f"no {check} path at {corner} in {corner_report}")
        # A design without asynchronous clear or preset pins has no recovery or removal check
        if worst == "NA":
            worst = "none"
        # Setup counts recovery and hold counts removal, so that the two cover every check
        note = {"setup": ", recovery included", "hold": ", removal included"}.get(check, "")
        rows.append((f"Worst {check} slack{note}, {corner} (ps)", worst))
        if check in ("setup", "hold"):
            rows.append((f"{check.capitalize()} TNS{note}, {corner} (ps)", total))
    return rows


def summarize(logs, reports, corners):
    """Return the rows of one run, or raise Missing."""
    corner_report = reports / "6_corner_report.rpt"
    routed, unrouted = find_line(corner_report, r"^nets routed (\d+) unrouted (\d+)$")

    drc = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")

    rows = [
        ("Nets routed", routed),
        ("Nets unrouted", unrouted),
        ("Router DRC violations", f"{int(drc)}"),
    ]
    for corner in corners:
        rows += corner_figures(corner_report, corner)

    final = logs / "6_report.json"
    cells = read_metric(final, "finish__design__instance__count__stdcell")
    macros = read_metric(final, "finish__design__instance__count__macros")
    area = read_metric(final, "finish__design__instance__area")

    return rows + [
        ("Standard cells", f"{int(cells)}"),
        ("Macros", f"{int(macros)}"),
        ("Area (um^2)", f"{area:.1f}"),
    ]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", help="WORK_HOME of the run, the folder that holds logs/ and reports/")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"],
                        help="corners of the corner report, each reported for every check")
    args = parser.parse_args()
    work = pathlib.Path(args.work).resolve()

    runs = sorted(path for path in work.glob("logs/*/*/*") if path.is_dir())
    if not runs:
        print(f"flow_table: FAIL, no runs under {work}/logs")
        return 1

    failed = 0
    for logs in runs:
        name = "/".join(logs.parts[-3:])
        reports = work / "reports" / logs.relative_to(work / "logs")
        print(f"flow_table: {name}")
        try:
            rows = summarize(logs, reports, args.corners)
        except Missing as error:
            failed += 1
            print(f"flow_table: FAIL {name}: {error}")
            continue
        width = max(len(label) for label, _ in rows)
        print(f"| {'Figure':{width}} | Value |")
        print(f"| {'-' * width} | ----- |")
        for label, value in rows:
            print(f"| {label:{width}} | {value} |")
    print(f"flow_table: {len(runs) - failed} runs summarized, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
