#!/usr/bin/env python3
import argparse
import concurrent.futures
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
    "ram": dict(
        top="prg_ram_tb",
        params=[],
        module="test_ram",
        tests=["full_sweep", "random_mixed"],
        configs=["macros", "flops"],
        rtl=["prg_ram_1r1w.sv", "prg_ram_1rw.sv", "prg_ram_read_select.sv", "asap7/*.sv"],
        bench=["prg_ram_tb_pkg.sv", "prg_ram_check.sv"],
        # Every tile is flattened into one large C++ model, which compiles in half the time without
        # optimisation and still simulates in seconds.
        build_args=["-CFLAGS", "-O0"],
    ),
}

# The small set runs every test, the large one the random test at the top of every range. The RAM
# bench runs once with the macro models and once with flop arrays.
CONFIGS = {
    "small": dict(params=dict(ACCOUNTS=4, INSTRUMENTS=256, OPEN_ORDERS=512), tests=None),
    "large": dict(params=dict(ACCOUNTS=64, INSTRUMENTS=4096, OPEN_ORDERS=8192), tests=["random_mixed"]),
    "macros": dict(params=dict(RAM_MACROS=1), tests=None, defines=dict(PRG_ASAP7_MACROS=1)),
    "flops": dict(params=dict(RAM_MACROS=0), tests=None),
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

# Builds and tests at once. A test takes one core and a build two (make -j2).
DEFAULT_JOBS = 8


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
    if "rtl" in UNITS[unit]:
        files = []
        for pattern in UNITS[unit]["rtl"]:
            found = sorted(rtl.glob(pattern))
            files += found or [rtl / pattern]
        files += [UNIT_DIR / unit / name for name in UNITS[unit]["bench"]]
        files.append(UNIT_DIR / unit / f"{UNITS[unit]['top']}.sv")
        return files, [str(f) for f in files if not f.exists()]
    files = [rtl / "prg_pkg.sv", rtl / "prg_ram_1r1w.sv", rtl / "prg_ram_1rw.sv", rtl / "prg_fifo.sv"]
    files += sorted(rtl.glob(f"prg_{unit}*.sv"))
    files.append(UNIT_DIR / unit / f"{UNITS[unit]['top']}.sv")
    missing = [str(f) for f in files if not f.exists()]
    if not (rtl / f"prg_{unit}.sv").exists():
        missing.append(str(rtl / f"prg_{unit}.sv"))
    return files, missing


def unit_tests(unit, config_name, selected):
    config = CONFIGS[config_name]
    tests = [t for t in UNITS[unit]["tests"] if config["tests"] is None or t in config["tests"]]
    if selected:
        tests = [t for t in tests if t in selected]
    return tests


def build_dir_of(unit, config_name, build_root, coverage):
    return build_root / f"{unit}_{config_name}{'_coverage' if coverage else ''}"


def build_unit(unit, config_name, build_root, rtl, coverage):
    """Builds one unit bench; returns the build log and the error, if any."""
    config = CONFIGS[config_name]
    build_dir = build_dir_of(unit, config_name, build_root, coverage)
    build_dir.mkdir(parents=True, exist_ok=True)
    log = build_dir / "build.log"
    log.unlink(missing_ok=True)
    error = None
    try:
        get_runner("verilator").build(
            sources=sources(unit, rtl)[0],
            includes=[rtl],
            hdl_toplevel=UNITS[unit]["top"],
            parameters={name: config["params"][name] for name in UNITS[unit]["params"]},
            defines=config.get("defines", {}),
            build_args=BUILD_ARGS + UNITS[unit].get("build_args", []) + (COVERAGE_ARGS if coverage else []),
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            log_file=log,
        )
    except BaseException as exception:  # the runner raises SystemExit when Verilator is missing
        error = exception
    return (log.read_text(errors="replace") if log.exists() else ""), error


def run_test(unit, config_name, test, build_root, seed, coverage):
    """Runs one test in its own folder under the build; returns its state and its output."""
    config = CONFIGS[config_name]
    build_dir = build_dir_of(unit, config_name, build_root, coverage)
    work = build_dir / test
    work.mkdir(exist_ok=True)
    log = work / "sim.log"
    log.unlink(missing_ok=True)
    results = build_dir / f"results_{test}.xml"
    results.unlink(missing_ok=True)
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if coverage:
        # Every simulation writes its data on exit, so each test gets its own file
        coverage_file = build_dir / f"coverage_{test}.dat"
        coverage_file.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{coverage_file}")
    note = ""
    try:
        get_runner("verilator").test(
            test_module=UNITS[unit]["module"],
            hdl_toplevel=UNITS[unit]["top"],
            hdl_toplevel_lang="verilog",
            testcase=test,
            seed=seed,
            plusargs=plusargs,
            extra_env={f"PRG_{name}": str(value) for name, value in config["params"].items()},
            build_dir=build_dir,
            test_dir=work,
            results_xml=str(results),
            log_file=log,
        )
    except Exception as error:
        # An assertion stops Verilator with a non-zero exit, after cocotb has written its result
        note = f"{unit}/{config_name}/{test}: simulator exited abnormally: {error}\n"
    total, failed = get_results(results) if results.exists() else (0, 0)
    state = "pass" if total == 1 and failed == 0 else "FAIL" if total else "not run"
    output = log.read_text(errors="replace") if log.exists() else ""
    return state, output + note


def run_all(pairs, build_root, rtl, selected, seed, coverage, jobs):
    """Builds every unit and configuration and runs their tests, up to jobs at once.

    Each log is printed whole when its build or test ends. Returns (unit, config, test, state) in the order of
    pairs and tests.
    """
    states = {}
    tests = {pair: unit_tests(*pair, selected) for pair in pairs}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, jobs)) as pool:
        running = {}
        for unit, config_name in pairs:
            if not tests[(unit, config_name)]:
                continue
            missing = sources(unit, rtl)[1]
            if missing:
                print(f"{unit}/{config_name}: cannot run, missing {', '.join(missing)}")
                states.update({(unit, config_name, test): "not run" for test in tests[(unit, config_name)]})
                continue
            future = pool.submit(build_unit, unit, config_name, build_root, rtl, coverage)
            running[future] = (unit, config_name, None)
        while running:
            done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                unit, config_name, test = running.pop(future)
                if test is None:
                    output, error = future.result()
                    print(output, end="", flush=True)
                    if error is not None:
                        print(f"{unit}/{config_name}: build or run failed: {error}", flush=True)
                        states[(unit, config_name, "build")] = "not run"
                        continue
                    for name in tests[(unit, config_name)]:
                        job = pool.submit(run_test, unit, config_name, name, build_root, seed, coverage)
                        running[job] = (unit, config_name, name)
                    continue
                try:
                    state, output = future.result()
                except Exception as error:
                    state, output = "not run", f"{unit}/{config_name}/{test}: build or run failed: {error}\n"
                print(output, end="", flush=True)
                states[(unit, config_name, test)] = state

    outcome = []
    for unit, config_name in pairs:
        if (unit, config_name, "build") in states:
            outcome.append((unit, config_name, "build", "not run"))
        outcome += [(unit, config_name, test, states[(unit, config_name, test)]) for test in tests[(unit, config_name)]
                    if (unit, config_name, test) in states]
    return outcome


def main():
    parser = argparse.ArgumentParser(description="Unit testbenches of the open-order table, the ledger and the RAM "
                                     "wrappers")
    parser.add_argument("build", nargs="?", default=str(ROOT / "build" / "unit"), help="build folder")
    parser.add_argument("--unit", choices=sorted(UNITS), action="append", help="unit to test, default all")
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append",
                        help="parameter set, default every set of the unit")
    parser.add_argument("--test", action="append", help="test name, default all")
    parser.add_argument("--seed", type=int, default=20240611, help="random seed")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder, for example a mutated copy")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--jobs", type=int, default=DEFAULT_JOBS,
                        help=f"builds and tests run at once (default {DEFAULT_JOBS})")
    args = parser.parse_args()

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    if args.coverage and not (args.unit or args.config or args.test):
        # A full run starts from no data, so nothing left by an older run is merged
        for stale in build_root.glob("*_coverage/coverage*.dat"):
            stale.unlink()

    sys.path[:0] = [str(UNIT_DIR)] + [str(UNIT_DIR / unit) for unit in UNITS]
    pairs = [(unit, config_name) for unit in args.unit or list(UNITS)
             for config_name in args.config or UNITS[unit].get("configs", ["small", "large"])
             if config_name in UNITS[unit].get("configs", ["small", "large"])]
    outcome = run_all(pairs, build_root, Path(args.rtl).resolve(), args.test, args.seed, args.coverage, args.jobs)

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
