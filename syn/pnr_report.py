#!/usr/bin/env python3
"""Time the routed layout at both corners, summarise it and fail on any sign-off miss.

Usage: syn/pnr_report.py BUILD   (the folder given to syn/pnr.sh)
"""

import re
import subprocess
import sys
from pathlib import Path

SYN = Path(__file__).resolve().parent
CORNERS = ("WC", "BC")
TIMING = [f"{check}_{figure} {corner}" for corner in CORNERS for check in ("setup", "hold")
          for figure in ("wns_ps", "tns_ps", "failing_endpoints")]
DESIGN = ["standard_cells", "flops", "macros", "physical_only_cells", "die_um", "core_area_um2",
          "cell_area_um2", "macro_area_um2", "utilization_percent", "unrouted_nets"]
POWER = [f"power_mw {corner}" for corner in CORNERS]
SUMMARY_LINE = re.compile(r"^([a-z0-9_]+(?: (?:WC|BC))?) (-?[0-9.]+(?:x[0-9.]+)?)$")
ELAPSED_LINE = re.compile(r"Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*Peak memory: (\d+)KB")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.")
ROUTE_STAGES = ("5_1_grt", "5_2_route", "5_3_fillcell", "6_report")


class ReportError(Exception):
    pass


def run_timing(build):
    """Run OpenROAD on the final database with the extracted parasitics."""
    command = [str(SYN / "pnr.sh"), str(build), "small", "run", f"RUN_SCRIPT={SYN / 'pnr_report.tcl'}",
               "RUN_LOG_NAME_STEM=prg_pnr_report"]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        print(done.stdout[-3000:])
        print(done.stderr[-3000:])
        raise ReportError(f"the timing run exited with {done.returncode}")


def read_summary(path):
    if not path.exists():
        raise ReportError(f"missing report {path}")
    values = {}
    for line in path.read_text().splitlines():
        match = SUMMARY_LINE.match(line.strip())
        if not match:
            raise ReportError(f"cannot parse '{line}' in {path}")
        values[match.group(1)] = match.group(2)
    missing = [key for key in TIMING + DESIGN + POWER if key not in values]
    if missing:
        raise ReportError(f"{path} lacks {', '.join(missing)}")
    return values


def read_drc(logs, reports):
    log = logs / "5_2_route.log"
    if not log.exists():
        raise ReportError(f"missing log {log}")
    counts = DRC_LINE.findall(log.read_text())
    if not counts:
        raise ReportError(f"no violation count in {log}")
    count = int(counts[-1])
    listing = reports / "5_route_drc.rpt"
    if listing.exists():
        listed = listing.read_text().count("violation type:")
        if listed != count:
            raise ReportError(f"{log} gives {count} violations but {listing} lists {listed}")
    return count


def read_resources(logs):
    """Total elapsed time and the largest peak memory over every stage log of the flow."""
    seconds = 0.0
    peak_kb = 0
    stages = sorted(path for path in logs.glob("[1-6]_*.log") if not path.name.endswith(".tmp.log"))
    for stage in ROUTE_STAGES:
        if not (logs / f"{stage}.log").exists():
            raise ReportError(f"missing log {logs / stage}.log")
    for path in stages:
        lines = [line for line in path.read_text().splitlines() if "Elapsed time" in line]
        if not lines:
            raise ReportError(f"no elapsed time in {path}")
        for line in lines:
            match = ELAPSED_LINE.search(line)
            if not match:
                raise ReportError(f"cannot parse '{line}' in {path}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb


def main():
    if len(sys.argv) != 2:
        print(__doc__)
        return 2
    build = Path(sys.argv[1]).resolve()
    base = Path("asap7") / "prg_top" / "base"
    logs = build / "flow" / "logs" / base
    reports = build / "flow" / "reports" / base
    try:
        run_timing(build)
        values = read_summary(reports / "prg_pnr_summary.txt")
        drc = read_drc(logs, reports)
        seconds, peak_kb = read_resources(logs)
    except ReportError as error:
        print(f"pnr report: {error}")
        return 1

    rows = [("Figure", "WC", "BC")]
    for check in ("setup", "hold"):
        rows.append((f"{check} WNS, ps", values[f"{check}_wns_ps WC"], values[f"{check}_wns_ps BC"]))
        rows.append((f"{check} TNS, ps", values[f"{check}_tns_ps WC"], values[f"{check}_tns_ps BC"]))
        rows.append((f"{check} failing endpoints", values[f"{check}_failing_endpoints WC"],
                     values[f"{check}_failing_endpoints BC"]))
    rows.append(("power, mW", values["power_mw WC"], values["power_mw BC"]))
    for key in DESIGN:
        rows.append((key.replace("_", " "), values[key], ""))
    rows.append(("detailed-route DRC violations", str(drc), ""))
    rows.append(("flow run time, s", f"{seconds:.0f}", ""))
    rows.append(("peak memory of a stage, MB", f"{peak_kb / 1024:.0f}", ""))
    widths = [max(len(row[i]) for row in rows) for i in range(3)]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())

    failures = []
    for key in TIMING:
        if "wns" in key and float(values[key]) < 0:
            failures.append(f"negative slack: {key} {values[key]}")
    if drc:
        failures.append(f"{drc} detailed-route DRC violations")
    if int(values["unrouted_nets"]):
        failures.append(f"{values['unrouted_nets']} unrouted nets")
    for failure in failures:
        print(f"FAIL {failure}")
    print("pnr: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
