#!/usr/bin/env python3
import argparse
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

BENCH_DIR = Path(__file__).resolve().parent
ROOT = BENCH_DIR.parents[2]
RTL = ["prg_oe_pkg.sv", "prg_fifo.sv", "prg_ram_read_select.sv", "prg_ram_1r1w.sv", "prg_oe_rxfifo.sv",
       "prg_oe_rxparse.sv", "prg_oe_rxout.sv"]
TOP = "prg_oe_rxpath_tb"
TESTS = ["mixed_traffic", "latency", "trims_and_ranges", "gaps_and_stalls", "app_fifo_full", "host_fifo_full",
         "reset_mid_traffic", "receive_errors", "host_marks"]
# Every test runs at the default size; the smallest and largest table run the mixed traffic and the receive errors
CONFIGS = {
    "default": dict(CONNECTIONS=8, tests=TESTS),
    "small": dict(CONNECTIONS=4, tests=["mixed_traffic", "gaps_and_stalls", "receive_errors"]),
    "large": dict(CONNECTIONS=32, tests=["mixed_traffic", "gaps_and_stalls", "receive_errors"]),
}
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique", "-Wno-fatal", "-Werror-USERFATAL"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]


def main():
    parser = argparse.ArgumentParser(description="Unit testbench of the receive parse and output units")
    parser.add_argument("build", nargs="?", default=str(ROOT / "build" / "oe_unit" / "rxpath"), help="build folder")
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append", help="size, default all")
    parser.add_argument("--test", action="append", help="test name, default all of the size")
    parser.add_argument("--seed", type=int, default=20240611, help="random seed")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder, for example a mutated copy")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    args = parser.parse_args()

    rtl = Path(args.rtl).resolve()
    sys.path.insert(0, str(BENCH_DIR))
    outcome = []
    for name in args.config or list(CONFIGS):
        config = CONFIGS[name]
        build_dir = Path(args.build).resolve() / name
        runner = get_runner("verilator")
        runner.build(
            sources=[rtl / file for file in RTL] + [BENCH_DIR / f"{TOP}.sv"],
            includes=[rtl],
            hdl_toplevel=TOP,
            parameters=dict(CONNECTIONS=config["CONNECTIONS"]),
            build_args=BUILD_ARGS + (COVERAGE_ARGS if args.coverage else []),
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
        )
        for test in config["tests"]:
            if args.test and test not in args.test:
                continue
            results = build_dir / f"results_{test}.xml"
            results.unlink(missing_ok=True)
            try:
                runner.test(
                    test_module="test_rxpath",
                    hdl_toplevel=TOP,
                    hdl_toplevel_lang="verilog",
                    testcase=test,
                    seed=args.seed,
                    plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
                    + ([f"+verilator+coverage+file+{build_dir / f'coverage_{test}.dat'}"] if args.coverage else []),
                    extra_env=dict(PRG_CONNECTIONS=str(config["CONNECTIONS"])),
                    build_dir=build_dir,
                    test_dir=build_dir / test,
                    results_xml=str(results),
                )
            except Exception as error:  # an assertion stops the simulator after cocotb wrote its result
                print(f"{name}/{test}: simulator exited abnormally: {error}")
            total, failed = get_results(results) if results.exists() else (0, 0)
            outcome.append((name, test, "pass" if total == 1 and failed == 0 else "FAIL"))

    print()
    for name, test, state in outcome:
        print(f"{name:8} {test:20} {state}")
    passed = sum(state == "pass" for *_, state in outcome)
    print(f"{passed} passed, {len(outcome) - passed} failed")
    return 0 if outcome and passed == len(outcome) else 1


if __name__ == "__main__":
    sys.exit(main())
