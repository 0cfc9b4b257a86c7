#!/usr/bin/env python3
"""Merge the coverage data of the tests and check line and branch coverage of the RTL.

Usage: python3 dv/coverage/check.py [--build DIR] [--data DIR] [--no-run]
"""

import argparse
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
RTL = ROOT / "rtl"
EXCLUSIONS = HERE / "exclusions.txt"
TARGET = 90.0
BY_RULE = "not compiled by synthesis"

# Verilator files the arms of if chains and case items partly as line points, so arms are told by their comment
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# Every runner writes one coverage*.dat per simulation into its own folder
RUNNERS = {
    "unit": [sys.executable, str(ROOT / "dv" / "unit" / "run.py"), "{build}", "--coverage"],
    "top": [sys.executable, str(ROOT / "dv" / "run.py"), "--build", "{build}", "--coverage"],
}


def synthesis_drops(path):
    """Lines that synthesis never compiles, with SYNTHESIS defined.

    These are the assertion sections under `ifndef SYNTHESIS and the simulation models on the `else side of
    `ifdef SYNTHESIS. They are excluded by rule, because they are checks and models rather than logic.
    """
    dropped = set()
    stack = []  # per open `ifdef: False while its side is hidden from synthesis, None for other macros
    for number, text in enumerate(path.read_text().splitlines(), 1):
        words = text.split()
        directive = words[0] if words else ""
        if directive in ("`ifdef", "`ifndef"):
            macro = words[1] if len(words) > 1 else ""
            stack.append((directive == "`ifdef") if macro == "SYNTHESIS" else None)
        elif directive == "`else" and stack:
            stack[-1] = None if stack[-1] is None else not stack[-1]
        elif directive == "`endif" and stack:
            stack.pop()
        if False in stack:
            dropped.add(number)
    return dropped


def read_exclusions(errors):
    """Exclusions as {file name: {line: reason}}; each entry reads FILE | SOURCE LINE | REASON."""
    excluded = defaultdict(dict)
    for number, text in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|", 2)]
        where = f"{EXCLUSIONS.name}:{number}"
        if len(fields) != 3 or not all(fields):
            errors.append(f"{where}: an exclusion needs a file, a source line and a reason")
            continue
        name, source, reason = fields
        path = ROOT / name
        if path.parent != RTL or not path.exists():
            errors.append(f"{where}: {name} is not an RTL file")
            continue
        lines = [n for n, t in enumerate(path.read_text().splitlines(), 1) if t.strip() == source]
        if not lines:
            errors.append(f"{where}: no line of {name} reads '{source}'")
        for line in lines:
            excluded[path.name][line] = reason
    return excluded


def read_points(path):
    """Points of a Verilator coverage file as (fields, count)."""
    points = []
    for text in path.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, _, count = text[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if "\x02" in item)
        points.append((fields, int(count)))
    return points


def span(fields):
    """Source lines of a point: its line list when it has one, else its own line."""
    lines = set()
    for part in fields.get("S", fields["l"]).split(","):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def measure(points, excluded):
    """Per RTL file: executable lines, hit lines, branch arms and hit arms, summed over instances and runs.

    A line counts when a point spans it and is covered when one of those points was hit. A branch arm is an
    if, elsif or else side, a case item or a side of ?:, and is excluded when every line it spans is excluded.
    """
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    removed = defaultdict(dict)
    for fields, count in points:
        path = Path(fields["f"]).resolve()
        if path.parent != RTL or path.suffix != ".sv":
            continue
        dropped = excluded[path.name]
        covered = span(fields) - dropped.keys()
        removed[path.name].update((line, dropped[line]) for line in span(fields) & dropped.keys())
        if not covered:
            continue
        for line in covered:
            lines[path.name][line] += count
        if fields.get("o") in ARMS:
            arm = (fields["l"], fields.get("n"), fields.get("o"), fields.get("S"))
            branches[path.name][arm] += count
    return lines, branches, removed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def ranges(numbers):
    numbers = sorted(numbers)
    parts = []
    for n in numbers:
        if parts and n == parts[-1][1] + 1:
            parts[-1][1] = n
        else:
            parts.append([n, n])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"), help="folder for the merged data")
    parser.add_argument("--data", default="", help="folder whose unit/ and top/ hold the runners' builds "
                        "(default: the build folder)")
    parser.add_argument("--no-run", action="store_true", help="only merge and check the data already there")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    data = Path(args.data).resolve() if args.data else build
    checks = {f"{name} data": [] for name in RUNNERS}
    checks.update({"merge": [], "exclusions": [], "line coverage": [], "branch coverage": []})

    # RUN THE TESTS
    newest_rtl = max(path.stat().st_mtime for path in RTL.rglob("*.sv"))
    for name, command in RUNNERS.items():
        folder = data / name
        errors = checks[f"{name} data"]
        if not args.no_run:
            for old in folder.rglob("coverage*.dat"):
                old.unlink()
            command = [part.format(build=folder) for part in command]
            print(f"running {name} tests: {' '.join(command)}", flush=True)
            with open(build / f"{name}.log", "w") as log:
                result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if result.returncode:
                errors.append(f"{name} tests failed (exit {result.returncode}), see {build / f'{name}.log'}")
        found = list(folder.rglob("coverage*.dat"))
        if not found:
            errors.append(f"{name} tests left no coverage data in {folder}")
        elif min(path.stat().st_mtime for path in found) < newest_rtl:
            errors.append(f"coverage data in {folder} is older than the RTL; run the tests again")

    # MERGE
    inputs = sorted(str(path) for name in RUNNERS for path in (data / name).rglob("coverage*.dat"))
    merged = build / "merged.dat"
    merged.unlink(missing_ok=True)
    if inputs:
        result = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs)
        if result.returncode or not merged.exists():
            checks["merge"].append("verilator_coverage could not merge the data")
        else:
            result = subprocess.run(["verilator_coverage", "--annotate", str(build / "annotated"), "--annotate-min",
                                     "1", str(merged)], stdout=subprocess.DEVNULL)
            if result.returncode:
                checks["merge"].append("verilator_coverage could not annotate the sources")
    else:
        checks["merge"].append("no coverage data to merge")
    print(f"merged {len(inputs)} coverage files into {merged}")

    # MEASURE
    excluded = read_exclusions(checks["exclusions"])
    for path in sorted(RTL.glob("*.sv")):
        for line in synthesis_drops(path):
            excluded[path.name].setdefault(line, BY_RULE)
    points = read_points(merged) if merged.exists() else []
    lines, branches, removed = measure(points, excluded)
    if not lines:
        checks["merge"].append("no coverage point of the RTL was found")

    # REPORT
    print(f"\n{'file':18} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    totals = [0, 0, 0, 0]
    uncovered = []
    for name in sorted(path.name for path in RTL.glob("*.sv")):
        listed = sum(1 for reason in removed[name].values() if reason != BY_RULE)
        if name not in lines:
            print(f"{name:18} {'no coverage points':>41} {listed:>9}")
            continue
        hit_lines = sum(1 for count in lines[name].values() if count)
        hit_arms = sum(1 for count in branches[name].values() if count)
        row = [hit_lines, len(lines[name]), hit_arms, len(branches[name])]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:18} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f} {listed:>9}")
        missed = [line for line, count in lines[name].items() if not count]
        arms = sorted({int(arm[0]) for arm, count in branches[name].items() if not count})
        if missed or arms:
            uncovered.append(f"{name}: lines {ranges(missed) or '-'}; branch arms on lines {ranges(arms) or '-'}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{'total':18} {totals[0]:>6}/{totals[1]:<6} {line_total:6.1f} {totals[2]:>6}/{totals[3]:<6} "
          f"{branch_total:6.1f}")
    by_rule = sum(1 for name in removed for reason in removed[name].values() if reason == BY_RULE)
    print(f"excluded: lines under 'excluded' come from {EXCLUSIONS.name}; {by_rule} lines with points are "
          f"assertions or simulation models and are excluded by rule")
    print("\nnot covered:\n  " + "\n  ".join(uncovered or ["nothing"]))
    print(f"annotated sources: {build / 'annotated'}")

    # An empty merge gives no total, so the two figures fail with it
    if line_total < TARGET or not lines:
        checks["line coverage"].append(f"line coverage {line_total:.1f}% of {totals[1]} lines, below {TARGET:.0f}%")
    if branch_total < TARGET or not lines:
        checks["branch coverage"].append(f"branch coverage {branch_total:.1f}% of {totals[3]} arms, "
                                         f"below {TARGET:.0f}%")
    print()
    for name, errors in checks.items():
        print(f"{name:16} {'pass' if not errors else 'FAIL'}")
        for error in errors:
            print(f"  ERROR: {error}")
    failed = sum(1 for errors in checks.values() if errors)
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
