#!/usr/bin/env python3
"""Merge the coverage data of the tests and check line and branch coverage of the RTL and the engine's cover points.

Usage: python3 dv/coverage/check.py [--build DIR] [--data DIR] [--no-run]
"""

import argparse
import re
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
ENGINE_PREFIX = "prg_oe_"
COVER_POINTS = ROOT / "dv" / "oe" / "tb" / "prg_oe_cover.sv"
COVER_MIN_HITS = 10  # per cover point over the merged runs, from the test plan
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
KNOWN_PREFIX = "coverage."  # a cover point below its minimum, listed with its reason

# Verilator files the arms of if chains and case items partly as line points, so arms are told by their comment
ARMS = {"if", "elsif", "else", "case", "cond_then", "cond_else"}

# Every runner writes one coverage*.dat per simulation into its own folder. The gate counts the files
# outside prg_oe_*.sv and the engine those files, each from its own runners' data.
RUNNERS = {
    "unit": [sys.executable, str(ROOT / "dv" / "unit" / "run.py"), "{build}", "--coverage"],
    "top": [sys.executable, str(ROOT / "dv" / "run.py"), "--build", "{build}", "--coverage"],
    "oe_unit": [sys.executable, str(ROOT / "dv" / "oe_unit" / "run.py"), "--build", "{build}", "--coverage"],
    "oe": [sys.executable, str(ROOT / "dv" / "oe" / "run.py"), "--build", "{build}", "--coverage"],
}
BLOCKS = {"gate": ("unit", "top"), "engine": ("oe_unit", "oe")}

# Benches of the engine's unit runner, each of which must leave data
ENGINE_BENCHES = ("txbuf-coverage", "txframe-coverage", "rxpath-coverage", "connsched-coverage/small",
                  "connsched-coverage/conn")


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


def expected_engine_data(data):
    """Data files that a full run of the engine's runners leaves: one per planned top-level run, and
    at least one per unit bench."""
    sys.path.insert(0, str(ROOT / "dv" / "oe"))
    try:
        from run import PLAN  # noqa: E402
    finally:
        sys.path.pop(0)
    files = [data / "oe" / f"{set_name}-coverage" / module / "coverage.dat"
             for module, sets, *_ in PLAN for set_name in sets]
    return files, [data / "oe_unit" / bench for bench in ENGINE_BENCHES]


def cover_names():
    """Labels of the engine's cover properties, in source order."""
    return re.findall(r"^\s*(cover_\w+)\s*:\s*$", COVER_POINTS.read_text(), re.MULTILINE)


def merge(inputs, merged, errors):
    merged.unlink(missing_ok=True)
    if not inputs:
        errors.append("no coverage data to merge")
        return
    result = subprocess.run(["verilator_coverage", "--write", str(merged)] + inputs)
    if result.returncode or not merged.exists():
        errors.append("verilator_coverage could not merge the data")
        return
    annotated = merged.parent / f"annotated_{merged.stem}"
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1", str(merged)],
                            stdout=subprocess.DEVNULL)
    if result.returncode:
        errors.append("verilator_coverage could not annotate the sources")


def report(block, names, lines, branches, removed, checks):
    """Prints the per-file table of one block and adds its two figures to the checks."""
    print(f"\n{block} RTL")
    print(f"{'file':24} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'excluded':>9}")
    totals = [0, 0, 0, 0]
    uncovered = []
    for name in names:
        listed = sum(1 for reason in removed[name].values() if reason != BY_RULE)
        if name not in lines:
            print(f"{name:24} {'no coverage points':>41} {listed:>9}")
            continue
        hit_lines = sum(1 for count in lines[name].values() if count)
        hit_arms = sum(1 for count in branches[name].values() if count)
        row = [hit_lines, len(lines[name]), hit_arms, len(branches[name])]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{name:24} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):6.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):6.1f} {listed:>9}")
        missed = [line for line, count in lines[name].items() if not count]
        arms = sorted({int(arm[0]) for arm, count in branches[name].items() if not count})
        if missed or arms:
            uncovered.append(f"{name}: lines {ranges(missed) or '-'}; branch arms on lines {ranges(arms) or '-'}")
    line_total = percent(totals[0], totals[1])
    branch_total = percent(totals[2], totals[3])
    print(f"{block + ' total':24} {totals[0]:>6}/{totals[1]:<6} {line_total:6.1f} {totals[2]:>6}/{totals[3]:<6} "
          f"{branch_total:6.1f}")
    by_rule = sum(1 for name in names for reason in removed[name].values() if reason == BY_RULE)
    print(f"excluded: lines under 'excluded' come from {EXCLUSIONS.name}; {by_rule} lines with points are "
          f"assertions or simulation models and are excluded by rule")
    print("not covered:\n  " + "\n  ".join(uncovered or ["nothing"]))

    # An empty merge gives no total, so the two figures fail with it
    counted = any(name in lines for name in names)
    if line_total < TARGET or not counted:
        checks[f"{block} lines"].append(f"line coverage {line_total:.1f}% of {totals[1]} lines, below {TARGET:.0f}%")
    if branch_total < TARGET or not counted:
        checks[f"{block} branches"].append(f"branch coverage {branch_total:.1f}% of {totals[3]} arms, "
                                           f"below {TARGET:.0f}%")


def known_covers():
    """Cover points listed in the known-issues file, with their reasons."""
    known = {}
    for line in KNOWN_ISSUES.read_text().splitlines():
        if line.startswith(KNOWN_PREFIX):
            name, _, reason = line.partition(" ")
            known[name[len(KNOWN_PREFIX):]] = reason.strip()
    return known


def report_covers(points, errors):
    """Sums the hits of each cover point of the engine over instances and runs, and fails on a point
    below its minimum, a point without data, or data naming a point that the source does not have.
    A point below its minimum that the known-issues file lists is counted as a known issue instead;
    returns how many there are."""
    names = cover_names()
    known = known_covers()
    hits = {name: 0 for name in names}
    seen = set()
    for fields, count in points:
        if fields.get("t") != "user" or Path(fields["f"]).resolve() != COVER_POINTS:
            continue
        name = fields.get("o", "")
        if name not in hits:
            errors.append(f"the data names a cover point that {COVER_POINTS.name} lacks: {name}")
            continue
        seen.add(name)
        hits[name] += count
    print(f"\nengine cover points, at least {COVER_MIN_HITS} hits each")
    for name in names:
        mark = "" if hits[name] >= COVER_MIN_HITS and name in seen else "  below the minimum"
        if name in known:
            mark += "  (listed as a known issue)"
        print(f"  {hits[name]:8}  {name}{mark}")
    stray = sorted(set(known) - set(names))
    if stray:
        errors.append(f"the known-issues file lists cover points that {COVER_POINTS.name} lacks: "
                      + ", ".join(stray))
    if not names:
        errors.append(f"no cover point found in {COVER_POINTS}")
    missing = [name for name in names if name not in seen]
    if missing:
        errors.append(f"{len(missing)} cover points have no data: {', '.join(missing)}")
    rare = [name for name in names if name in seen and hits[name] < COVER_MIN_HITS]
    listed = [name for name in rare if name in known]
    rare = [name for name in rare if name not in known]
    if rare:
        errors.append(f"{len(rare)} cover points have fewer than {COVER_MIN_HITS} hits: "
                      + ", ".join(f"{name} ({hits[name]})" for name in rare))
    for name in listed:
        print(f"  known issue: {name} ({hits[name]} hits): {known[name]}")
    return len(listed)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "coverage"), help="folder for the merged data")
    parser.add_argument("--data", default="", help="folder whose unit/, top/, oe_unit/ and oe/ hold the runners' "
                        "builds (default: the build folder)")
    parser.add_argument("--no-run", action="store_true", help="only merge and check the data already there")
    parser.add_argument("--blocks", default=",".join(BLOCKS), help=f"blocks to check, of {', '.join(BLOCKS)}")
    args = parser.parse_args()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    data = Path(args.data).resolve() if args.data else build
    blocks = [name for name in args.blocks.split(",") if name]
    unknown = [name for name in blocks if name not in BLOCKS]
    if unknown:
        print(f"unknown blocks: {', '.join(unknown)}; known: {', '.join(BLOCKS)}")
        return 1
    runners = [runner for block in blocks for runner in BLOCKS[block]]
    checks = {f"{name} data": [] for name in runners}
    known = 0
    for block in blocks:
        checks.update({f"{block} merge": [], f"{block} lines": [], f"{block} branches": []})
    checks["exclusions"] = []
    if "engine" in blocks:
        checks["engine cover points"] = []

    # RUN THE TESTS
    newest_rtl = max(path.stat().st_mtime for path in RTL.rglob("*.sv"))
    newest_engine = max(newest_rtl, COVER_POINTS.stat().st_mtime)
    for name in runners:
        folder = data / name
        errors = checks[f"{name} data"]
        if not args.no_run:
            for old in folder.rglob("coverage*.dat"):
                old.unlink()
            command = [part.format(build=folder) for part in RUNNERS[name]]
            print(f"running {name} tests: {' '.join(command)}", flush=True)
            with open(build / f"{name}.log", "w") as log:
                result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            if result.returncode:
                errors.append(f"{name} tests failed (exit {result.returncode}), see {build / f'{name}.log'}")
        found = list(folder.rglob("coverage*.dat"))
        newest = newest_engine if name in BLOCKS["engine"] else newest_rtl
        if not found:
            errors.append(f"{name} tests left no coverage data in {folder}")
        elif min(path.stat().st_mtime for path in found) < newest:
            errors.append(f"coverage data in {folder} is older than the RTL or the cover points; run the tests again")
    if "engine" in blocks:
        files, benches = expected_engine_data(data)
        absent = [path for path in files if not path.exists()]
        if absent:
            checks["oe data"].append(f"{len(absent)} planned runs left no data, the first {absent[0]}")
        for bench in benches:
            if not any(bench.rglob("coverage*.dat")):
                checks["oe_unit data"].append(f"no coverage data in {bench}")

    # MERGE AND MEASURE
    excluded = read_exclusions(checks["exclusions"])
    for path in sorted(RTL.glob("*.sv")):
        for line in synthesis_drops(path):
            excluded[path.name].setdefault(line, BY_RULE)
    files = sorted(path.name for path in RTL.glob("*.sv"))
    for block in blocks:
        inputs = sorted(str(path) for name in BLOCKS[block] for path in (data / name).rglob("coverage*.dat"))
        merged = build / ("merged.dat" if block == "gate" else f"merged_{block}.dat")
        merge(inputs, merged, checks[f"{block} merge"])
        print(f"merged {len(inputs)} {block} coverage files into {merged}")
        points = read_points(merged) if merged.exists() else []
        lines, branches, removed = measure(points, excluded)
        names = [name for name in files if name.startswith(ENGINE_PREFIX) == (block == "engine")]
        if not any(name in lines for name in names):
            checks[f"{block} merge"].append("no coverage point of the RTL was found")
        report(block, names, lines, branches, removed, checks)
        if block == "engine":
            known += report_covers(points, checks["engine cover points"])
    print(f"annotated sources: {build}/annotated_*")

    # REPORT
    print()
    for name, errors in checks.items():
        print(f"{name:20} {'pass' if not errors else 'FAIL'}")
        for error in errors:
            print(f"  ERROR: {error}")
    failed = sum(1 for errors in checks.values() if errors)
    if known:
        print(f"{known} known issue{'s' if known != 1 else ''}")
    print(f"{len(checks) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
