#!/usr/bin/env python3
"""Apply every row of the mutant table to a copy of the committed tree and run the test it names."""

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "mutants.tsv"
EQY = HERE / "eqy"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "result", "note"]
MAX_WAIVED = 2


def read_table():
    lines = TABLE.read_text().splitlines()
    notice = [line for line in lines if line.startswith("#")]
    rows = list(csv.DictReader((line for line in lines if not line.startswith("#")), delimiter="\t",
                               quoting=csv.QUOTE_NONE))
    return notice, rows


def write_table(notice, rows):
    with TABLE.open("w", newline="") as table:
        table.write("".join(f"{line}\n" for line in notice))
        writer = csv.DictWriter(table, COLUMNS, delimiter="\t", lineterminator="\n", quoting=csv.QUOTE_NONE,
                                escapechar="\\")
        writer.writeheader()
        writer.writerows(rows)


def code_of(line):
    return line.split("//")[0].strip()


def apply(row, tree):
    """Write the mutated line into the copy; the line is found by its text, nearest to the recorded number."""
    path = tree / row["file"]
    if not path.exists():
        return f"{row['file']} is gone"
    lines = path.read_text().splitlines(keepends=True)
    places = [number for number, line in enumerate(lines) if code_of(line) == row["old"]]
    if not places:
        return "line is gone"
    number = min(places, key=lambda place: abs(place + 1 - int(row["line"])))
    lines[number] = lines[number].replace(row["old"], row["new"], 1)
    path.write_text("".join(lines))
    return None


def run(command, cwd, log, timeout):
    """Run a command in its own process group; returns its output, or None after a time-out."""
    with open(log, "w") as output:
        process = subprocess.Popen(command, cwd=cwd, stdout=output, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
    return Path(log).read_text(errors="replace")


def test_command(test, tree, build):
    """Command for a test name, either unit.UNIT.TEST or MODULE.TEST of the top level."""
    if test.startswith("unit."):
        _, unit, name = test.split(".")
        return ["python3", "dv/unit/run.py", str(build), "--unit", unit, "--config", "small", "--test", name,
                "--rtl", str(tree / "rtl")]
    return ["python3", "dv/run.py", "--build", str(build), "--only", test, "--sets", "small"]


def test_outcome(test, output):
    """PASS, FAIL or the reason the test could not run, from the runner's summary line."""
    if test.startswith("unit."):
        _, unit, name = test.split(".")
        found = re.search(rf"^{unit}\s+small\s+{name}\s+(pass|FAIL|not run)\s*$", output, re.M)
        state = found.group(1) if found else "no result"
        return {"pass": "PASS", "FAIL": "FAIL"}.get(state, f"{state}: build failed or simulator stopped")
    found = re.search(rf"^{re.escape(test)}\s+small\s+(PASS|FAIL|KNOWN FAIL|UNEXPECTED PASS|NOT RUN)(.*)$",
                      output, re.M)
    if not found:
        return "no result"
    state = found.group(1)
    return {"PASS": "PASS", "FAIL": "FAIL"}.get(state, f"{state.lower()} ({' '.join(found.group(2).split())})")


def how_killed(folder):
    text = "".join(path.read_text(errors="replace") for path in folder.rglob("*.log"))
    if "Assertion failed" in text:
        return "assertion"
    if "SimTimeoutError" in text or "watchdog" in text:
        return "watchdog"
    return "scoreboard or check"


def baseline_top(test_names, base, work, timeout):
    """Run the named top-level tests once on the unmutated copy, so a failure under a mutant means something."""
    (work / "baseline").mkdir(parents=True, exist_ok=True)
    output = run(["python3", "dv/run.py", "--build", str(work / "baseline" / "top"), "--only", ",".join(test_names),
                  "--sets", "small"], base, work / "baseline" / "top.log", timeout) or ""
    return {name: test_outcome(name, output) for name in test_names}


def baseline_unit(name, base, work, timeout):
    """Run one unit test once on the unmutated copy, in a build folder of its own."""
    (work / "baseline").mkdir(parents=True, exist_ok=True)
    output = run(test_command(name, base, work / "baseline" / name), base, work / "baseline" / f"{name}.log",
                 timeout) or ""
    return {name: test_outcome(name, output)}


def baseline(pool, test_names, base, work, timeout):
    """Start the baseline runs in the pool, the top-level tests together and each unit test alone."""
    top = [name for name in test_names if not name.startswith("unit.")]
    runs = [pool.submit(baseline_top, top, base, work, timeout)] if top else []
    runs += [pool.submit(baseline_unit, name, base, work, timeout) for name in test_names if name.startswith("unit.")]
    return runs


def mutant(row, base, work, timeout):
    """Returns (result, note) for one row."""
    try:
        return run_mutant(row, base, work, timeout)
    except Exception as error:  # a broken copy or a missing tool is a mutant that could not run
        return "error", f"{type(error).__name__}: {error}"


def run_mutant(row, base, work, timeout):
    folder = work / row["id"]
    shutil.rmtree(folder, ignore_errors=True)
    tree = folder / "tree"
    shutil.copytree(base, tree, symlinks=True)
    problem = apply(row, tree)
    if problem:
        return "error", problem
    if row["note"].startswith("equivalent (eqy)"):
        script = EQY / f"{row['id']}.eqy"
        if not script.exists():
            return "error", f"no proof file {script.name}"
        (folder / "gold").symlink_to(base)
        (folder / "gate").symlink_to(tree)
        output = run(["eqy", "-f", "-d", str(folder / "proof"), str(script)], folder, folder / "eqy.log", timeout)
        if output is not None and re.search(r"Successfully proved designs equivalent", output):
            return "equivalent", row["note"]
        return "error", "eqy did not prove equivalence"
    output = run(test_command(row["test"], tree, folder / "build"), tree, folder / "test.log", timeout)
    if output is None:
        return "error", f"time-out after {timeout} s"
    outcome = test_outcome(row["test"], output)
    if outcome == "FAIL":
        result, note = "killed", how_killed(folder)
    elif outcome == "PASS":
        result, note = "survived", ""
    else:
        result, note = "error", outcome
    # Keep the logs and drop the simulator builds, which are large
    for path in (folder / "build").rglob("*"):
        if path.is_file() and path.suffix not in (".log", ".xml"):
            path.unlink()
    shutil.rmtree(tree, ignore_errors=True)
    return result, note


# FULL-SUITE SEARCH


def top_modules(tree):
    """Top-level test modules of the small set, in the runner's order."""
    listing = subprocess.run(["python3", "dv/run.py", "--list", "--sets", "small"], cwd=tree, capture_output=True,
                             text=True, check=True).stdout.split()
    modules = []
    for name in listing:
        module = name.split(".")[0]
        if module not in modules:
            modules.append(module)
    return modules


def top_states(output):
    """State of every top-level test of the small set, in the order the runner printed them."""
    return re.findall(r"^(\w+\.\w+)\s+small\s+(PASS|FAIL|KNOWN FAIL|UNEXPECTED PASS|NOT RUN)", output, re.M)


def unit_states(unit, output):
    return [(f"unit.{unit}.{name}", state) for name, state in
            re.findall(rf"^{unit}\s+small\s+(\w+)\s+(pass|FAIL|not run|known \w+)", output, re.M)]


def top_suite(tree, folder, timeout, passing):
    """Run the small set one module at a time and stop at the first module with a killing test.

    Returns the states of the tests run and the folder of the killing module, if any."""
    states = []
    for module in top_modules(tree):
        output = run(["python3", "dv/run.py", "--build", str(folder / "top"), "--only", module, "--sets", "small"],
                     tree, folder / f"{module}.log", timeout) or ""
        found = top_states(output) or [(module, "NOT RUN")]
        states += found
        if passing is not None and any(state == "FAIL" and name in passing for name, state in found):
            return states, folder / "top" / "small" / module
    return states, None


def unit_suite(tree, folder, unit, timeout):
    output = run(["python3", "dv/unit/run.py", str(folder / "unit"), "--unit", unit, "--config", "small", "--rtl",
                  str(tree / "rtl")], tree, folder / f"unit_{unit}.log", timeout) or ""
    return unit_states(unit, output) or [(f"unit.{unit}", "not run")]


def unit_of(row):
    name = Path(row["file"]).stem.removeprefix("prg_")
    return name if name in ("oot", "ledger") else None


def search(chosen, base, work, jobs, timeout):
    """Find, for each chosen row, the first test of the small set and of its unit bench that kills it."""
    reference = work / "search" / "baseline"
    shutil.rmtree(reference, ignore_errors=True)
    reference.mkdir(parents=True)
    states, _ = top_suite(base, reference, timeout, None)
    for unit in sorted({unit_of(row) for row in chosen} - {None}):
        states += unit_suite(base, reference, unit, timeout)

    # Only a test that passes unmutated can kill
    passing = {name for name, state in states if state in ("PASS", "pass")}
    for name, state in states:
        if name not in passing:
            print(f"baseline: {name} is {state} unmutated and is not counted")

    def one(row):
        folder = work / "search" / row["id"]
        shutil.rmtree(folder, ignore_errors=True)
        tree = folder / "tree"
        shutil.copytree(base, tree, symlinks=True)
        problem = apply(row, tree)
        if problem:
            return "none", "-", problem
        states, where = top_suite(tree, folder, timeout, passing)
        killers = [name for name, state in states if state == "FAIL" and name in passing]
        note = how_killed(where) if where else ""
        unit_killers = ["-"]
        if unit_of(row):
            unit_killers = [name for name, state in unit_suite(tree, folder, unit_of(row), timeout)
                            if state == "FAIL" and name in passing] or ["none"]
            if unit_killers[0] != "none" and not where:
                note = how_killed(folder / "unit")
        for path in list((folder / "top").rglob("*")) + list((folder / "unit").rglob("*")):
            if path.is_file() and path.suffix not in (".log", ".xml"):
                path.unlink()
        shutil.rmtree(tree, ignore_errors=True)
        return (killers or ["none"])[0], unit_killers[0], note

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        found = list(pool.map(one, chosen))
    for row, (top, unit, note) in zip(chosen, found):
        print(f"{row['id']}  {row['file']}:{row['line']:<4} top {top:46} unit {unit:26} {note}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"), help="build folder")
    parser.add_argument("--jobs", type=int, default=8, help="mutants run at once")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--timeout", type=int, default=420, help="wall-clock limit of one mutant in seconds")
    parser.add_argument("--record", action="store_true", help="write results and notes into the table")
    parser.add_argument("--test", default="", help="run the chosen mutants against this test instead, to diagnose")
    parser.add_argument("--search", action="store_true",
                        help="run the chosen mutants against the whole small set and the unit bench, and print the "
                        "first test that kills each; never recorded")
    args = parser.parse_args()

    start = time.time()
    notice, rows = read_table()
    chosen = [row for row in rows if not args.only or row["id"] in args.only.split(",")]
    if (args.test or args.search) and args.record:
        sys.exit("a diagnostic run against another test is never recorded")
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    work = Path(args.build).resolve()
    base = work / "base"
    shutil.rmtree(base, ignore_errors=True)
    base.mkdir(parents=True)
    subprocess.run(f"git -C {ROOT} archive HEAD | tar -x -C {base}", shell=True, check=True)
    if args.search:
        return search(chosen, base, work, args.jobs, args.timeout)

    tests = sorted({row["test"] for row in chosen if not row["note"].startswith("equivalent (eqy)")})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        references = baseline(pool, tests, base, work, args.timeout)
        results = list(pool.map(lambda row: mutant(row, base, work, args.timeout), chosen))
        reference = {}
        for future in references:
            reference.update(future.result())

    failures = []
    waived = 0
    for row, (result, note) in zip(chosen, results):
        if result == "killed" and reference.get(row["test"]) != "PASS":
            result, note = "error", f"test does not pass unmutated: {reference.get(row['test'])}"
        if row["note"].startswith("waived"):
            note = row["note"]
            waived += result == "survived"
        if result == "error" or (result == "survived" and not note.startswith("waived")):
            failures.append(row["id"])
        row["result"], row["note"] = result, note
        print(f"{row['id']}  {row['file']}:{row['line']:<4} {row['kind']:7} {row['test']:42} {result:10} {note}")
    if waived > MAX_WAIVED:
        failures.append(f"{waived} waived, at most {MAX_WAIVED}")
    if args.record:
        write_table(notice, rows)
    counts = {name: sum(row["result"] == name for row in chosen) for name in ("killed", "survived", "equivalent",
                                                                              "error")}
    print(", ".join(f"{count} {name}" for name, count in counts.items()) + f" in {time.time() - start:.0f} s")
    if failures:
        print("mutants failed: " + ", ".join(failures))

    # Killed, proved equivalent or waived (at most MAX_WAIVED) is a pass, anything else a failure
    waivers = sum(row["result"] == "survived" and row["note"].startswith("waived") for row in chosen)
    passed = counts["killed"] + counts["equivalent"] + min(waivers, MAX_WAIVED)
    failed = len(chosen) - passed
    if not chosen:
        print("no mutant was selected")
        failed = 1
    print(f"{passed} passed, {failed} failed")
    return 1 if failures or failed else 0


if __name__ == "__main__":
    sys.exit(main())
