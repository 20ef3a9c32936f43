#!/usr/bin/env python3
# Unit test runner for the shared helpers
import argparse
import os
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
COMMON = ["rtl/lgm_pkg.sv", "-f", "rtl/common.f", "-f", "rtl/macros.f"]
CHECKERS = ["dv/checkers/lgm_fifo_checker.sv"]
HELPERS = ["dv/unit/common/lgm_unit_pkg.sv"]

# Test name: testbench top, testbench file, parameters
TESTS = {
    "cmul_s2": ("tb_lgm_cmul", ["-GAW=16", "-GBW=16", "-GSTAGES=2"]),
    "cmul_s2_conj": ("tb_lgm_cmul", ["-GAW=18", "-GBW=18", "-GSTAGES=2", "-GCONJ_B=1"]),
    "cmul_s3": ("tb_lgm_cmul", ["-GAW=24", "-GBW=24", "-GSTAGES=3"]),
    "cmul_s3_conj": ("tb_lgm_cmul", ["-GAW=24", "-GBW=18", "-GSTAGES=3", "-GCONJ_B=1"]),
    "cmul_s3_25": ("tb_lgm_cmul", ["-GAW=24", "-GBW=25", "-GSTAGES=3"]),
    "cmul_s3_odd": ("tb_lgm_cmul", ["-GAW=19", "-GBW=21", "-GSTAGES=3", "-GCONJ_B=1"]),
    "add_tree_8": ("tb_lgm_add_tree", ["-GN=8", "-GIW=32"]),
    "add_tree_5": ("tb_lgm_add_tree", ["-GN=5", "-GIW=20"]),
    "add_tree_1": ("tb_lgm_add_tree", ["-GN=1", "-GIW=16"]),
    "normalize": ("tb_lgm_normalize", ["-GN=4", "-GW=24", "-GSW=6"]),
    "normalize_wide": ("tb_lgm_normalize", ["-GN=10", "-GW=16", "-GSW=6"]),
    "recip": ("tb_lgm_recip", ["-GIW=16", "-GOW=16", "-GSEEDW=10"]),
    "recip_18": ("tb_lgm_recip", ["-GIW=18", "-GOW=18", "-GSEEDW=10"]),
    "recip_24": ("tb_lgm_recip", ["-GIW=24", "-GOW=24", "-GSEEDW=10"]),
    "ru_lookup": ("tb_lgm_ru_lookup", []),
    "ram_1p_flops": ("tb_lgm_ram_1p", ["-GDEPTH=64", "-GWIDTH=64"]),
    "ram_1p_64x300": ("tb_lgm_ram_1p", ["-GDEPTH=64", "-GWIDTH=300"]),
    "ram_1p_4096x1024": ("tb_lgm_ram_1p", ["-GDEPTH=4096", "-GWIDTH=1024"]),
    "ram_1p_1024x4096": ("tb_lgm_ram_1p", ["-GDEPTH=1024", "-GWIDTH=4096"]),
    "ram_1p_512x317": ("tb_lgm_ram_1p", ["-GDEPTH=512", "-GWIDTH=317"]),
    "ram_1p_256x1040": ("tb_lgm_ram_1p", ["-GDEPTH=256", "-GWIDTH=1040"]),
    "ram_1r1w_flops": ("tb_lgm_ram_1r1w", ["-GDEPTH=64", "-GWIDTH=64"]),
    "ram_1r1w_64x300": ("tb_lgm_ram_1r1w", ["-GDEPTH=64", "-GWIDTH=300"]),
    "ram_1r1w_32x300": ("tb_lgm_ram_1r1w", ["-GDEPTH=32", "-GWIDTH=300"]),
    "ram_1r1w_16x697": ("tb_lgm_ram_1r1w", ["-GDEPTH=16", "-GWIDTH=697"]),
    "ram_1r1w_1024x4096": ("tb_lgm_ram_1r1w", ["-GDEPTH=1024", "-GWIDTH=4096"]),
    "ram_1r1w_512x317": ("tb_lgm_ram_1r1w", ["-GDEPTH=512", "-GWIDTH=317"]),
    "ram_1r1w_256x1040": ("tb_lgm_ram_1r1w", ["-GDEPTH=256", "-GWIDTH=1040"]),
    "fifo_flops": ("tb_lgm_fifo", ["-GDEPTH=8", "-GWIDTH=32"]),
    "fifo_ram": ("tb_lgm_fifo", ["-GDEPTH=512", "-GWIDTH=313"]),
    "fifo_ram_64": ("tb_lgm_fifo", ["-GDEPTH=64", "-GWIDTH=100"]),
    "fifo_ram_100": ("tb_lgm_fifo", ["-GDEPTH=100", "-GWIDTH=60"]),
    "fifo_ignored": ("tb_lgm_fifo", ["-GDEPTH=100", "-GWIDTH=60", "-GILLEGAL=1"]),
    "fifo_ignored_flops": ("tb_lgm_fifo", ["-GDEPTH=6", "-GWIDTH=60", "-GILLEGAL=1"]),
}


def build_and_run(name, build_root):
    """Build and run one test and return its name, verdict and output."""
    top, params = TESTS[name]
    obj_dir = os.path.join(build_root, name)
    os.makedirs(obj_dir, exist_ok=True)

    # Build the testbench
    build = ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
             "-Werror-USERERROR", "-Werror-USERFATAL", "-j", "2",
             "-O2", "--timescale", "1ns/1ps", "--Mdir", obj_dir, "--top-module", top, "-o", top]
    build += params + COMMON + CHECKERS + HELPERS + [f"dv/unit/common/{top}.sv"]
    result = subprocess.run(build, cwd=ROOT, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            text=True)
    if result.returncode != 0:
        return name, False, result.stdout + f"run_unit: {name} did not build\n"

    # Run it
    result = subprocess.run([os.path.join(obj_dir, top)], cwd=ROOT, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    return name, result.returncode == 0, result.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "unit"))
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2),
                        help="tests built and run at once, each build on two cores")
    parser.add_argument("tests", nargs="*", help="test names, all when none")
    args = parser.parse_args()

    names = args.tests or sorted(TESTS)
    unknown = [name for name in names if name not in TESTS]
    if unknown:
        print(f"run_unit: unknown test {' '.join(unknown)}")
        return 2
    build_root = os.path.abspath(args.build)

    # Build and run the tests in parallel, printing each one's output whole as it ends
    print(f"run_unit: {len(names)} tests, {args.jobs} at a time", flush=True)
    failed = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for name, passed, output in pool.map(lambda test: build_and_run(test, build_root), names):
            print(f"run_unit: built and ran {name}", flush=True)
            print(output, end="", flush=True)
            if not passed:
                failed.append(name)

    print(f"run_unit: {len(names) - len(failed)} of {len(names)} passed")
    for name in failed:
        print(f"run_unit: FAIL {name}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
