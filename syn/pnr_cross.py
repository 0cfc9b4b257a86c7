#!/usr/bin/env python3
"""Time the paths between the routed units of the small build at both corners.

Usage: syn/pnr_cross.py BUILD UNIT...   (each unit's layout is in BUILD/UNIT, prg_top's glue goes to BUILD/cross)
"""

import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

SYN = Path(__file__).resolve().parent
CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
RESULTS = "flow/results/asap7/{unit}/base"
NUMBER = r"-?[0-9]+\.[0-9]"
LINES = {
    "input_wire": re.compile(rf"^input_wire_nets (\d+) ({NUMBER})$"),
    "worst": re.compile(rf"^worst (setup|hold) (WC|BC) ({NUMBER}) (\S+) (\S+) (\S+)$"),
    "annotation": re.compile(r"^(unit_drivers_without_parasitics|unit_loads_without_parasitics) (\d+)$"),
    "crossing": re.compile(r"^crossing_pins (\d+)$"),
    "latency": re.compile(rf"^clock_latency_ps (WC|BC) (\S+) ({NUMBER}) ({NUMBER})$"),
    "slack": re.compile(rf"^(all|cross) (setup|hold) (WC|BC) ({NUMBER}) ({NUMBER}) (\d+)(?: (\d+) (\d+))?$"),
    "path": re.compile(rf"^path (setup|hold) (WC|BC) ({NUMBER}) (\S+) (\S+) ({NUMBER}) ({NUMBER}) (\S+)$"),
    "complete": re.compile(r"^complete$"),
}


class ReportError(Exception):
    pass


def flow(work, target, *arguments, env=None):
    command = [str(SYN / "pnr.sh"), str(work), "small", target, "PRG_UNIT=prg_top", *arguments]
    done = subprocess.run(command, capture_output=True, text=True, env=env)
    if done.returncode != 0:
        print(done.stdout[-3000:])
        print(done.stderr[-3000:])
        raise ReportError(f"{' '.join(command[3:])} exited with {done.returncode}")


def strip_parameters(text):
    """Drop the parameter values from the unit instances, which OpenSTA's netlist reader refuses."""
    instance = re.compile(r"^(\s*)(prg_\w+) #\(\n(?:\s*\.\w+\([^()\n]*\),?\n)+\s*\) (u_\w+) \(", re.M)
    stripped = instance.sub(r"\1\2 \3 (", text)
    if "#(" in stripped:
        raise ReportError("an instance in prg_top's netlist keeps its parameters")
    return stripped


def input_wire(spef):
    """Extracted capacitance in fF of the net behind each input port of a unit."""
    text = spef.read_text()
    names = dict(re.findall(r"^(\*\d+) (\S+)$", text.partition("*PORTS")[0], re.M))
    wire = {}
    for match in re.finditer(r"^\*D_NET \S+ (\S+)\n\*CONN\n((?:\*[PI] .*\n)+)", text, re.M):
        for port in re.findall(r"^\*P (\S+) I\b", match[2], re.M):
            wire[names.get(port, port)] = float(match[1]) * 1000
    if not wire:
        raise ReportError(f"no input port net in {spef}")
    return wire


def synthesize_glue(work, units):
    """prg_top's own logic from the stock synthesis, with the units left as black boxes."""
    netlist = work / RESULTS.format(unit="prg_top") / "1_2_yosys.v"
    env = dict(os.environ, NUM_CORES="2", SYNTH_BLACKBOXES=" ".join(units))
    flow(work, str(netlist), env=env)
    if not netlist.exists():
        raise ReportError(f"synthesis left no netlist {netlist}")
    text = strip_parameters(netlist.read_text())
    instances = re.findall(r"^\s*(prg_\w+) u_\w+ \(", text, re.M)
    if sorted(instances) != sorted(units):
        raise ReportError(f"prg_top's netlist instantiates {', '.join(sorted(instances))}")
    stripped = netlist.with_name("prg_cross_top.v")
    stripped.write_text(text)
    return stripped


def read_summary(path, units):
    if not path.exists():
        raise ReportError(f"missing report {path}")
    found = {"latency": {}, "slack": {}, "worst": {}, "path": [], "annotation": {}}
    complete = False
    for line in path.read_text().splitlines():
        for kind, pattern in LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            raise ReportError(f"cannot parse '{line}' in {path}")
        values = match.groups()
        if kind == "annotation":
            found["annotation"][values[0]] = int(values[1])
        elif kind == "crossing":
            found["crossing"] = int(values[0])
        elif kind == "input_wire":
            found["input_wire"] = values
        elif kind == "worst":
            found["worst"][values[:2]] = values[2:]
        elif kind == "latency":
            found["latency"][values[:2]] = values[2:]
        elif kind == "slack":
            found["slack"][values[:3]] = values[3:]
        elif kind == "path":
            found["path"].append(values)
        else:
            complete = True
    instances = ["u_" + unit.removeprefix("prg_") for unit in units]
    missing = [f"clock latency {corner} {instance}" for corner in CORNERS for instance in instances
               if (corner, instance) not in found["latency"]]
    missing += [f"{scope} {check} {corner}" for scope in ("all", "cross") for check in CHECKS
                for corner in CORNERS if (scope, check, corner) not in found["slack"]]
    missing += [name for name in ("unit_drivers_without_parasitics", "unit_loads_without_parasitics")
                if name not in found["annotation"]]
    missing += [f"worst {check} {corner}" for check in CHECKS for corner in CORNERS
                if (check, corner) not in found["worst"]]
    missing += [f"paths {check} {corner}" for check in CHECKS for corner in CORNERS
                if not any(path[:2] == (check, corner) for path in found["path"])]
    missing += [name for name in ("crossing", "input_wire") if name not in found]
    if not complete:
        missing.append("the closing line")
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return found, instances


def table(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def show(found, instances):
    nets, capacitance = found["input_wire"]
    print("prg_top's nets have no layout and are timed with zero wire, so every path between units is")
    print("optimistic by the wire between them. The wire inside a unit from its input pin to its first")
    print(f"cell is lumped onto the net that drives it ({nets} nets, {capacitance} fF in all).")
    print()
    rows = [["Slack, ps", "setup WNS", "setup TNS", "hold WNS", "hold TNS"]]
    for scope, name in (("all", "whole gate"), ("cross", "between units")):
        for corner in CORNERS:
            row = [f"{name} {corner}"]
            for check in CHECKS:
                row += list(found["slack"][(scope, check, corner)][:2])
            rows.append(row)
    table(rows)
    print()
    rows = [["Worst path of the whole gate", "Slack, ps", "Units", "Startpoint", "Endpoint"]]
    for check in CHECKS:
        for corner in CORNERS:
            slack, start, end, units = found["worst"][(check, corner)]
            rows.append([f"{check} {corner}", slack, units, start, end])
    table(rows)
    print()
    rows = [["Clock latency, ps"] + [f"{corner} {bound}" for corner in CORNERS for bound in ("min", "max")]]
    for instance in instances:
        rows.append([instance] + [value for corner in CORNERS for value in found["latency"][(corner, instance)]])
    table(rows)
    for check in CHECKS:
        for corner in CORNERS:
            scope = found["slack"][("cross", check, corner)]
            print()
            print(f"Worst {check} path of each route between units at {corner} "
                  f"({scope[3]} endpoints on {scope[4]} routes, top stands for prg_top's ports and gates)")
            rows = [["Slack, ps", "Launch latency", "Capture latency", "Units", "Startpoint", "Endpoint"]]
            for path in found["path"]:
                if path[:2] == (check, corner):
                    rows.append([path[2], path[5], path[6], path[7], path[3], path[4]])
            table(rows)


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    build = Path(sys.argv[1]).resolve()
    units = sys.argv[2:]
    work = build / "cross"
    try:
        for unit in units:
            for name in ("6_final.v", "6_final.spef"):
                if not (build / unit / RESULTS.format(unit=unit) / name).exists():
                    raise ReportError(f"{unit} has no {name} in {build / unit}")
        netlist = synthesize_glue(work, units)
        wire = work / "prg_cross_input_wire.txt"
        with wire.open("w") as listing:
            for unit in units:
                for port, capacitance in input_wire(build / unit / RESULTS.format(unit=unit) / "6_final.spef").items():
                    listing.write(f"{unit} {port} {capacitance:.4f}\n")
        summary = work / "flow/reports/asap7/prg_top/base/prg_cross_summary.txt"
        summary.unlink(missing_ok=True)
        # OpenSTA is run in place of OpenROAD by the flow's own run target, which supplies the
        # library lists of both corners from the configuration.
        sta = shutil.which("sta")
        if sta is None:
            raise ReportError("OpenSTA (sta) is not on PATH")
        env = dict(os.environ, NUM_CORES="2", PRG_CROSS_NETLIST=str(netlist), PRG_CROSS_UNITS=" ".join(units),
                   PRG_CROSS_LAYOUTS=str(build), PRG_CROSS_INPUT_WIRE=str(wire))
        flow(work, "run", f"RUN_SCRIPT={SYN / 'cross_sta.tcl'}", "RUN_LOG_NAME_STEM=prg_cross_sta",
             f"OPENROAD_EXE={sta}", env=env)
        found, instances = read_summary(summary, units)
    except ReportError as error:
        print(f"pnr cross: {error}")
        print("pnr cross: FAIL")
        return 1

    show(found, instances)
    print()
    print(f"Full reports of the worst paths between units are in {summary.with_name('prg_cross_paths.rpt')}")
    failures = []
    for (scope, check, corner), values in sorted(found["slack"].items()):
        if float(values[0]) < 0:
            failures.append(f"negative {check} slack at {corner} ({scope}): {values[0]} ps, TNS {values[1]} ps")
    for name, count in found["annotation"].items():
        if count:
            failures.append(f"{name.replace('_', ' ')}: {count}")
    print()
    for failure in failures:
        print(f"FAIL {failure}")
    print("pnr cross: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
