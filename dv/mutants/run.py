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
TABLES = {"gate": HERE / "mutants.tsv", "oe": HERE / "oe_mutants.tsv"}
EQY = HERE / "eqy"
COLUMNS = ["id", "file", "line", "kind", "old", "new", "test", "result", "note"]
MAX_WAIVED = 2  # in each block


def read_table(table):
    lines = table.read_text().splitlines()
    notice = [line for line in lines if line.startswith("#")]
    rows = list(csv.DictReader((line for line in lines if not line.startswith("#")), delimiter="\t",
                               quoting=csv.QUOTE_NONE))
    return notice, rows


def write_table(path, notice, rows):
    with path.open("w", newline="") as table:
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
    """Command for a test name: unit.UNIT.TEST or MODULE.TEST of the gate, oe_unit.BENCH or oe.MODULE.TEST@SET of
    the engine."""
    if test.startswith("oe_unit."):
        return ["python3", "dv/oe_unit/run.py", "--build", str(build), "--rtl", str(tree / "rtl"), "--only",
                test.split(".")[1], "--jobs", "1"]
    if test.startswith("oe."):
        name, _, parameter_set = test.removeprefix("oe.").partition("@")
        return ["python3", "dv/oe/run.py", "--build", str(build), "--rtl", str(tree / "rtl"), "--only", name,
                "--sets", parameter_set, "--jobs", "1"]
    if test.startswith("unit."):
        _, unit, name = test.split(".")
        return ["python3", "dv/unit/run.py", str(build), "--unit", unit, "--config", "small", "--test", name,
                "--rtl", str(tree / "rtl")]
    return ["python3", "dv/run.py", "--build", str(build), "--only", test, "--sets", "small"]


def test_outcome(test, output):
    """PASS, FAIL or the reason the test could not run, from the runner's summary line."""
    if test.startswith("oe_unit."):
        # A bench counts every size and test it ran, and a known failure counts as neither
        found = re.findall(r"^(\d+) passed, (\d+) failed$", output, re.M)
        if not found:
            return "no result"
        passed, failed = map(int, found[-1])
        return "FAIL" if failed else "PASS" if passed else "no result"
    if test.startswith("oe."):
        name, _, parameter_set = test.partition("@")
        found = re.search(rf"^{re.escape(name)}\s+{parameter_set}\s+(PASS|FAIL|SKIP|NOT RUN|KNOWN \w+(?: \w+)?"
                          rf"|UNEXPECTED PASS)\s+\S+\s+\S+\s*(.*)$", output, re.M)
        if not found:
            return "no result"
        state, note = found.groups()
        # An assertion ends the simulator before cocotb writes the test's result
        if state == "NOT RUN" and note == "sim exited early":
            return "stopped"
        return {"PASS": "PASS", "FAIL": "FAIL"}.get(state, f"{state.lower()} ({note.strip()})")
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


def logs(folder):
    """Every log of a test run, including the engine benches' log.txt."""
    paths = sorted(folder.rglob("*.log")) + sorted(folder.rglob("log.txt"))
    return "".join(path.read_text(errors="replace") for path in paths if path.is_file())


def how_killed(folder):
    text = logs(folder)
    # A bench's closing $fatal also reads "Assertion failed", but as %Fatal
    if re.search(r"%Error: [^\n]*Assertion failed", text):
        return "assertion"
    if "SimTimeoutError" in text or "watchdog" in text:
        return "watchdog"
    return "scoreboard or check"


def baseline_top(test_names, base, work, timeout):
    """Run the named top-level tests once on the unmutated copy, so a failure under a mutant means something."""
    (work / "baseline").mkdir(parents=True, exist_ok=True)
    output = run(["python3", "dv/run.py", "--build", str(work / "baseline" / "top"), "--only", ",".join(test_names),
                  "--sets", "small"], base, work / "baseline" / "top.log", timeout) or ""
    prune(work / "baseline" / "top")
    return {name: test_outcome(name, output) for name in test_names}


def baseline_unit(name, base, work, timeout):
    """Run one unit test once on the unmutated copy, in a build folder of its own."""
    (work / "baseline").mkdir(parents=True, exist_ok=True)
    output = run(test_command(name, base, work / "baseline" / name), base, work / "baseline" / f"{name}.log",
                 timeout) or ""
    prune(work / "baseline" / name)
    return {name: test_outcome(name, output)}


def baseline_engine(parameter_set, test_names, base, work, timeout):
    """Run the engine's named top-level tests of one parameter set once on the unmutated copy."""
    (work / "baseline").mkdir(parents=True, exist_ok=True)
    names = [name.removeprefix("oe.").partition("@")[0] for name in test_names]
    build = work / "baseline" / f"oe_{parameter_set}"
    output = run(["python3", "dv/oe/run.py", "--build", str(build), "--rtl", str(base / "rtl"),
                  "--only", ",".join(names), "--sets", parameter_set, "--jobs", "1"], base,
                 work / "baseline" / f"oe_{parameter_set}.log", timeout) or ""
    prune(build)
    return {name: test_outcome(name, output) for name in test_names}


def baseline(pool, test_names, base, work, timeout):
    """Start the baseline runs in the pool, the top-level tests of each block and set together and each unit test or
    bench alone."""
    top = [name for name in test_names if not name.startswith(("unit.", "oe_unit.", "oe."))]
    runs = [pool.submit(baseline_top, top, base, work, timeout)] if top else []
    engine = sorted({name.partition("@")[2] for name in test_names if name.startswith("oe.")})
    runs += [pool.submit(baseline_engine, parameter_set,
                         [name for name in test_names if name.startswith("oe.") and name.endswith(f"@{parameter_set}")],
                         base, work, timeout) for parameter_set in engine]
    runs += [pool.submit(baseline_unit, name, base, work, timeout) for name in test_names
             if name.startswith(("unit.", "oe_unit."))]
    return runs


def prune(folder):
    """Keep the logs and drop the copies and simulator builds, which take up to 1 GB a run."""
    for path in sorted(folder.rglob("*"), reverse=True):
        if path.is_symlink() or (path.is_file() and path.suffix not in (".log", ".xml", ".txt")):
            path.unlink()
        elif path.is_dir() and not path.is_symlink() and not any(path.iterdir()):
            path.rmdir()


def mutant(row, base, work, timeout):
    """Returns (result, note) for one row."""
    try:
        return run_mutant(row, base, work, timeout)
    except Exception as error:  # a broken copy or a missing tool is a mutant that could not run
        return "error", f"{type(error).__name__}: {error}"
    finally:
        shutil.rmtree(work / row["id"] / "tree", ignore_errors=True)
        prune(work / row["id"])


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
    text = logs(folder)
    if outcome in ("FAIL", "stopped") and "%Error: Exiting due to" in text:
        result, note = "error", "does not build"
    elif outcome == "stopped" and not re.search(r"%(Error|Fatal)", text):
        result, note = "error", "simulator stopped without an assertion"
    elif outcome in ("FAIL", "stopped"):
        result, note = "killed", how_killed(folder)
    elif outcome == "PASS":
        result, note = "survived", ""
    else:
        result, note = "error", outcome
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
    parser.add_argument("--block", default="gate",
                        help=f"comma-separated blocks whose tables run, of {', '.join(TABLES)}")
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"), help="build folder")
    parser.add_argument("--jobs", type=int, default=8, help="mutants run at once")
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--timeout", type=int, default=420, help="wall-clock limit of one mutant in seconds")
    parser.add_argument("--record", action="store_true", help="write results and notes into the table")
    parser.add_argument("--test", default="", help="run the chosen mutants against this test instead, to diagnose")
    parser.add_argument("--search", action="store_true",
                        help="run the chosen mutants against the whole small set and the unit bench, and print the "
                        "first test that kills each; never recorded; the gate only")
    args = parser.parse_args()

    start = time.time()
    blocks = args.block.split(",")
    unknown = [block for block in blocks if block not in TABLES]
    if unknown:
        sys.exit(f"unknown block {', '.join(unknown)}; known: {', '.join(TABLES)}")
    tables = {block: read_table(TABLES[block]) for block in blocks}
    block_of = {row["id"]: block for block in blocks for row in tables[block][1]}
    chosen = [row for block in blocks for row in tables[block][1] if not args.only or row["id"] in args.only.split(",")]
    if (args.test or args.search) and args.record:
        sys.exit("a diagnostic run against another test is never recorded")
    if args.search and any(block_of[row["id"]] != "gate" for row in chosen):
        sys.exit("the search covers the gate's rows only")
    if args.test:
        chosen = [dict(row, test=args.test) for row in chosen]
    work = Path(args.build).resolve()
    base = work / "base"
    shutil.rmtree(base, ignore_errors=True)
    base.mkdir(parents=True)
    subprocess.run(f"git -C {ROOT} archive HEAD | tar -x -C {base}", shell=True, check=True)
    if args.search:
        return search(chosen, base, work, args.jobs, args.timeout)

    def timed(row):
        begin = time.time()
        return mutant(row, base, work, args.timeout), time.time() - begin

    tests = sorted({row["test"] for row in chosen if not row["note"].startswith("equivalent (eqy)")})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        references = baseline(pool, tests, base, work, args.timeout)
        results = list(pool.map(timed, chosen))
        reference = {}
        for future in references:
            reference.update(future.result())

    failures = []
    waived = dict.fromkeys(blocks, 0)
    seconds = dict.fromkeys(blocks, 0.0)
    for row, ((result, note), elapsed) in zip(chosen, results):
        block = block_of[row["id"]]
        seconds[block] += elapsed
        if reference.get(row["test"], "").startswith("known") and result != "equivalent":
            # A test listed as a known issue fails unmutated, so it can kill nothing until it is fixed
            result, note = "known", f"test is a known issue: {reference[row['test']]}"
        elif result == "killed" and reference.get(row["test"]) != "PASS":
            result, note = "error", f"test does not pass unmutated: {reference.get(row['test'])}"
        if row["note"].startswith("waived"):
            note = row["note"]
            waived[block] += result == "survived"
        if result == "error" or (result == "survived" and not note.startswith("waived")):
            failures.append(row["id"])
        row["result"], row["note"] = result, note
        print(f"{row['id']}  {row['file']}:{row['line']:<4} {row['kind']:7} {row['test']:42} {result:10} {note}")
    for block in blocks:
        if waived[block] > MAX_WAIVED:
            failures.append(f"{waived[block]} waived in {block}, at most {MAX_WAIVED}")
    if args.record:
        for block in blocks:
            write_table(TABLES[block], *tables[block])

    names = ("killed", "survived", "equivalent", "error")
    if len(blocks) == 1:
        counts = {name: sum(row["result"] == name for row in chosen) for name in names}
        print(", ".join(f"{count} {name}" for name, count in counts.items()) + f" in {time.time() - start:.0f} s")
    else:
        for block in blocks:
            counts = {name: sum(row["result"] == name for row in chosen if block_of[row["id"]] == block)
                      for name in names}
            print(f"{block}: " + ", ".join(f"{count} {name}" for name, count in counts.items())
                  + f", {seconds[block]:.0f} s of mutant runs")
        print(f"all blocks in {time.time() - start:.0f} s")
    if failures:
        print("mutants failed: " + ", ".join(failures))

    # Killed, proved equivalent or waived (at most MAX_WAIVED a block) is a pass, a known issue neither, anything
    # else a failure
    passed = sum(row["result"] in ("killed", "equivalent") for row in chosen)
    for block in blocks:
        passed += min(MAX_WAIVED, sum(row["result"] == "survived" and row["note"].startswith("waived")
                                      for row in chosen if block_of[row["id"]] == block))
    known = sum(row["result"] == "known" for row in chosen)
    failed = len(chosen) - passed - known
    if not chosen:
        print("no mutant was selected")
        failed = 1
    if known:
        print(f"{known} known issue{'s' if known != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failures or failed else 0

if __name__ == "__main__":
    sys.exit(main())
