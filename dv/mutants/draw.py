#!/usr/bin/env python3
# Mutant draw
"""Draw RTL lines with shuf and pick one fault for each from a fixed operator list.

Later draws only add rows: rows already in the table are kept as they are. A later draw can be
limited to named files and to lines last changed at or after a date.
"""
import argparse
import csv
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"<=(?=\s*[^=])", "<"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"\+ 1\b", "+ 2"),
    (r"- 1\b", "- 2"),
    (r"'1\b", "'0"),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL_UNITS = {"csr", "seq", "wbuf"}

# A nonblocking assignment, whose operator is never mutated
ASSIGNMENT = re.compile(r"(^|\)|\belse\b|\bbegin\b)\s*[\w.\[\]:+*\-'{}, ]+?\s*<=")


def changed_since(path, since):
    """Return the numbers of the lines of a file last committed at or after a date."""
    limit = int(subprocess.run(["date", "-u", "-d", since, "+%s"], capture_output=True, text=True,
                               check=True).stdout)
    blame = subprocess.run(["git", "blame", "--line-porcelain", "--", path.relative_to(ROOT).as_posix()],
                           cwd=ROOT, capture_output=True, text=True, check=True).stdout
    numbers = set()
    number = None
    for line in blame.splitlines():
        fields = line.split()
        if len(fields) >= 3 and re.fullmatch(r"[0-9a-f]{40}", fields[0]):
            number = int(fields[2])
        elif fields and fields[0] == "committer-time" and int(fields[1]) >= limit:
            numbers.add(number)
    return numbers


def candidate_lines(units, files=None, since=None):
    """Yield (unit, file, line number, text) of lines with an operator."""
    for unit in units:
        for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
            if path.name.endswith("_pkg.sv"):
                continue
            if files and path.relative_to(ROOT).as_posix() not in files:
                continue
            recent = changed_since(path, since) if since else None
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if recent is not None and number not in recent:
                    continue
                code = text.split("//")[0]
                if not code.strip() or re.match(r"\s*(input|output|localparam|parameter|import|module|typedef)", code):
                    continue
                # Leave elaboration checks and generate loops alone
                if re.search(r"\bg(en)?_bad", code) or "genvar" in code:
                    continue
                if mutate(text) is not None:
                    yield unit, path.relative_to(ROOT).as_posix(), number, text


def mutate(text):
    """Apply the first operator that matches the code part of a line."""
    code, sep, comment = text.partition("//")
    assignment = ASSIGNMENT.search(code)
    if assignment:
        head, rest = code[:assignment.end()], code[assignment.end():]
    else:
        head, rest = "", code
    for pattern, replacement in OPERATORS:
        if re.search(pattern, rest):
            return head + re.sub(pattern, replacement, rest, count=1) + sep + comment
    return None


def shuf(lines, count, source):
    """Pick count lines with shuf and a named random source."""
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", nargs="+", required=True)
    parser.add_argument("--tests", nargs="+", required=True, help="unit=test pairs")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed-name", default="loge-mmse-mutants")
    parser.add_argument("--files", nargs="+", help="draw only from these RTL files")
    parser.add_argument("--since", help="draw only lines last committed at or after this date")
    args = parser.parse_args()
    tests = dict(pair.split("=", 1) for pair in args.tests)

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = max([int(row["id"][1:]) for row in rows], default=0) + 1

    # Draw half control and half datapath lines
    source = ROOT / "build" / f"{args.seed_name}.random"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((args.seed_name.encode() * 4096)[:1 << 16])
    pool = {"control": [], "datapath": []}
    for unit, file, number, text in candidate_lines(args.units, args.files, args.since):
        if (file, str(number)) in taken:
            continue
        kind = "control" if unit in CONTROL_UNITS else "datapath"
        pool[kind].append(f"{unit}\t{file}\t{number}")
    for kind in ("control", "datapath"):
        for entry in shuf(pool[kind], args.count // 2, source):
            unit, file, number = entry.split("\t")
            old = (ROOT / file).read_text().splitlines()[int(number) - 1]
            new = mutate(old)
            if new is None:
                continue
            rows.append(dict(id=f"m{next_id:02d}", unit=unit, kind=kind, file=file, line=number,
                             old=old.strip(), new=new.strip(), test=tests[unit]))
            next_id += 1
            print(f"draw: m{next_id - 1:02d} {file}:{number}")

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw: {len(rows)} rows in {TABLE.relative_to(ROOT)}")


if __name__ == "__main__":
    main()
