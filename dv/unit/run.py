#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

import cocotb_tools.runner as cocotb_runner
from cocotb_tools.runner import get_results, get_runner

UNIT_DIR = Path(__file__).resolve().parent
ROOT = UNIT_DIR.parent.parent
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"

UNITS = {
    "oot": dict(
        top="prg_oot_tb",
        params=["ACCOUNTS", "INSTRUMENTS", "OPEN_ORDERS"],
        module="test_oot",
        tests=["random_mixed", "back_to_back", "full_and_duplicate", "reset_mid_traffic", "dont_care_inputs"],
    ),
    "ledger": dict(
        top="prg_ledger_tb",
        params=["ACCOUNTS", "INSTRUMENTS"],
        module="test_ledger",
        tests=[
            "random_mixed",
            "back_to_back",
            "saturation",
            "restore",
            "reset_mid_traffic",
            "dont_care_inputs",
            "restore_beside_event",
        ],
    ),
}

# The small set runs every test, the large one the random test at the top of every range
CONFIGS = {
    "small": dict(params=dict(ACCOUNTS=4, INSTRUMENTS=256, OPEN_ORDERS=512), tests=None),
    "large": dict(params=dict(ACCOUNTS=64, INSTRUMENTS=4096, OPEN_ORDERS=8192), tests=["random_mixed"]),
}

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Werror-USERFATAL",
]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def read_known_issues():
    """Listed names of unit tests, as unit.UNIT.TEST, optionally with @CONFIG."""
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            name = line.strip().split(" ")[0]
            if name.startswith("unit."):
                names.add(name)
    return names


def sources(unit, rtl):
    files = [rtl / "prg_pkg.sv", rtl / "prg_ram_1r1w.sv", rtl / "prg_ram_1rw.sv", rtl / "prg_fifo.sv"]
    files += sorted(rtl.glob(f"prg_{unit}*.sv"))
    files.append(UNIT_DIR / unit / f"{UNITS[unit]['top']}.sv")
    missing = [str(f) for f in files if not f.exists()]
    if not (rtl / f"prg_{unit}.sv").exists():
        missing.append(str(rtl / f"prg_{unit}.sv"))
    return files, missing


def run_unit(unit, config_name, build_root, rtl, selected, seed, coverage=False):
    config = CONFIGS[config_name]
    tests = [t for t in UNITS[unit]["tests"] if config["tests"] is None or t in config["tests"]]
    if selected:
        tests = [t for t in tests if t in selected]
    if not tests:
        return []
    files, missing = sources(unit, rtl)
    if missing:
        print(f"{unit}/{config_name}: cannot run, missing {', '.join(missing)}")
        return [(unit, config_name, test, "not run") for test in tests]

    build_dir = build_root / f"{unit}_{config_name}{'_coverage' if coverage else ''}"
    sys.path[:0] = [str(UNIT_DIR), str(UNIT_DIR / unit), str(UNIT_DIR / "oot")]
    runner = get_runner("verilator")
    runner.build(
        sources=files,
        includes=[rtl],
        hdl_toplevel=UNITS[unit]["top"],
        parameters={name: config["params"][name] for name in UNITS[unit]["params"]},
        build_args=BUILD_ARGS + (COVERAGE_ARGS if coverage else []),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    outcome = []
    for test in tests:
        results = build_dir / f"results_{test}.xml"
        results.unlink(missing_ok=True)
        plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
        if coverage:
            # Every simulation writes its data on exit, so each test gets its own file
            coverage_file = build_dir / f"coverage_{test}.dat"
            coverage_file.unlink(missing_ok=True)
            plusargs.append(f"+verilator+coverage+file+{coverage_file}")
        try:
            runner.test(
                test_module=UNITS[unit]["module"],
                hdl_toplevel=UNITS[unit]["top"],
                testcase=test,
                seed=seed,
                plusargs=plusargs,
                extra_env={f"PRG_{name}": str(value) for name, value in config["params"].items()},
                build_dir=build_dir,
                test_dir=build_dir,
                results_xml=str(results),
            )
        except Exception as error:
            # An assertion stops Verilator with a non-zero exit, after cocotb has written its result
            print(f"{unit}/{config_name}/{test}: simulator exited abnormally: {error}")
        total, failed = get_results(results) if results.exists() else (0, 0)
        state = "pass" if total == 1 and failed == 0 else "FAIL" if total else "not run"
        outcome.append((unit, config_name, test, state))
    return outcome


def main():
    parser = argparse.ArgumentParser(description="Unit testbenches of the open-order table and the ledger")
    parser.add_argument("build", nargs="?", default=str(ROOT / "build" / "unit"), help="build folder")
    parser.add_argument("--unit", choices=sorted(UNITS), action="append", help="unit to test, default both")
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append", help="parameter set, default both")
    parser.add_argument("--test", action="append", help="test name, default all")
    parser.add_argument("--seed", type=int, default=20240611, help="random seed")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder, for example a mutated copy")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    args = parser.parse_args()

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    if args.coverage and not (args.unit or args.config or args.test):
        # A full run starts from no data, so nothing left by an older run is merged
        for stale in build_root.glob("*_coverage/coverage*.dat"):
            stale.unlink()

    outcome = []
    for unit in args.unit or ["oot", "ledger"]:
        for config_name in args.config or ["small", "large"]:
            try:
                outcome += run_unit(unit, config_name, build_root, Path(args.rtl).resolve(), args.test, args.seed,
                                   args.coverage)
            except Exception as error:
                print(f"{unit}/{config_name}: build or run failed: {error}")
                outcome.append((unit, config_name, "build", "not run"))

    # A listed failure counts as neither passed nor failed
    known = read_known_issues()
    shown = []
    for unit, config_name, test, state in outcome:
        listed = f"unit.{unit}.{test}" in known or f"unit.{unit}.{test}@{config_name}" in known
        if listed and state != "pass":
            state = f"known {state}"
        shown.append((unit, config_name, test, state))
    print()
    for unit, config_name, test, state in shown:
        print(f"{unit:8} {config_name:6} {test:22} {state}")
    passed = sum(state == "pass" for *_, state in shown)
    known_count = sum(state.startswith("known") for *_, state in shown)
    failed = len(shown) - passed - known_count
    if not shown:
        print("no unit test was selected")
        failed = 1
    if known_count:
        print(f"{known_count} known issue{'s' if known_count != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
