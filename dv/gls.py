#!/usr/bin/env python3
"""Run the smoke test and the reset check in Icarus on gate-level netlists of the small build.

Usage: python3 dv/gls.py NETLIST [--build DIR] [--only NAME,...]
       python3 dv/gls.py --units DIR [--stage final|synth|mixed] [--unit UNIT=FILE ...]
                         [--build DIR] [--only NAME,...]

NETLIST is a whole prg_top. With --units, prg_top is built from its RTL and every unit it
instantiates from DIR/<unit>/flow/results/asap7/<unit>/base: the routed netlist (final), the
synthesized one (synth) or the routed one where it exists and the synthesized one otherwise (mixed).
--unit names the file for one unit instead.
"""

import argparse
import os
import re
import sys
from pathlib import Path

from run import parse_results

DV = Path(__file__).resolve().parent
ROOT = DV.parent
TESTS = DV / "tests"
FLOW_HOME = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
CELLS = FLOW_HOME / "platforms" / "asap7" / "verilog" / "stdcell"
SIZES = {"ACCOUNTS": 4, "INSTRUMENTS": 256, "OPEN_ORDERS": 512}
SMALL = {f"PRG_{name}": str(value) for name, value in SIZES.items()}
MODULES = ("test_gate_reset", "test_smoke")
SEED = 20240611

# UNIT NETLISTS
UNITS = ("prg_ingress", "prg_ref", "prg_check", "prg_oot", "prg_ledger", "prg_rate", "prg_egress", "prg_csr")
UNIT_RESULTS = "{unit}/flow/results/asap7/{unit}/base"
ROUTED = ("6_final.v",)
SYNTHESIZED = ("1_synth.v", "1_2_yosys.v")  # the flow writes 1_2_yosys.v when it keeps 1_synth as a database
STAGES = {"final": ROUTED, "synth": SYNTHESIZED, "mixed": ROUTED + SYNTHESIZED}
WIDTH_WARNING = re.compile(r"warning: Port .* expects \d+ bit\(s\), given \d+")


class GlsError(Exception):
    pass


def cell_models():
    cells = sorted(CELLS.glob("*RVT*.v"))
    if not cells:
        raise GlsError(f"no ASAP7 cell models in {CELLS}")
    macro_models = [ROOT / line.strip() for line in (ROOT / "rtl" / "prg_asap7.f").read_text().splitlines()
                    if line.strip().startswith("rtl/asap7/")]
    return cells + [CELLS / "empty.v"] + macro_models


def rtl_modules():
    files = [line.strip() for line in (ROOT / "rtl" / "prg.f").read_text().splitlines()
             if line.strip() and not line.strip().startswith(("+", "-"))]
    return {Path(name).stem: ROOT / name for name in files}


def instances(top_text, modules):
    """Module, parameter names and connected port names of every instance in prg_top."""
    found = {}
    for module in modules:
        pattern = rf"^\s*{module}\s*(?:#\s*\((?P<params>.*?)\)\s*)?(?P<name>\w+)\s*\((?P<ports>.*?)\)\s*;"
        for match in re.finditer(pattern, top_text, re.M | re.S):
            found[match["name"]] = (module, re.findall(r"\.(\w+)\s*\(", match["params"] or ""),
                                    re.findall(r"\.(\w+)\s*\(", match["ports"]))
    return found


def find_netlist(directory, unit, stage):
    base = directory / UNIT_RESULTS.format(unit=unit)
    for name in STAGES[stage]:
        if (base / name).exists():
            return base / name
    raise GlsError(f"{unit}: no netlist, looked for {', '.join(STAGES[stage])} in {base}")


def netlist_ports(unit, text, path):
    modules = re.findall(r"^\s*module\s+(\S+?)\s*[(#;]", text, re.M)
    if modules != [unit]:
        raise GlsError(f"{path} holds modules {', '.join(modules) or 'none'}, expected {unit} alone")
    header = re.search(rf"^\s*module\s+{unit}\s*\((?P<ports>[^;]*?)\)\s*;", text, re.M | re.S)
    if not header:
        raise GlsError(f"{path}: cannot read the port list of {unit}")
    return header, re.findall(r"[^\s,]+", header["ports"])


def prepare_unit(unit, path, parameters, connected, out_dir):
    """Check the ports and give the netlist the parameters that prg_top overrides.

    The netlist has no parameters and Icarus refuses an override of one that is not declared, so a
    copy declares them with the sizes the unit was built for and stops elaboration on any other value.
    """
    text = path.read_text()
    header, ports = netlist_ports(unit, text, path)
    missing = sorted(set(connected) - set(ports))
    unconnected = sorted(set(ports) - set(connected))
    if missing or unconnected:
        raise GlsError(f"{unit}: ports of prg_top's instance not in {path}: {', '.join(missing) or 'none'}; "
                       f"netlist ports left open: {', '.join(unconnected) or 'none'}")
    if not parameters:
        return path
    unknown = [name for name in parameters if name not in SIZES]
    if unknown:
        raise GlsError(f"{unit}: prg_top overrides {', '.join(unknown)}, which has no small-build size here")

    declared = ", ".join(f"parameter {name} = {SIZES[name]}" for name in parameters)
    checks = "".join(f"\n  if ({name} != {SIZES[name]}) begin : gen_{name.lower()}_check\n"
                     f"    $error(\"{unit} netlist was built with {name} {SIZES[name]}\");\n  end\n"
                     for name in parameters)
    start = text.index("module", header.start())
    copy = out_dir / f"{unit}.v"
    copy.write_text(f"{text[:start]}module {unit} #({declared}) ({header['ports']});{checks}{text[header.end():]}")
    return copy


def unit_sources(directory, stage, chosen, out_dir):
    """Sources of prg_top from RTL with its units as netlists, and the netlist each unit came from."""
    modules = rtl_modules()
    top = modules.pop("prg_top")
    package = modules.pop("prg_pkg")
    found = instances(top.read_text(), modules)
    instantiated = {module for module, _, _ in found.values()}
    absent = [unit for unit in UNITS if unit not in instantiated]
    if absent:
        raise GlsError(f"prg_top does not instantiate {', '.join(absent)}")

    unknown = sorted(set(chosen) - set(UNITS))
    if unknown:
        raise GlsError(f"--unit names {', '.join(unknown)}, which is not a unit")

    out_dir.mkdir(parents=True, exist_ok=True)
    used = {}
    sources = [package]
    for name, (module, parameters, connected) in sorted(found.items()):
        if module not in UNITS:
            sources.append(modules[module])
            continue
        if module in used:
            raise GlsError(f"prg_top instantiates {module} more than once")
        used[module] = chosen.get(module) or find_netlist(directory, module, stage)
        if not used[module].exists():
            raise GlsError(f"{module}: no netlist at {used[module]}")
        sources.append(prepare_unit(module, used[module], parameters, connected, out_dir))
    return sources + [top], used


def width_warnings(log_file):
    if not log_file.exists():
        raise GlsError(f"no build log at {log_file}")
    return [line for line in log_file.read_text().splitlines() if WIDTH_WARNING.search(line)]


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("netlist", nargs="?", help="netlist of the whole prg_top at the small size")
    parser.add_argument("--units", help="folder with one layout folder per unit")
    parser.add_argument("--stage", choices=sorted(STAGES), default="final", help="unit netlists to use")
    parser.add_argument("--unit", action="append", default=[], metavar="UNIT=FILE",
                        help="netlist of one unit, instead of the one --stage picks")
    parser.add_argument("--build", default=str(ROOT / "build" / "gls"), help="build folder")
    parser.add_argument("--only", default="", help="comma-separated test modules")
    args = parser.parse_args()
    if bool(args.netlist) == bool(args.units):
        parser.error("give either a whole netlist or --units")
    if any("=" not in item for item in args.unit):
        parser.error("--unit takes UNIT=FILE")
    if args.unit and not args.units:
        parser.error("--unit needs --units")
    chosen = {unit: Path(path).resolve() for unit, path in (item.split("=", 1) for item in args.unit)}

    modules = [m for m in args.only.split(",") if m] or list(MODULES)
    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    log_file = build_dir / "build.log"
    try:
        if args.units:
            design, used = unit_sources(Path(args.units).resolve(), args.stage, chosen, build_dir / "netlists")
            parameters = dict(SIZES)
            unit_env = {"PRG_GATE_UNITS": "1"}
            defines = {"SYNTHESIS": 1}  # Icarus cannot parse the concurrent assertions of prg_top
        else:
            netlist = Path(args.netlist).resolve()
            if not netlist.exists():
                raise GlsError(f"no netlist at {netlist}")
            design, used = [netlist], {"prg_top": netlist}
            parameters, defines, unit_env = {}, {}, {}
        sources = design + cell_models()
    except (GlsError, OSError) as exc:
        print(f"gls: {exc}")
        print("gls: FAIL")
        return 1

    listing = "".join(f"{module}: {path}\n" for module, path in used.items())
    (build_dir / "netlists.txt").write_text(listing)
    print(listing, end="")

    from cocotb_tools import runner as cocotb_runner

    runner = cocotb_runner.get_runner("icarus")
    try:
        runner.build(
            sources=sources,
            hdl_toplevel="prg_top",
            parameters=parameters,
            defines=defines,
            build_args=["-g2012"],
            build_dir=build_dir,
            timescale=("1ns", "1ps"),
            always=True,
            log_file=log_file,
        )
        mismatched = width_warnings(log_file)
    except BaseException as exc:  # the runner raises SystemExit when iverilog fails
        print(f"gls: build failed ({type(exc).__name__}: {exc}), see {log_file}")
        print("gls: FAIL")
        return 1
    if mismatched:
        print("\n".join(mismatched))
        print(f"gls: {len(mismatched)} port width mismatches between prg_top and the netlists")
        print("gls: FAIL")
        return 1

    sys.path[:0] = [str(DV), str(TESTS)]
    failures = 0
    for module in modules:
        work = build_dir / module
        work.mkdir(parents=True, exist_ok=True)
        results = work / "results.xml"
        if results.exists():
            results.unlink()
        env = dict(SMALL, **unit_env, PRG_GATE_LEVEL="1", PRG_MODULE=module)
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
