#!/usr/bin/env python3
"""Run the smoke test and the reset check on a gate-level netlist of the small build in Icarus.

Usage: python3 dv/gls.py NETLIST [--build DIR] [--only NAME,...]
"""

import argparse
import os
import sys
from pathlib import Path

from run import parse_results

DV = Path(__file__).resolve().parent
ROOT = DV.parent
TESTS = DV / "tests"
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
SMALL = {"PRG_ACCOUNTS": "4", "PRG_INSTRUMENTS": "256", "PRG_OPEN_ORDERS": "512"}
MODULES = ("test_gate_reset", "test_smoke")
SEED = 20240611


def sources(netlist):
    cells = sorted(CELLS.glob("*RVT*.v"))
    if not cells:
        raise FileNotFoundError(f"no ASAP7 cell models in {CELLS}")
    macro_models = [ROOT / line.strip() for line in (ROOT / "rtl" / "prg_asap7.f").read_text().splitlines()
                    if line.strip().startswith("rtl/asap7/")]
    return [netlist] + cells + [CELLS / "empty.v"] + macro_models


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", help="netlist of prg_top at the small size (6_final.v)")
    parser.add_argument("--build", default=str(ROOT / "build" / "gls"), help="build folder")
    parser.add_argument("--only", default="", help="comma-separated test modules")
    args = parser.parse_args()

    netlist = Path(args.netlist).resolve()
    if not netlist.exists():
        print(f"no netlist at {netlist}")
        return 1
    modules = [m for m in args.only.split(",") if m] or list(MODULES)
    build_dir = Path(args.build).resolve()

    from cocotb_tools import runner as cocotb_runner

    runner = cocotb_runner.get_runner("icarus")
    runner.build(
        sources=sources(netlist),
        hdl_toplevel="prg_top",
        build_args=["-g2012"],
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        always=True,
        log_file=build_dir / "build.log",
    )

    sys.path[:0] = [str(DV), str(TESTS)]
    failures = 0
    for module in modules:
        work = build_dir / module
        work.mkdir(parents=True, exist_ok=True)
        results = work / "results.xml"
        if results.exists():
            results.unlink()
        env = dict(SMALL, PRG_GATE_LEVEL="1", PRG_MODULE=module)
        try:
            runner.test(
                test_module=module,
                hdl_toplevel="prg_top",
                hdl_toplevel_lang="verilog",
                build_dir=build_dir,
                test_dir=work,
                results_xml=results,
                seed=SEED,
                extra_env=env,
                log_file=work / "sim.log",
            )
        except BaseException as exc:  # the runner raises SystemExit when the simulator fails
            print(f"{module}: simulator exited early ({type(exc).__name__})")
        outcome = parse_results(results)
        if not outcome:
            failures += 1
            print(f"{module}: NOT RUN, see {work / 'sim.log'}")
        for name, (status, sim_ns, wall) in outcome.items():
            failures += status != "PASS"
            print(f"{module}.{name}: {status} ({float(sim_ns or 0) / 1000:.1f} us simulated, {float(wall or 0):.0f} s)")
    print("gls: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
