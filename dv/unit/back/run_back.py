#!/usr/bin/env python3
# Back-end unit test runner
import argparse
import os
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
BUILD_FAILED = 3
CHECKERS = ["dv/checkers/lgm_fifo_checker.sv", "dv/checkers/lgm_axis_checker.sv",
            "dv/checkers/lgm_eq_checker.sv", "dv/checkers/lgm_demap_checker.sv",
            "dv/checkers/lgm_demap_metric_checker.sv"]

# Test name: case, chains, streams
TESTS = {
    "all_bits": ("all_bits", 8, 4),
    "all_bits_2x2": ("all_bits", 2, 2),
    "erasures": ("erasures", 8, 4),
    "erasures_2x2": ("erasures", 2, 2),
    "stress": ("stress", 8, 4),
    "stress_2x2": ("stress", 2, 2),
    "derate": ("derate", 8, 4),
    "derate_2x2": ("derate", 2, 2),
    "ceiling": ("ceiling", 8, 4),
    "ceiling_2x2": ("ceiling", 2, 2),
    "ceiling_bits": ("ceiling_bits", 8, 4),
    "ceiling_bits_2x2": ("ceiling_bits", 2, 2),
    "rotation": ("rotation", 8, 4),
    "rotation_2x2": ("rotation", 2, 2),
    "scaling": ("scaling", 8, 4),
    "scaling_2x2": ("scaling", 2, 2),
    "soft_reset": ("soft_reset", 8, 4),
    "soft_reset_ru": ("soft_reset_ru", 8, 4),
    "rate": ("rate", 8, 4),
}


def back_command(obj_dir, chains, streams, props=()):
    # Verilator command of one testbench size, with property checkers when given
    return ["verilator", "--binary", "--timing", "--assert", "-Wno-fatal",
            "-Werror-USERERROR", "-Werror-USERFATAL", "-j", "2",
            "-O2", "--Mdir", obj_dir, "--top-module", "tb_lgm_back", "-o", "tb_lgm_back",
            f"-GNUM_CHAINS={chains}", f"-GNUM_STREAMS={streams}",
            "-f", "dv/unit/back/back.f"] + CHECKERS + list(props) + ["dv/unit/back/tb_lgm_back.sv"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "back"))
    parser.add_argument("--source-root", default=ROOT, help="tree holding rtl/ and dv/")
    parser.add_argument("tests", nargs="*", help="test names, all when none")
    args = parser.parse_args()
    build = os.path.abspath(args.build)
    source = os.path.abspath(args.source_root)

    names = args.tests or list(TESTS)
    stop_at_fail = os.environ.get("LGM_STOP_AT_FAIL") == "1"
    failed = []
    unbuilt = []
    built = {}
    for name in names:
        # Stop at the first failure when asked, as a mutant run needs only one
        if stop_at_fail and failed:
            break
        if name not in TESTS:
            print(f"run_back: unknown test {name}")
            return 2
        case, chains, streams = TESTS[name]

        # Generate the stimulus and the expected beats
        case_dir = os.path.join(build, "cases", name)
        print(f"run_back: generating {name}", flush=True)
        generator = os.path.join(source, "dv", "unit", "back", "gen_back.py")
        if subprocess.run([sys.executable, generator, "--case", case, "--out", case_dir,
                           "--chains", str(chains), "--streams", str(streams)]).returncode != 0:
            failed.append(name)
            unbuilt.append(name)
            continue

        # Build the testbench once per size
        config = f"tb_{chains}x{streams}"
        obj_dir = os.path.join(build, config)
        if config not in built:
            print(f"run_back: building {config}", flush=True)
            result = subprocess.run(back_command(obj_dir, chains, streams), cwd=source, stdout=subprocess.PIPE,
                                    stderr=subprocess.STDOUT, text=True)
            built[config] = result.returncode == 0
            if not built[config]:
                print(result.stdout)
                print(f"run_back: {config} did not build")
        if not built[config]:
            failed.append(name)
            unbuilt.append(name)
            continue

        # Run the case
        print(f"run_back: running {name}", flush=True)
        with open(os.path.join(case_dir, "plusargs.txt")) as handle:
            plusargs = handle.read().split()
        if subprocess.run([os.path.join(obj_dir, "tb_lgm_back")] + plusargs,
                          cwd=source).returncode != 0:
            failed.append(name)

    for name in failed:
        print(f"run_back: FAIL {name}")
    print(f"{len(names) - len(failed)} passed, {len(failed)} failed")
    if unbuilt:
        return BUILD_FAILED
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
