#!/usr/bin/env python3
"""Build the order-entry engine with Verilator and run its top-level cocotb tests.

Usage: python3 dv/oe/run.py [--build DIR] [--rtl DIR] [--only NAME,...] [--sets NAME,...] [--coverage] [--jobs N] [--list]
"""

import argparse
import concurrent.futures
import hashlib
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

OE = Path(__file__).resolve().parent
ROOT = OE.parent.parent
TESTS = OE / "tests"
RTL = ROOT / "rtl"
FILE_LIST = RTL / "prg_oe.f"
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TOP = "prg_oe_top"
PREFIX = "oe."

PARAMETER_SETS = {
    "small": {"CONNECTIONS": 4, "SEND_BUFFER": 2048},
    "default": {"CONNECTIONS": 8, "SEND_BUFFER": 4096},
    "large": {"CONNECTIONS": 32, "SEND_BUFFER": 16384},
    "deep": {"CONNECTIONS": 4, "SEND_BUFFER": 16384},
    "wide": {"CONNECTIONS": 32, "SEND_BUFFER": 2048},
}
ALL = tuple(PARAMETER_SETS)

# Runs in priority order: test module, parameter sets, time limit in seconds, tests (None for all).
PLAN = [
    ("test_smoke", ALL, 300, None),
    ("test_traffic", ALL, 900, None),
    ("test_drops", ALL, 600, None),
    ("test_registers", ("small", "default", "wide"), 600, None),
    ("test_reset", ("small", "default", "large"), 600, None),
    ("test_review", ALL, 900, None),
    ("test_meets", ("small", "default"), 600, None),
    ("test_protocol", ("small", "default"), 600, None),
    ("test_targets", ("default",), 600, None),
    ("test_recovery", ("small", "default", "wide"), 900, None),
    ("test_impair", ("small", "default", "large"), 1200, None),
    ("test_lifecycle", ("small", "default", "wide"), 900, None),
    ("test_rxerrors", ("small", "default"), 900, None),
    ("test_corners", ALL, 900, None),
    ("test_closure", ("small", "default"), 600, None),
    ("test_owed", ("small", "default", "wide"), 600, None),
    ("test_host", ("small", "default"), 600, None),
]

SEED = 20261221
DEFAULT_JOBS = 2

BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Werror-USERFATAL",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVER_POINTS = OE / "tb" / "prg_oe_cover.sv"
COVERAGE_FILE = "coverage.dat"
STATS_FILE = "stats.jsonl"
RESULTS_FILE = "results.txt"


def rtl_folder(option):
    """The folder that holds prg_oe.f and the sources; a repository root is also accepted."""
    folder = Path(option).resolve() if option else RTL
    if not (folder / FILE_LIST.name).exists() and (folder / "rtl" / FILE_LIST.name).exists():
        folder = folder / "rtl"
    return folder


def rtl_sources(rtl, args):
    # File list entries name rtl/FILE relative to the repository, so they are mapped into the chosen folder.
    files = []
    for line in (rtl / FILE_LIST.name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith(("+", "-")):
            continue
        parts = Path(line).parts
        files.append(rtl.joinpath(*parts[1:]) if parts[0] == "rtl" else ROOT / line)

    # The cover points are bound into coverage builds only, so plain builds are the RTL alone
    if "--coverage-user" in args:
        files.append(COVER_POINTS)
    return files


def build_stamp(rtl, params, args):
    digest = hashlib.sha256(repr((sorted(params.items()), args)).encode())
    for path in rtl_sources(rtl, args) + [rtl / FILE_LIST.name]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()


def build(build_dir, rtl, params, args):
    """Build unless the folder already holds a build of the same sources, parameters and arguments."""
    stamp = build_dir / "build.stamp"
    wanted = build_stamp(rtl, params, args)
    if stamp.exists() and stamp.read_text() == wanted and (build_dir / TOP).exists():
        return
    if stamp.exists():
        stamp.unlink()
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=rtl_sources(rtl, args),
        includes=[rtl],
        hdl_toplevel=TOP,
        parameters=params,
        build_args=args,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    stamp.write_text(wanted)


def simulation_seed(set_name):
    return (SEED + sum(ord(c) for c in set_name)) % 1000 + 1


def run_child(build_dir, set_name, module, results, testcase, coverage):
    from cocotb_tools import runner as cocotb_runner

    params = PARAMETER_SETS[set_name]
    runner = cocotb_runner.get_runner("verilator")
    env = {f"PRG_{k}": str(v) for k, v in params.items()}
    sys.path[:0] = [str(OE), str(TESTS)]
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{simulation_seed(set_name)}"]
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{Path(results).parent / COVERAGE_FILE}")
    runner.test(
        test_module=module,
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=Path(results).parent,
        results_xml=results,
        seed=SEED,
        plusargs=plusargs,
        extra_env=env,
        testcase=testcase or None,
        log_file=Path(results).parent / "sim.log",
    )


def declared_tests(module):
    path = TESTS / f"{module}.py"
    if not path.exists():
        return ["module_missing"]
    return re.findall(r"@cocotb\.test\(.*\)\s*\n\s*async def (\w+)", path.read_text()) or ["no_tests_found"]


def read_known_issues():
    known = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line.startswith(PREFIX):
                name, _, reason = line.partition(" ")
                known[name[len(PREFIX) :]] = reason.strip()
    return known


def is_known(known, name, set_name):
    return f"{name}@{set_name}" in known or name in known


def parse_results(path):
    outcome = {}
    if not path.exists():
        return outcome
    try:
        tree = ET.parse(path)
    except ET.ParseError:
        return outcome
    for case in tree.iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        props = {p.get("name"): p.get("value") for p in case.iter("property")}
        status = "SKIP" if skipped else "FAIL" if failed else "PASS"
        outcome[case.get("name")] = (status, props.get("sim_time_duration"), case.get("time"))
    return outcome


def read_targets(path):
    lines = []
    if path.exists():
        for line in path.read_text().splitlines():
            try:
                record = json.loads(line)
            except json.JSONDecodeError:
                continue
            lines += record.get("targets", [])
    return lines


# PARALLEL RUNS


class Runs:
    """Builds each parameter set once and runs its simulations, each in the set's MODULE subfolder."""

    def __init__(self, build_root, rtl, build_args, coverage, parallel):
        self.build_root = build_root
        self.rtl = rtl
        self.build_args = build_args
        self.coverage = coverage
        self.parallel = max(1, parallel)
        self.processes = {}
        self.lock = threading.Lock()

    def folder(self, set_name):
        return self.build_root / (f"{set_name}-coverage" if self.coverage else set_name)

    def build_set(self, set_name):
        start = time.time()
        try:
            build(self.folder(set_name), self.rtl, PARAMETER_SETS[set_name], self.build_args)
            note = None
        except BaseException as exc:  # the runner raises SystemExit or CalledProcessError on errors
            note = f"build failed ({type(exc).__name__}), see {self.folder(set_name) / 'build.log'}"
        return note, time.time() - start

    def simulate(self, job):
        module, set_name, limit, picked, filtered = job
        build_dir = self.folder(set_name)
        work = build_dir / module
        env = dict(os.environ)
        env["PRG_TESTCASE"] = ",".join(picked) if filtered else ""
        env["PRG_STATS"] = str(work / STATS_FILE)
        env["PRG_MODULE"] = module
        cmd = [sys.executable, str(Path(__file__).resolve()), "--child", str(build_dir), set_name, module,
               str(work / "results.xml")] + (["--coverage"] if self.coverage else [])
        start = time.time()
        note = None
        try:
            with open(work / "run.log", "w") as log:
                proc = subprocess.Popen(cmd, env=env, start_new_session=True, stdout=log, stderr=subprocess.STDOUT)
                with self.lock:
                    self.processes[proc.pid] = proc
                try:
                    proc.wait(timeout=limit)
                except subprocess.TimeoutExpired:
                    os.killpg(proc.pid, signal.SIGKILL)
                    proc.wait()
                    note = f"timeout after {limit} s"
                finally:
                    with self.lock:
                        del self.processes[proc.pid]
        except OSError as exc:
            note = f"could not start the simulation ({exc})"
        return note, time.time() - start

    def stop(self):
        with self.lock:
            for proc in self.processes.values():
                if proc.poll() is None:
                    os.killpg(proc.pid, signal.SIGKILL)

    def run(self, jobs, missing):
        """Runs every job; a simulation starts as soon as its set is built and a job slot is free."""
        sets = sorted({job[1] for job in jobs}, key=lambda name: list(PARAMETER_SETS).index(name))
        queue = []
        for set_name in sets:
            queue.append(("build", set_name))
            queue += [("sim", index) for index, job in enumerate(jobs) if job[1] == set_name]
        built = {}
        if missing:
            for set_name in sets:
                built[set_name] = f"missing tools: {', '.join(missing)}"
                print(f"build {set_name}: {built[set_name]}", flush=True)
        finished = {}
        running = {}
        with concurrent.futures.ThreadPoolExecutor(max_workers=self.parallel) as pool:
            try:
                while queue or running:
                    for task in list(queue):
                        if len(running) >= self.parallel:
                            break
                        kind, key = task
                        if kind == "build":
                            if key not in built:
                                running[pool.submit(self.build_set, key)] = task
                        elif jobs[key][1] not in built:
                            continue
                        elif built[jobs[key][1]] is None:
                            running[pool.submit(self.simulate, jobs[key])] = task
                        else:
                            finished[key] = (built[jobs[key][1]], False)
                        queue.remove(task)
                    if not running:
                        break
                    done, _ = concurrent.futures.wait(running, return_when=concurrent.futures.FIRST_COMPLETED)
                    for future in done:
                        kind, key = running.pop(future)
                        note, seconds = future.result()
                        if kind == "build":
                            built[key] = note
                            print(f"build {key}: {'ok' if note is None else note} in {seconds:.0f} s", flush=True)
                        else:
                            finished[key] = (note, True)
                            print(f"{jobs[key][0]}@{jobs[key][1]}: {seconds:.0f} s", flush=True)
            except BaseException:
                self.stop()
                raise
        for index in range(len(jobs)):
            finished.setdefault(index, ("not scheduled", False))
        return finished


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "oe"), help="build folder")
    parser.add_argument("--rtl", default="", help="folder holding prg_oe.f and the RTL (default: the repository's rtl/)")
    parser.add_argument("--only", default="", help="comma-separated test modules or module.test names")
    parser.add_argument("--sets", default="", help=f"parameter sets to run, of {', '.join(PARAMETER_SETS)} (default all)")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--jobs", type=int, default=DEFAULT_JOBS,
                        help=f"builds and simulations run at once (default {DEFAULT_JOBS})")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--child", nargs=4, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        build_dir, set_name, module, results = args.child
        run_child(Path(build_dir), set_name, module, Path(results), os.environ.get("PRG_TESTCASE", ""), args.coverage)
        return 0

    build_root = Path(args.build).resolve()
    rtl = rtl_folder(args.rtl)
    only = [x for x in args.only.split(",") if x]
    sets = [x for x in args.sets.split(",") if x] or list(ALL)
    unknown = [x for x in sets if x not in PARAMETER_SETS]
    if unknown:
        print(f"unknown parameter sets: {', '.join(unknown)}; known: {', '.join(PARAMETER_SETS)}")
        return 1
    known = read_known_issues()
    build_args = BUILD_ARGS + (COVERAGE_ARGS if args.coverage else [])

    jobs = []
    for module, module_sets, limit, subset in PLAN:
        names = declared_tests(module)
        if subset is not None:
            names = [n for n in names if n in subset]
        picked = [n for n in names if not only or module in only or f"{module}.{n}" in only]
        filtered = len(picked) != len(declared_tests(module))
        for set_name in module_sets:
            if set_name in sets and picked:
                jobs.append((module, set_name, limit, picked, filtered))

    if args.list:
        for module, set_name, _, picked, _ in jobs:
            for name in picked:
                print(f"{PREFIX}{module}.{name}@{set_name}")
        return 0

    run_start = time.time()
    if args.coverage and not only and not args.sets:
        # A full run starts from no data, so nothing left by an older run is merged
        for stale in build_root.glob(f"*-coverage/*/{COVERAGE_FILE}"):
            stale.unlink()
    rows = []
    if not only or "model" in only:
        start = time.time()
        try:
            check = subprocess.run([sys.executable, "-m", "unittest", "-q", "model.test_model",
                                    "model.test_registers_model"], cwd=OE,
                                   capture_output=True, text=True, timeout=300)
            returncode, errors = check.returncode, check.stderr
        except subprocess.TimeoutExpired:
            returncode, errors = 1, "model self-tests timed out after 300 s"
        if returncode:
            print(errors[-2000:])
        rows.append((f"{PREFIX}model.test_model", "-", "PASS" if returncode == 0 else "FAIL", None,
                     f"{time.time() - start:.1f}", ""))
    missing = [tool for tool in ("verilator", "make", "g++") if shutil.which(tool) is None]
    if not (rtl / FILE_LIST.name).exists():
        missing.append(f"{FILE_LIST.name} in {rtl}")
    runs = Runs(build_root, rtl, build_args, args.coverage, args.jobs)
    for module, set_name, *_ in jobs:
        work = runs.folder(set_name) / module
        work.mkdir(parents=True, exist_ok=True)
        for stale in (work / "results.xml", work / STATS_FILE, work / COVERAGE_FILE):
            if stale.exists():
                stale.unlink()
    finished = runs.run(jobs, missing)

    # RESULTS IN PLAN ORDER
    targets = []
    coverage_files = []
    for index, (module, set_name, limit, picked, filtered) in enumerate(jobs):
        work = runs.folder(set_name) / module
        note, ran = finished[index]
        targets += [f"{line} ({set_name})" for line in read_targets(work / STATS_FILE)]
        if args.coverage and (work / COVERAGE_FILE).exists():
            coverage_files.append(work / COVERAGE_FILE)
        outcome = parse_results(work / "results.xml")
        for name in picked:
            full = f"{module}.{name}"
            listed = is_known(known, full, set_name)
            status, sim_ns, wall = outcome.get(name, ("NOT RUN", None, None))
            if status in ("FAIL", "SKIP", "NOT RUN"):
                shown = f"KNOWN {status}" if listed else status
            elif listed:
                shown = "UNEXPECTED PASS"
            else:
                shown = status
            rows.append((PREFIX + full, set_name, shown, sim_ns, wall, (note or "sim exited early") if status == "NOT RUN" else ""))

    width = max([len(r[0]) for r in rows] + [10])
    print()
    print(f"{'test'.ljust(width)}  {'set':8} {'result':16} {'sim us':>9} {'wall s':>7}  note")
    for full, set_name, shown, sim_ns, wall, note in rows:
        sim = f"{float(sim_ns) / 1000:.1f}" if sim_ns else "-"
        wall = f"{float(wall):.1f}" if wall else "-"
        print(f"{full.ljust(width)}  {set_name:8} {shown:16} {sim:>9} {wall:>7}  {note}")
    print(f"run time {time.time() - run_start:.0f} s")
    if targets:
        build_root.mkdir(parents=True, exist_ok=True)
        (build_root / RESULTS_FILE).write_text("\n".join(targets) + "\n")
        print()
        for line in targets:
            print(line)
    if args.coverage:
        print()
        print("coverage data, one file per test module and parameter set:")
        for path in coverage_files or ["none written"]:
            print(f"  {path}")

    # A listed failure counts as neither passed nor failed, and a skip or a missing result counts as failed
    known_count = sum(row[2].startswith("KNOWN") for row in rows)
    passed = sum(row[2] in ("PASS", "UNEXPECTED PASS") for row in rows)
    failed = len(rows) - passed - known_count
    unexpected = sum(row[2] == "UNEXPECTED PASS" for row in rows)
    print()
    if unexpected:
        print(f"{unexpected} listed in {KNOWN_ISSUES.name} but passed")
    if known_count:
        print(f"{known_count} known issue{'s' if known_count != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
