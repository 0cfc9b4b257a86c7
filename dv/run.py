#!/usr/bin/env python3
"""Build the gate with Verilator and run the top-level cocotb tests.

Usage: python3 dv/run.py [--build DIR] [--rtl DIR] [--only NAME,...] [--sets NAME,...] [--coverage] [--jobs N] [--list]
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

DV = Path(__file__).resolve().parent
ROOT = DV.parent
TESTS = DV / "tests"
KNOWN_ISSUES = DV / "known_issues.txt"

PARAMETER_SETS = {
    "small": {"ACCOUNTS": 4, "INSTRUMENTS": 256, "OPEN_ORDERS": 512},
    "default": {"ACCOUNTS": 16, "INSTRUMENTS": 1024, "OPEN_ORDERS": 4096},
    "corner_a": {"ACCOUNTS": 4, "INSTRUMENTS": 256, "OPEN_ORDERS": 8192},
    "corner_b": {"ACCOUNTS": 64, "INSTRUMENTS": 4096, "OPEN_ORDERS": 512},
    "mid": {"ACCOUNTS": 8, "INSTRUMENTS": 512, "OPEN_ORDERS": 2048},
    "max": {"ACCOUNTS": 64, "INSTRUMENTS": 4096, "OPEN_ORDERS": 8192},
}
DEFAULT_SETS = ("small", "default", "corner_a", "corner_b", "mid", "max")

FULL = ("small", "default")
CORNERS = ("corner_a", "corner_b", "mid")
SHORT_RANDOM = {"PRG_RANDOM_ORDERS": "400"}
STATEFUL_SUBSET = ("fill_meets_order_every_offset", "full_set_and_token_cases")

# Runs in priority order: test module, parameter sets, time limit in seconds, tests (None for all), environment.
PLAN = [
    ("test_smoke", FULL + CORNERS + ("max",), 600, None, {}),
    ("test_random", FULL, 600, None, {}),
    ("test_random", CORNERS, 600, None, SHORT_RANDOM),
    ("test_throughput", FULL + ("max",), 600, None, {}),
    ("test_corners", ("small",), 600, None, {}),
    ("test_stateful", ("small",), 600, None, {}),
    ("test_stateful", CORNERS, 600, STATEFUL_SUBSET, {}),
    ("test_review", FULL, 600, None, {}),
    ("test_registers", FULL, 600, None, {}),
    ("test_reset", ("small",), 300, None, {}),
    ("test_reset", ("corner_a",), 300, ("reset_each_port_then_first_cycle",), {}),
]

SEED = 20240611

# Builds and simulations at once. A simulation takes one core and a build two (make -j2).
DEFAULT_JOBS = 8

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
    str(DV / "tb" / "observe.vlt"),
]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
COVERAGE_FILE = "coverage.dat"
STATS_FILE = "stats.jsonl"
RESULTS_FILE = "results.txt"


def rtl_folder(option):
    """The folder that holds prg.f and the sources; a repository root is also accepted."""
    folder = Path(option).resolve() if option else ROOT / "rtl"
    if not (folder / "prg.f").exists() and (folder / "rtl" / "prg.f").exists():
        folder = folder / "rtl"
    return folder


def rtl_sources(rtl):
    # File list entries name rtl/FILE relative to the repository, so they are mapped into the chosen folder.
    files = []
    for line in (rtl / "prg.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if not line or line.startswith(("+", "-")):
            continue
        parts = Path(line).parts
        files.append(rtl.joinpath(*parts[1:]) if parts[0] == "rtl" else ROOT / line)
    return files


def build_stamp(rtl, params, args):
    digest = hashlib.sha256(repr((sorted(params.items()), args)).encode())
    configs = [Path(arg) for arg in args if arg.endswith(".vlt")]
    for path in rtl_sources(rtl) + [rtl / "prg.f"] + configs:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(build_dir, rtl, params, args):
    """Build unless the folder already holds a build of the same sources, parameters and arguments."""
    stamp = build_dir / "build.stamp"
    wanted = build_stamp(rtl, params, args)
    if stamp.exists() and stamp.read_text() == wanted and (build_dir / "prg_top").exists():
        return
    if stamp.exists():
        stamp.unlink()
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=rtl_sources(rtl),
        includes=[rtl],
        hdl_toplevel="prg_top",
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
    sys.path[:0] = [str(DV), str(TESTS)]
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{simulation_seed(set_name)}"]
    if coverage:
        plusargs.append(f"+verilator+coverage+file+{Path(results).parent / COVERAGE_FILE}")
    runner.test(
        test_module=module,
        hdl_toplevel="prg_top",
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
    text = path.read_text()
    return re.findall(r"@cocotb\.test\(.*\)\s*\n\s*async def (\w+)", text) or ["no_tests_found"]


def read_known_issues():
    known = {}
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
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


# MEASURED TARGETS


class Targets:
    def __init__(self):
        self.ready = {"pass": {}, "reject": {}}
        self.random_cycles = {}
        self.stalled_cycles = {}
        self.tready_drops = 0
        self.cycles_outputs_ready = 0
        self.throughput = []

    def add(self, set_name, path):
        if not path.exists():
            return
        for line in path.read_text().splitlines():
            record = json.loads(line)
            for kind in ("pass", "reject"):
                merge(self.ready[kind], record["latency_" + kind])
            if record.get("module") == "test_random":
                merge(self.random_cycles, record["latency_cycles"])
            if record["backpressure"]:
                merge(self.stalled_cycles, record["latency_cycles"])
            self.tready_drops += record["tready_drops"]
            self.cycles_outputs_ready += record["cycles_outputs_ready"]
            if "throughput" in record:
                self.throughput.append((set_name, record["throughput"]))

    def table(self):
        rows = [("Target", "Required", "Measured")]
        for kind, name in (("pass", "passed"), ("reject", "rejected")):
            table = self.ready[kind]
            rows.append((f"latency in ready cycles, {name} orders", "12", span(table)))
        rows.append(("latency in clock cycles, random traffic with backpressure", "-", span(self.random_cycles)))
        rows.append(("latency in clock cycles, all tests with backpressure", "-", span(self.stalled_cycles)))
        for set_name, t in self.throughput:
            rows.append((
                f"sustained order rate, orders per cycle ({set_name})",
                "0.250",
                f"{t['orders'] / t['cycles']:.3f} ({t['orders']} orders in {t['cycles']} cycles, "
                f"reports {t['reports'] / t['cycles']:.3f} per cycle)",
            ))
            rows.append((
                f"order tready low with tvalid high, throughput test ({set_name})",
                "0",
                str(t["stalls"]),
            ))
        rows.append((
            "order tready low with both outputs ready, all tests",
            "never",
            f"{self.tready_drops} of {self.cycles_outputs_ready} cycles",
        ))
        widths = [max(len(row[i]) for row in rows) for i in range(3)]
        lines = ["  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip() for row in rows]
        lines.insert(1, "  ".join("-" * width for width in widths))
        return "\n".join(lines)


def merge(total, table):
    for key, count in table.items():
        total[int(key)] = total.get(int(key), 0) + count


def span(table):
    if not table:
        return "no orders"
    count = sum(table.values())
    values = sorted(table)
    seen = 0
    median = values[0]
    for value in values:
        seen += table[value]
        if 2 * seen >= count:
            median = value
            break
    if values[0] == values[-1]:
        return f"{values[0]} for all {count} orders"
    return f"min {values[0]}, median {median}, max {values[-1]} over {count} orders"


# PARALLEL RUNS


class Runs:
    """Builds each parameter set once and runs its simulations, up to a given number of jobs at once.

    Every simulation has a work folder of its own, the build folder's MODULE subfolder, and writes its results,
    statistics and coverage data there.
    """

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
        module, set_name, limit, picked, filtered, extra_env = job
        build_dir = self.folder(set_name)
        work = build_dir / module
        env = dict(os.environ)
        env.update(extra_env)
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
        """Runs every job and returns, per job index, its note and whether it ran.

        Sets with the largest tables come first, because their initialisation sweeps make their simulations
        the longest. A simulation starts as soon as its set is built and a job is free.
        """
        def priority(name):
            params = PARAMETER_SETS[name]
            return -params["ACCOUNTS"] * params["INSTRUMENTS"], list(PARAMETER_SETS).index(name)

        sets = sorted({job[1] for job in jobs}, key=priority)
        queue = []
        for set_name in sets:
            queue.append(("build", set_name))
            queue += [("sim", index) for index, job in enumerate(jobs) if job[1] == set_name]

        built = {}
        if missing:
            for set_name in sets:
                built[set_name] = f"missing tools: {', '.join(missing)}"
                print(f"build {set_name}: {built[set_name]} in 0 s", flush=True)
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
                            print(f"{jobs[key][0]}@{jobs[key][1]}: 0 s", flush=True)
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
        for index, job in enumerate(jobs):
            finished.setdefault(index, ("not scheduled", False))
        return finished


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "top"), help="build folder")
    parser.add_argument("--rtl", default="", help="folder holding prg.f and the RTL (default: the repository's rtl/)")
    parser.add_argument("--only", default="", help="comma-separated test modules or module.test names")
    parser.add_argument("--sets", default="", help=f"parameter sets to run, of {', '.join(PARAMETER_SETS)} "
                        f"(default {','.join(DEFAULT_SETS)})")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    parser.add_argument("--jobs", type=int, default=DEFAULT_JOBS,
                        help=f"builds and simulations run at once (default {DEFAULT_JOBS})")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--child", nargs=4, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        build_dir, set_name, module, results = args.child
        testcase = os.environ.get("PRG_TESTCASE", "")
        run_child(Path(build_dir), set_name, module, Path(results), testcase, args.coverage)
        return 0

    build_root = Path(args.build).resolve()
    rtl = rtl_folder(args.rtl)
    if not (rtl / "prg.f").exists():
        print(f"no prg.f in {rtl}")
        return 1
    only = [x for x in args.only.split(",") if x]
    sets = [x for x in args.sets.split(",") if x] or list(DEFAULT_SETS)
    unknown = [x for x in sets if x not in PARAMETER_SETS]
    if unknown:
        print(f"unknown parameter sets: {', '.join(unknown)}; known: {', '.join(PARAMETER_SETS)}")
        return 1
    known = read_known_issues()
    build_args = BUILD_ARGS + (COVERAGE_ARGS if args.coverage else [])

    jobs = []
    for module, module_sets, limit, subset, extra_env in PLAN:
        names = declared_tests(module)
        if subset is not None:
            names = [n for n in names if n in subset]
        if only:
            picked = [n for n in names if module in only or f"{module}.{n}" in only]
        else:
            picked = names
        filtered = len(picked) != len(declared_tests(module))
        for set_name in module_sets:
            if set_name in sets and picked:
                jobs.append((module, set_name, limit, picked, filtered, extra_env))

    pairs = [(module, set_name) for module, set_name, *_ in jobs]
    shared = sorted({f"{module}@{set_name}" for module, set_name in pairs if pairs.count((module, set_name)) > 1})
    if shared:
        # Two runs of one module on one set would share a work folder and its coverage file
        print(f"the plan runs {', '.join(shared)} more than once")
        return 1

    if args.list:
        for module, set_name, _, picked, _, _ in jobs:
            for name in picked:
                print(f"{module}.{name}@{set_name}")
        return 0

    run_start = time.time()
    if args.coverage and not only:
        # A full run starts from no data, so nothing left by an older run is merged
        for stale in build_root.glob(f"*-coverage/*/{COVERAGE_FILE}"):
            stale.unlink()
    rows = []
    failures = 0
    targets = Targets()
    coverage_files = []
    if not only or "model" in only:
        start = time.time()
        try:
            check = subprocess.run([sys.executable, "-m", "unittest", "-q", "model.test_gate"], cwd=DV,
                                   capture_output=True, text=True, timeout=300)
            returncode, errors = check.returncode, check.stderr
        except subprocess.TimeoutExpired:
            returncode, errors = 1, "model self-tests timed out after 300 s"
        shown = "PASS" if returncode == 0 else "FAIL"
        failures += returncode != 0
        if returncode:
            print(errors[-2000:])
        rows.append(("model.test_gate", "-", shown, None, f"{time.time() - start:.1f}", ""))
    missing = [tool for tool in ("verilator", "make", "g++") if shutil.which(tool) is None]
    runs = Runs(build_root, rtl, build_args, args.coverage, args.jobs)
    for module, set_name, *_ in jobs:
        work = runs.folder(set_name) / module
        for stale in (work / "results.xml", work / STATS_FILE, work / COVERAGE_FILE, work / "interactions.jsonl"):
            if stale.exists():
                stale.unlink()
        work.mkdir(parents=True, exist_ok=True)
    finished = runs.run(jobs, missing)

    # RESULTS IN PLAN ORDER
    for index, (module, set_name, limit, picked, filtered, extra_env) in enumerate(jobs):
        work = runs.folder(set_name) / module
        note, ran = finished[index]
        if ran:
            targets.add(set_name, work / STATS_FILE)
            if args.coverage and (work / COVERAGE_FILE).exists():
                coverage_files.append(work / COVERAGE_FILE)
        outcome = parse_results(work / "results.xml")
        for name in picked:
            full = f"{module}.{name}"
            listed = is_known(known, full, set_name)
            status, sim_ns, wall = outcome.get(name, ("NOT RUN", None, None))
            if status == "NOT RUN":
                failures += 1
                shown = "NOT RUN"
            elif status == "FAIL":
                shown = "KNOWN FAIL" if listed else "FAIL"
                failures += 0 if listed else 1
            elif status == "PASS" and listed:
                shown = "UNEXPECTED PASS"
            elif status == "SKIP":
                shown = "KNOWN SKIP" if listed else "SKIP"
                failures += 0 if listed else 1
            else:
                shown = status
            rows.append((full, set_name, shown, sim_ns, wall, (note or "sim exited early") if status == "NOT RUN" else ""))

    width = max([len(r[0]) for r in rows] + [10])
    print()
    print(f"{'test'.ljust(width)}  {'set':8} {'result':16} {'sim us':>9} {'wall s':>7}  note")
    for full, set_name, shown, sim_ns, wall, note in rows:
        sim = f"{float(sim_ns) / 1000:.1f}" if sim_ns else "-"
        wall = f"{float(wall):.1f}" if wall else "-"
        print(f"{full.ljust(width)}  {set_name:8} {shown:16} {sim:>9} {wall:>7}  {note}")
    print(f"run time {time.time() - run_start:.0f} s")

    if jobs:
        build_root.mkdir(parents=True, exist_ok=True)
        table = targets.table()
        (build_root / RESULTS_FILE).write_text(table + "\n")
        print()
        print(table)
        print(f"measured targets written to {build_root / RESULTS_FILE}")
    if args.coverage:
        print()
        print("coverage data, one file per test module and parameter set:")
        for path in coverage_files:
            print(f"  {path}")
        if not coverage_files:
            print("  none written")

    # A listed failure counts as neither, and a skip or a missing result counts as failed
    known_count = sum(row[2] in ("KNOWN FAIL", "KNOWN SKIP") for row in rows)
    passed = sum(row[2] in ("PASS", "UNEXPECTED PASS") for row in rows)
    failed = len(rows) - passed - known_count
    unexpected = sum(row[2] == "UNEXPECTED PASS" for row in rows)
    print()
    if unexpected:
        print(f"{unexpected} listed in {KNOWN_ISSUES.name} but passed")
    if known_count:
        print(f"{known_count} known issue{'s' if known_count != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failures or failed else 0


if __name__ == "__main__":
    sys.exit(main())
