#!/usr/bin/env python3
"""Run the smoke test and the reset check in Icarus on gate-level netlists of the small build.

Usage: python3 dv/gls.py NETLIST [--build DIR] [--only NAME,...]
       python3 dv/gls.py --units DIR [--stage final|synth|mixed] [--unit UNIT=FILE ...]
                         [--sdf slow|fast] [--build DIR] [--only NAME,...]

NETLIST is a whole prg_top. With --units, prg_top is built from its RTL and every unit it
instantiates from DIR/<unit>/flow/results/asap7/<unit>/base: the routed netlist (final), the
synthesized one (synth) or the routed one where it exists and the synthesized one otherwise (mixed).
--unit names the file for one unit instead.

--sdf runs the routed netlists with their routed delays at the slow or fast corner, written by
OpenROAD from each unit's 6_final database and parasitics, and a clock of the period in
syn/constraints.sdc. Without it the netlists run without delays at the testbench's own clock.
"""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

from run import parse_results

DV = Path(__file__).resolve().parent
ROOT = DV.parent
SYN = ROOT / "syn"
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

# ROUTED DELAYS
# Each view takes the flow's corner and, from the (min::max) pair OpenSTA writes for every arc,
# the value that matches it. Icarus picks the same member of a triple through -T.
SDF_VIEWS = {"slow": ("WC", max, "max"), "fast": ("BC", min, "min")}
ROUTED_FILES = ("6_final.odb", "6_final.spef", "6_final.sdc")
MACRO_CELLS = ("fakeram7_", "fakeregfile_")
SDF_MESSAGE = re.compile(r"SDF (ERROR|WARNING)|Unable to match ModPath|Could not find|intermodpath")
SDF_TOKEN = re.compile(r'\(|\)|"[^"]*"|(?:\\.|[^\s()\\])+')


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
    """Module, parameter names, connected port names and port connections of every instance in prg_top."""
    found = {}
    for module in modules:
        pattern = rf"^\s*{module}\s*(?:#\s*\((?P<params>.*?)\)\s*)?(?P<name>\w+)\s*\((?P<ports>.*?)\)\s*;"
        for match in re.finditer(pattern, top_text, re.M | re.S):
            wiring = dict(re.findall(r"\.(\w+)\s*\(\s*([^()]*?)\s*\)", match["ports"]))
            found[match["name"]] = (module, re.findall(r"\.(\w+)\s*\(", match["params"] or ""),
                                    re.findall(r"\.(\w+)\s*\(", match["ports"]), wiring)
    return found


def top_inputs(top_text):
    header = top_text[:top_text.index(");")]
    return set(re.findall(r"^\s*input\s+(?:\w+\s+)?(?:\[[^\]]*\]\s*)*(\w+)", header, re.M))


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


def prepare_unit(unit, path, parameters, connected, out_dir, plain=False):
    """Check the ports and give the netlist the parameters that prg_top overrides.

    The netlist has no parameters and Icarus refuses an override of one that is not declared, so a
    copy declares them with the sizes the unit was built for and stops elaboration on any other value.
    With plain set, the copy also has no escaped identifiers.
    """
    text = path.read_text()
    if plain:
        text = rename_escaped(text, path)
    header, ports = netlist_ports(unit, text, path)
    missing = sorted(set(connected) - set(ports))
    unconnected = sorted(set(ports) - set(connected))
    if missing or unconnected:
        raise GlsError(f"{unit}: ports of prg_top's instance not in {path}: {', '.join(missing) or 'none'}; "
                       f"netlist ports left open: {', '.join(unconnected) or 'none'}")
    if not parameters and not plain:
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
    declaration = f" #({declared})" if parameters else ""
    copy.write_text(f"{text[:start]}module {unit}{declaration} ({header['ports']});{checks}{text[header.end():]}")
    return copy


def unit_sources(directory, stage, chosen, out_dir, plain=False):
    """Sources of prg_top from RTL with its units as netlists, the netlist each unit came from and
    the instances of prg_top."""
    modules = rtl_modules()
    top = modules.pop("prg_top")
    package = modules.pop("prg_pkg")
    found = instances(top.read_text(), modules)
    instantiated = {module for module, _, _, _ in found.values()}
    absent = [unit for unit in UNITS if unit not in instantiated]
    if absent:
        raise GlsError(f"prg_top does not instantiate {', '.join(absent)}")

    unknown = sorted(set(chosen) - set(UNITS))
    if unknown:
        raise GlsError(f"--unit names {', '.join(unknown)}, which is not a unit")

    out_dir.mkdir(parents=True, exist_ok=True)
    used = {}
    sources = [package]
    for name, (module, parameters, connected, _) in sorted(found.items()):
        if module not in UNITS:
            sources.append(modules[module])
            continue
        if module in used:
            raise GlsError(f"prg_top instantiates {module} more than once")
        used[module] = chosen.get(module) or find_netlist(directory, module, stage)
        if not used[module].exists():
            raise GlsError(f"{module}: no netlist at {used[module]}")
        sources.append(prepare_unit(module, used[module], parameters, connected, out_dir, plain))
    return sources + [top], used, found


# ROUTED DELAYS


def constraint(pattern, what):
    match = re.search(pattern, (SYN / "constraints.sdc").read_text(), re.M)
    if not match:
        raise GlsError(f"syn/constraints.sdc has no {what}")
    return int(match[1])


def plain_name(name):
    return re.sub(r"[^A-Za-z0-9_]", "_", name)


def rename_escaped(text, path):
    """Give every escaped identifier a plain name, because the SDF reader of Icarus takes no escapes."""
    escaped = set(re.findall(r"\\(\S+)\s", text))
    taken = set(re.findall(r"[A-Za-z_][A-Za-z0-9_$]*", re.sub(r"\\\S+\s", " ", text)))
    plain = {}
    for name in escaped:
        plain.setdefault(plain_name(name), []).append(name)
    clashes = sorted(name for name, sources in plain.items() if len(sources) > 1 or name in taken)
    if clashes:
        raise GlsError(f"{path}: escaped names clash once made plain: {', '.join(clashes[:5])}")
    return re.sub(r"\\(\S+)\s", lambda match: plain_name(match[1]) + " ", text)


def corner_libraries(corner, work):
    """The Liberty files that the flow reads at one corner, as syn/config.mk sets them."""
    command = [str(SYN / "pnr.sh"), str(work), "small", f"print-{corner}_LIB_FILES"]
    result = subprocess.run(command, capture_output=True, text=True)
    match = re.search(rf"^{corner}_LIB_FILES:(.*)$", result.stdout, re.M)
    if result.returncode or not match or not match[1].split():
        raise GlsError(f"the flow named no {corner} Liberty files: {result.stderr.strip()[-300:]}")
    libraries = match[1].split()
    absent = [name for name in libraries if not Path(name).exists()]
    if absent:
        raise GlsError(f"Liberty files not found: {', '.join(absent)}")
    return libraries


def write_sdf(unit, results, libraries, sdf):
    """Routed delays of one unit from OpenROAD, and the worst slacks it reports at that corner."""
    absent = [name for name in ROUTED_FILES if not (results / name).exists()]
    if absent:
        raise GlsError(f"{unit}: no {', '.join(absent)} in {results}")
    if sdf.exists():
        sdf.unlink()
    log = sdf.with_suffix(".log")
    env = dict(os.environ, PRG_SDF_LIBS=" ".join(libraries), PRG_SDF_RESULTS=str(results), PRG_SDF_FILE=str(sdf))
    command = ["openroad", "-threads", "2", "-no_splash", "-exit", str(SYN / "sdf.tcl")]
    try:
        with log.open("w") as handle:
            result = subprocess.run(command, env=env, stdout=handle, stderr=subprocess.STDOUT, timeout=1800)
    except (OSError, subprocess.TimeoutExpired) as exc:
        raise GlsError(f"{unit}: OpenROAD did not write the SDF ({exc})") from exc
    if result.returncode or not sdf.exists():
        raise GlsError(f"{unit}: OpenROAD did not write the SDF, see {log}")
    return re.findall(r"worst slack (max|min) (\S+)", log.read_text())


def sdf_tree(text, path):
    stack = [[]]
    for token in SDF_TOKEN.findall(text):
        if token == "(":
            stack.append([])
        elif token == ")":
            if len(stack) == 1:
                raise GlsError(f"{path}: unbalanced parentheses")
            item = stack.pop()
            stack[-1].append(item)
        else:
            stack[-1].append(token)
    if len(stack) != 1 or len(stack[0]) != 1 or stack[0][0][:1] != ["DELAYFILE"]:
        raise GlsError(f"{path}: not one DELAYFILE")
    return stack[0][0]


def sdf_identifier(token):
    return plain_name(unescape(token))


def unescape(token):
    return re.sub(r"\\(.)", r"\1", token)


def sdf_pin(token):
    """An instance pin or a port of the unit, with the instance name made plain."""
    parts = re.findall(r"(?:\\.|[^/\\])+", token)
    if len(parts) == 1:
        return None, unescape(token)
    return sdf_identifier("/".join(parts[:-1])), unescape(parts[-1])


def sdf_delays(values, pick, path):
    """Rise and fall delays in ns from the value list of an arc; None where a value is empty."""
    delays = []
    for value in values:
        if not isinstance(value, list) or len(value) > 1:
            raise GlsError(f"{path}: delay value {value} is not a single triple")
        numbers = [float(number) for number in "".join(value).split(":") if number]
        delays.append(pick(numbers) / 1000 if numbers else None)
    if len(delays) == 1:
        delays *= 2
    if len(delays) != 2:
        raise GlsError(f"{path}: arc with {len(delays)} delays, expected a rise and a fall")
    return delays


def combine(first, second, pick):
    return [a if b is None else b if a is None else pick(a, b) for a, b in zip(first, second)]


def delay_text(delays):
    return " ".join("()" if delay is None else f"({delay:.6f})" for delay in delays)


def edge_text(item):
    return item if isinstance(item, str) else f"({item[0]} {item[1]})"


def icarus_sdf(path, pick, port_delays):
    """The SDF that OpenSTA writes, rewritten for the SDF reader of Icarus.

    Icarus takes the delays in the time unit of each cell model and ignores TIMESCALE, so they are
    written in ns. It rounds them to the 1 ps precision of the cell models, so wires under 0.5 ps
    are left out, which halves the time it takes to annotate. Its reader cannot parse the COND
    expressions of OpenSTA, so each pin pair gets one arc with the slower or faster of their values.
    Timing checks are dropped because Icarus does not run them. The macro models have no specify
    block, so a macro's clock-to-output delay is added to the wires that leave its outputs. Wires
    from a port that the testbench drives get the unit's minimum input delay, because the bench
    changes its inputs exactly at the clock edge.
    """
    tree = sdf_tree(path.read_text(), path)
    header = {item[0]: item[1:] for item in tree[1:] if item[0] != "CELL"}
    if header.get("TIMESCALE") != ["1ps"] or header.get("DIVIDER") != ["/"]:
        raise GlsError(f"{path}: expected TIMESCALE 1ps and DIVIDER /, found {header.get('TIMESCALE')}, "
                       f"{header.get('DIVIDER')}")
    cells = [item for item in tree[1:] if item[0] == "CELL"]

    def parts(cell):
        celltype = next(item[1].strip('"') for item in cell if isinstance(item, list) and item[0] == "CELLTYPE")
        instance = next(item[1:] for item in cell if isinstance(item, list) and item[0] == "INSTANCE")
        entries = [entry for item in cell if isinstance(item, list) and item[0] == "DELAY"
                   for block in item[1:] if block[0] == "ABSOLUTE" for entry in block[1:]]
        if any(isinstance(item, list) and item[0] == "DELAY" and block[0] != "ABSOLUTE"
               for item in cell for block in item[1:] if isinstance(block, list)):
            raise GlsError(f"{path}: {celltype} {instance} has delays other than ABSOLUTE")
        return celltype, instance, entries

    counts = {"cells": 0, "arcs": 0, "folded": 0, "wires": 0, "short": 0, "checks": 0, "macro_arcs": 0,
              "input_wires": 0}
    macro_outputs = {}
    for cell in cells:
        celltype, instance, entries = parts(cell)
        if not celltype.startswith(MACRO_CELLS):
            continue
        for entry in entries:
            if entry[0] != "IOPATH":
                raise GlsError(f"{path}: macro {celltype} has a {entry[0]} entry")
            key = (sdf_identifier(instance[0]), unescape(entry[2]))
            delays = sdf_delays(entry[3:], pick, path)
            macro_outputs[key] = combine(macro_outputs.get(key, [None, None]), delays, pick)
            counts["macro_arcs"] += 1

    out = [f'(DELAYFILE\n (SDFVERSION {header["SDFVERSION"][0]})\n (DESIGN {header["DESIGN"][0]})\n'
           " (DIVIDER /)\n (TIMESCALE 1ns)"]
    for cell in cells:
        celltype, instance, entries = parts(cell)
        counts["checks"] += sum(len(item) - 1 for item in cell if isinstance(item, list) and item[0] == "TIMINGCHECK")
        if celltype.startswith(MACRO_CELLS):
            continue
        arcs = {}
        wires = []
        for entry in entries:
            if entry[0] == "COND":
                entry = entry[-1]
                counts["folded"] += 1
            if entry[0] == "IOPATH":
                key = (edge_text(entry[1]), entry[2])
                delays = sdf_delays(entry[3:], pick, path)
                arcs[key] = combine(arcs[key], delays, pick) if key in arcs else delays
            elif entry[0] == "INTERCONNECT":
                source, sink = sdf_pin(entry[1]), sdf_pin(entry[2])
                delays = sdf_delays(entry[3:], pick, path)
                extra = macro_outputs.get(source) if source[0] else None
                if source[0] is None and source[1] in port_delays:
                    extra = [port_delays[source[1]] / 1000] * 2
                    counts["input_wires"] += 1
                if extra:
                    delays = [None if delay is None else delay + add for delay, add in zip(delays, extra)]
                if all(delay is None or delay < 0.0005 for delay in delays):
                    counts["short"] += 1
                    continue
                ends = ["/".join(name for name in pin if name) for pin in (source, sink)]
                wires.append(f"    (INTERCONNECT {ends[0]} {ends[1]} {delay_text(delays)})")
            else:
                raise GlsError(f"{path}: {celltype} has an unexpected {entry[0]} entry")
        if not arcs and not wires:
            continue
        name = sdf_identifier(instance[0]) if instance else ""
        body = [f"    (IOPATH {source} {sink} {delay_text(delays)})" for (source, sink), delays in arcs.items()]
        out.append(f' (CELL\n  (CELLTYPE "{celltype}")\n  (INSTANCE {name})\n  (DELAY\n   (ABSOLUTE\n'
                   + "\n".join(body + wires) + "\n   )\n  )\n )")
        counts["cells"] += 1
        counts["arcs"] += len(arcs)
        counts["wires"] += len(wires)
    return "\n".join(out) + "\n)\n", counts


def unit_input_delays(results, wiring, inputs):
    """Minimum input delay in ps, from the unit's SDC, of each unit port bit that a prg_top input drives."""
    delays = {}
    pattern = r"^set_input_delay (\S+) .*-min .*\[get_ports (?:\{([^}]+)\}|([^\s\]]+))\]"
    for value, braced, bare in re.findall(pattern, (results / "6_final.sdc").read_text(), re.M):
        port = braced or bare
        if wiring.get(port.split("[")[0]) in inputs:
            delays[port] = float(value)
    return delays


def timed_cell_models(out_dir):
    """Copies of the cell models with 1 ps precision, so that the delays are not rounded to 10 ps."""
    out_dir.mkdir(parents=True, exist_ok=True)
    copies = []
    for model in cell_models():
        if model.parent != CELLS or model.name == "empty.v":
            copies.append(model)
            continue
        text, count = re.subn(r"`timescale\s+1ns\s*/\s*10ps", "`timescale 1ns/1ps", model.read_text())
        if not count:
            raise GlsError(f"{model}: no `timescale 1ns/10ps to replace")
        copy = out_dir / model.name
        copy.write_text(text)
        copies.append(copy)
    return copies


def routed_delays(view, directory, found, out_dir):
    """One Icarus SDF per unit and the module that annotates them, with the cell models to use."""
    corner, pick, _ = SDF_VIEWS[view]
    out_dir.mkdir(parents=True, exist_ok=True)
    libraries = corner_libraries(corner, out_dir / "flow")
    inputs = top_inputs(rtl_modules()["prg_top"].read_text())
    calls = []
    for name, (module, _, _, wiring) in sorted(found.items()):
        if module not in UNITS:
            continue
        results = directory / UNIT_RESULTS.format(unit=module)
        started = time.monotonic()
        raw = out_dir / f"{module}.{corner}.sdf"
        slacks = write_sdf(module, results, libraries, raw)
        text, counts = icarus_sdf(raw, pick, unit_input_delays(results, wiring, inputs))
        sdf = out_dir / f"{module}.{view}.sdf"
        sdf.write_text(text)
        print(f"{module}: {corner} " + ", ".join(f"worst {kind} slack {value} ps" for kind, value in slacks)
              + f"; {counts['cells']} cells with {counts['arcs']} arcs ({counts['folded']} COND entries folded), "
              f"{counts['wires']} wires ({counts['input_wires']} from testbench inputs) and {counts['short']} "
              f"under 0.5 ps left out, {counts['macro_arcs']} macro arcs moved to wires, {counts['checks']} "
              f"timing checks dropped ({time.monotonic() - started:.0f} s)")
        calls.append(f'    $sdf_annotate("{sdf}", prg_top.{name});')
    annotate = out_dir / "prg_gls_annotate.v"
    annotate.write_text("module prg_gls_annotate;\n  initial begin\n" + "\n".join(calls) + "\n  end\nendmodule\n")
    return [annotate], timed_cell_models(out_dir / "cells")


def sdf_messages(log_file):
    if not log_file.exists():
        return [f"no log at {log_file}"]
    return [line for line in log_file.read_text(errors="replace").splitlines() if SDF_MESSAGE.search(line)]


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
    parser.add_argument("--sdf", choices=sorted(SDF_VIEWS), help="run with the routed delays of this corner")
    parser.add_argument("--build", default=str(ROOT / "build" / "gls"), help="build folder")
    parser.add_argument("--only", default="", help="comma-separated test modules")
    args = parser.parse_args()
    if bool(args.netlist) == bool(args.units):
        parser.error("give either a whole netlist or --units")
    if any("=" not in item for item in args.unit):
        parser.error("--unit takes UNIT=FILE")
    if args.unit and not args.units:
        parser.error("--unit needs --units")
    if args.sdf and (not args.units or args.unit or args.stage != "final"):
        parser.error("--sdf needs --units with the routed netlists (--stage final) and no --unit")
    chosen = {unit: Path(path).resolve() for unit, path in (item.split("=", 1) for item in args.unit)}

    modules = [m for m in args.only.split(",") if m] or list(MODULES)
    build_dir = Path(args.build).resolve()
    build_dir.mkdir(parents=True, exist_ok=True)
    log_file = build_dir / "build.log"
    build_args, timescale, timed_env = ["-g2012"], ("1ns", "1ps"), {}
    try:
        if args.units:
            directory = Path(args.units).resolve()
            design, used, found = unit_sources(directory, args.stage, chosen, build_dir / "netlists", bool(args.sdf))
            parameters = dict(SIZES)
            unit_env = {"PRG_GATE_UNITS": "1"}
            defines = {"SYNTHESIS": 1}  # Icarus cannot parse the concurrent assertions of prg_top
        else:
            netlist = Path(args.netlist).resolve()
            if not netlist.exists():
                raise GlsError(f"no netlist at {netlist}")
            design, used = [netlist], {"prg_top": netlist}
            parameters, defines, unit_env = {}, {}, {}
        if args.sdf:
            # The clock runs at the period the layout was timed for, and the monitor samples the
            # outputs when the receivers' budget says they must have settled. Half of 2777 ps needs
            # a precision finer than 1 ps.
            period = constraint(r"^set clk_period (\d+)", "clock period")
            budget = constraint(r"^set_output_delay -clock i_clk -max (\d+) \[all_outputs\]", "output budget")
            annotate, cells = routed_delays(args.sdf, directory, found, build_dir / "sdf")
            sources = design + annotate + cells
            build_args += ["-gspecify", "-ginterconnect", f"-T{SDF_VIEWS[args.sdf][2]}", "-s", "prg_gls_annotate"]
            timescale = ("1ns", "1fs")
            timed_env = {"PRG_CLOCK_NS": f"{period / 1000:g}", "PRG_SAMPLE_NS": f"{(period - budget) / 1000:g}"}
            print(f"clock {period} ps, outputs sampled {period - budget} ps after the edge")
        else:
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
            build_args=build_args,
            build_dir=build_dir,
            timescale=timescale,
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
    runs = [(module, [module]) for module in modules]
    if args.sdf:
        # Icarus takes minutes to annotate the delays, so the tests share one simulation, the
        # reset check first because it needs the flops at X.
        runs = [(f"tests_{args.sdf}", sorted(modules, key=lambda name: name != "test_gate_reset"))]
    for label, group in runs:
        work = build_dir / label
        work.mkdir(parents=True, exist_ok=True)
        results = work / "results.xml"
        if results.exists():
            results.unlink()
        env = dict(SMALL, **unit_env, **timed_env, PRG_GATE_LEVEL="1", PRG_MODULE=",".join(group))
        try:
            runner.test(
                test_module=group,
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
            print(f"{label}: simulator exited early ({type(exc).__name__})")
        outcome = parse_results(results)
        if len(outcome) < len(group):
            failures += 1
            print(f"{label}: {len(group) - len(outcome)} of {len(group)} test modules NOT RUN, see {work / 'sim.log'}")
        if args.sdf:
            messages = sdf_messages(work / "sim.log")
            if messages:
                failures += 1
                print("\n".join(messages[:10]))
                print(f"{label}: {len(messages)} messages from the SDF annotation")
        for name, (status, sim_ns, wall) in outcome.items():
            failures += status != "PASS"
            print(f"{label}.{name}: {status} ({float(sim_ns or 0) / 1000:.1f} us simulated, {float(wall or 0):.0f} s)")
    print("gls: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
