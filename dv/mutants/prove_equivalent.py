#!/usr/bin/env python3
# Mutant equivalence proof
"""Prove one mutant of the table equivalent to the original unit with eqy."""
import argparse
import csv
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv/mutants/mutants.csv"

# Files each unit's module needs beside its own file
SUPPORT = {
    "seq": ["rtl/lgm_pkg.sv", "rtl/seq/lgm_seq_pkg.sv", "rtl/macros/lgm_macro_regfile.sv",
            "rtl/macros/fakeregfile_32x46.sv", "rtl/macros/fakeregfile_64x64.sv",
            "rtl/macros/fakeregfile_128x64.sv", "rtl/common/lgm_ram_1r1w.sv",
            "rtl/common/lgm_fifo.sv", "rtl/seq/lgm_seq_desc.sv", "rtl/seq/lgm_seq_data.sv",
            "rtl/seq/lgm_seq_issue.sv", "rtl/seq/lgm_seq_bank.sv", "rtl/seq/lgm_seq_bind.sv",
            "rtl/seq/lgm_seq_snap.sv", "rtl/seq/lgm_seq_tables.sv", "rtl/seq/lgm_seq_ctx.sv"],
    "inv": ["rtl/lgm_pkg.sv", "rtl/ingest/lgm_front_pkg.sv", "rtl/wgen/lgm_wgen_pkg.sv",
            "rtl/inv/lgm_inv_pkg.sv", "rtl/common/lgm_cmul.sv", "rtl/common/lgm_sign_count.sv",
            "rtl/inv/lgm_inv_norm.sv", "rtl/inv/lgm_inv_delay.sv"],
    "track": ["rtl/lgm_pkg.sv", "rtl/track/lgm_track_pkg.sv"],
}

# Modules kept as black boxes, the same in both designs, so a fault in the sequencer top is
# proved for any behaviour of its submodules
BLACKBOXES = {
    "seq": ["lgm_seq_desc", "lgm_seq_data", "lgm_seq_issue", "lgm_seq_bank", "lgm_seq_bind",
            "lgm_seq_snap", "lgm_seq_tables", "lgm_seq_ctx"],
}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("mutant")
    parser.add_argument("--build", default="build/equivalence")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    with TABLE.open() as handle:
        row = next(r for r in csv.DictReader(handle) if r["id"] == args.mutant)
    build = (ROOT / args.build / row["id"]).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Write the mutated copy of the file
    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        print(f"prove: {row['id']} line no longer matches the table")
        return 1
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    mutated = build / source.name
    mutated.write_text("".join(lines))

    # Compare the module of that file against the original
    top = source.stem
    packages = " ".join(str(ROOT / name) for name in SUPPORT[row["unit"]] if name != row["file"])
    packages += "".join(f" --blackboxed-module {name}"
                        for name in BLACKBOXES.get(row["unit"], []) if name != top)
    config = build / f"{row['id']}.eqy"
    config.write_text(
        f"[gold]\nread_slang {packages} {source} --top {top}\nprep -flatten -top {top}\nopt -full\n\n"
        f"[gate]\nread_slang {packages} {mutated} --top {top}\nprep -flatten -top {top}\nopt -full\n\n"
        "[strategy simple]\nuse sat\ndepth 5\n")
    print(f"prove: {row['id']} {row['file']}:{row['line']} with eqy", flush=True)
    result = subprocess.run(["eqy", "-f", "-j", str(args.jobs), str(config)], cwd=build,
                            capture_output=True, text=True)
    verdict = "PASS, equivalent" if result.returncode == 0 else "FAIL, not proved"
    print(result.stdout.splitlines()[-1] if result.stdout else "")
    print(f"prove: {row['id']} {verdict}")
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
