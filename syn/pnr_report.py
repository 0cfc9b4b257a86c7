#!/usr/bin/env python3
"""Time each routed unit at both corners, summarise the layouts and fail on any sign-off miss.

Usage: syn/pnr_report.py BUILD UNIT...   (each unit's layout is in BUILD/UNIT)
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


def run_timing(build, unit):
    """Run OpenROAD on the final database with the extracted parasitics."""
    command = [str(SYN / "pnr.sh"), str(build), "small", "run", f"RUN_SCRIPT={SYN / 'pnr_report.tcl'}",
               "RUN_LOG_NAME_STEM=prg_pnr_report", f"PRG_UNIT={unit}"]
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
    """Total elapsed time and the largest peak memory over every stage log of the flow.

    A stage that was stopped and run again later leaves a log without an elapsed time. Its time and
    memory are then unknown, so the totals are marked incomplete instead of failing the sign-off.
    """
    seconds = 0.0
    peak_kb = 0
    incomplete = []
    stages = sorted(path for path in logs.glob("[1-6]_*.log") if not path.name.endswith(".tmp.log"))
    for stage in ROUTE_STAGES:
        if not (logs / f"{stage}.log").exists():
            raise ReportError(f"missing log {logs / stage}.log")
    for path in stages:
        lines = [line for line in path.read_text().splitlines() if "Elapsed time" in line]
        if not lines:
            incomplete.append(path.name)
            continue
        for line in lines:
            match = ELAPSED_LINE.search(line)
            if not match:
                raise ReportError(f"cannot parse '{line}' in {path}")
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak_kb = max(peak_kb, int(memory))
    return seconds, peak_kb, incomplete


def read_unit(build, unit):
    base = Path("asap7") / unit / "base"
    logs = build / "flow" / "logs" / base
    reports = build / "flow" / "reports" / base
    if not (build / "flow" / "results" / base / "6_final.odb").exists():
        raise ReportError(f"{unit} has no routed layout in {build}")
    run_timing(build, unit)
    values = read_summary(reports / "prg_pnr_summary.txt")
    values["drc"] = read_drc(logs, reports)
    values["seconds"], values["peak_kb"], values["incomplete"] = read_resources(logs)
    return values


def table(rows):
    widths = [max(len(row[i]) for row in rows) for i in range(len(rows[0]))]
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    build = Path(sys.argv[1]).resolve()
    units = sys.argv[2:]
    results = {}
    failures = []
    for unit in units:
        try:
            results[unit] = read_unit(build / unit, unit)
        except ReportError as error:
            print(f"pnr report: {unit}: {error}")
            failures.append(f"{unit}: no sign-off figures")

    shown = [unit for unit in units if unit in results]
    if shown:
        rows = [["Figure"] + shown]
        for check in ("setup", "hold"):
            for corner in CORNERS:
                rows.append([f"{check} WNS {corner}, ps"] + [results[u][f"{check}_wns_ps {corner}"] for u in shown])
                rows.append([f"{check} TNS {corner}, ps"] + [results[u][f"{check}_tns_ps {corner}"] for u in shown])
        for corner in CORNERS:
            rows.append([f"power {corner}, mW"] + [results[u][f"power_mw {corner}"] for u in shown])
        for key in DESIGN:
            rows.append([key.replace("_", " ")] + [results[u][key] for u in shown])
        rows.append(["detailed-route DRC violations"] + [str(results[u]["drc"]) for u in shown])
        rows.append(["flow run time, s"] + [f"{results[u]['seconds']:.0f}" + ("+" if results[u]["incomplete"] else "")
                                            for u in shown])
        rows.append(["peak memory of a stage, MB"] + [f"{results[u]['peak_kb'] / 1024:.0f}" for u in shown])
        table(rows)
        for unit in shown:
            if results[unit]["incomplete"]:
                print(f"{unit}: no elapsed time in {', '.join(results[unit]['incomplete'])}, "
                      "so its run time and memory leave those stages out (marked +)")
        print()
        totals = [("Over all units", "")]
        for check in ("setup", "hold"):
            for corner in CORNERS:
                key = f"{check}_wns_ps {corner}"
                worst = min(shown, key=lambda u: float(results[u][key]))
                totals.append((f"worst {check} WNS {corner}, ps", f"{results[worst][key]} ({worst})"))
        for key in ("standard_cells", "flops", "macros", "core_area_um2", "cell_area_um2", "macro_area_um2"):
            total = sum(float(results[u][key]) for u in shown)
            totals.append((f"total {key.replace('_', ' ')}", f"{total:.0f}" if total == int(total) else f"{total:.1f}"))
        for corner in CORNERS:
            total = sum(float(results[u][f"power_mw {corner}"]) for u in shown)
            totals.append((f"total power {corner}, mW", f"{total:.3f}"))
        totals.append(("total detailed-route DRC violations", str(sum(results[u]["drc"] for u in shown))))
        table(totals)

    for unit in shown:
        values = results[unit]
        for key in TIMING:
            if "wns" in key and float(values[key]) < 0:
                failures.append(f"{unit}: negative slack: {key} {values[key]}")
        if values["drc"]:
            failures.append(f"{unit}: {values['drc']} detailed-route DRC violations")
        if int(values["unrouted_nets"]):
            failures.append(f"{unit}: {values['unrouted_nets']} unrouted nets")
    for failure in failures:
        print(f"FAIL {failure}")
    print("pnr: " + ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
