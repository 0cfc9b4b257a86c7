#!/usr/bin/env python3
"""Build the gate and the order-entry engine joined as the adapter, and run the adapter tests.

Usage: python3 dv/adapter/run.py [--build DIR] [--rtl DIR] [--sets NAME,...] [--jobs N] [--list]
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
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ADAPTER = Path(__file__).resolve().parent
ROOT = ADAPTER.parent.parent
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
TOP = "prg_adapter_tb"
TESTBENCH_TOP = ADAPTER / "prg_adapter_tb.sv"
OBSERVE = ROOT / "dv" / "tb" / "observe.vlt"
FILE_LISTS = ("prg.f", "prg_oe.f")
PREFIX = "adapter."

PARAMETER_SETS = {
    "small": {"ACCOUNTS": 4, "INSTRUMENTS": 256, "OPEN_ORDERS": 512, "CONNECTIONS": 4, "SEND_BUFFER": 2048},
    "default": {"ACCOUNTS": 16, "INSTRUMENTS": 1024, "OPEN_ORDERS": 4096, "CONNECTIONS": 8, "SEND_BUFFER": 4096},
}

# Test module, parameter sets and time limit in seconds
PLAN = [
    ("test_adapter", ("small", "default"), 900),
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
    str(OBSERVE),
]
STATS_FILE = "stats.jsonl"


def rtl_folder(option):
    folder = Path(option).resolve() if option else ROOT / "rtl"
    if not (folder / FILE_LISTS[0]).exists() and (folder / "rtl" / FILE_LISTS[0]).exists():
        folder = folder / "rtl"
    return folder


def sources(rtl):
    """Both blocks' file lists without repeats, mapped into the chosen folder, then the testbench top."""
    files = []
    for name in FILE_LISTS:
        for line in (rtl / name).read_text().splitlines():
            line = line.split("//")[0].strip()
            if not line or line.startswith(("+", "-")):
                continue
            parts = Path(line).parts
            path = rtl.joinpath(*parts[1:]) if parts[0] == "rtl" else ROOT / line
            if path not in files:
                files.append(path)
    return files + [TESTBENCH_TOP]


def build_stamp(rtl, params):
    digest = hashlib.sha256(repr((sorted(params.items()), BUILD_ARGS)).encode())
    for path in sources(rtl) + [rtl / name for name in FILE_LISTS] + [OBSERVE]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes() if path.exists() else b"missing")
    return digest.hexdigest()


def build(build_dir, rtl, params, make_jobs):
    stamp = build_dir / "build.stamp"
    wanted = build_stamp(rtl, params)
    if stamp.exists() and stamp.read_text() == wanted and (build_dir / TOP).exists():
        return
    if stamp.exists():
        stamp.unlink()
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = make_jobs
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=sources(rtl),
        includes=[rtl],
        hdl_toplevel=TOP,
        parameters=params,
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    stamp.write_text(wanted)


def simulation_seed(set_name):
    return (SEED + sum(ord(c) for c in set_name)) % 1000 + 1


def run_child(build_dir, set_name, module, results):
    from cocotb_tools import runner as cocotb_runner

    runner = cocotb_runner.get_runner("verilator")
    env = {f"PRG_{k}": str(v) for k, v in PARAMETER_SETS[set_name].items()}
    sys.path[:0] = [str(ADAPTER)]
    runner.test(
        test_module=module,
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=Path(results).parent,
        results_xml=results,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{simulation_seed(set_name)}"],
        extra_env=env,
        log_file=Path(results).parent / "sim.log",
    )


def declared_tests(module):
    path = ADAPTER / f"{module}.py"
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


def read_figures(path):
    lines = []
    if path.exists():
        for line in path.read_text().splitlines():
            try:
                lines += json.loads(line).get("figures", [])
            except json.JSONDecodeError:
                continue
    return lines


def run_set(build_root, rtl, set_name, modules, make_jobs):
    """Build one parameter set and run its test modules one after the other; returns a note per module."""
    build_dir = build_root / set_name
    start = time.time()
    try:
        build(build_dir, rtl, PARAMETER_SETS[set_name], make_jobs)
    except BaseException as exc:  # the runner raises SystemExit or CalledProcessError on errors
        note = f"build failed ({type(exc).__name__}), see {build_dir / 'build.log'}"
        print(f"build {set_name}: {note}", flush=True)
        return {module: note for module, _ in modules}
    print(f"build {set_name}: ok in {time.time() - start:.0f} s", flush=True)
    notes = {}
    for module, limit in modules:
        work = build_dir / module
        env = dict(os.environ, PRG_STATS=str(work / STATS_FILE), PRG_MODULE=module)
        cmd = [sys.executable, str(Path(__file__).resolve()), "--child", str(build_dir), set_name, module,
               str(work / "results.xml")]
        start = time.time()
        notes[module] = None
        with open(work / "run.log", "w") as log:
            proc = subprocess.Popen(cmd, env=env, start_new_session=True, stdout=log, stderr=subprocess.STDOUT)
            try:
                proc.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                notes[module] = f"timeout after {limit} s"
        print(f"{module}@{set_name}: {time.time() - start:.0f} s", flush=True)
    return notes


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "adapter"), help="build folder")
    parser.add_argument("--rtl", default="", help="folder holding prg.f, prg_oe.f and the RTL (default: rtl/)")
    parser.add_argument("--sets", default="", help=f"parameter sets, of {', '.join(PARAMETER_SETS)} (default all)")
    parser.add_argument("--jobs", type=int, default=DEFAULT_JOBS,
                        help=f"processes at once, builds and simulations (default {DEFAULT_JOBS})")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--child", nargs=4, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        build_dir, set_name, module, results = args.child
        run_child(Path(build_dir), set_name, module, Path(results))
        return 0

    build_root = Path(args.build).resolve()
    rtl = rtl_folder(args.rtl)
    sets = [x for x in args.sets.split(",") if x] or list(PARAMETER_SETS)
    unknown = [x for x in sets if x not in PARAMETER_SETS]
    if unknown:
        print(f"unknown parameter sets: {', '.join(unknown)}; known: {', '.join(PARAMETER_SETS)}")
        return 1
    per_set = {s: [(module, limit) for module, module_sets, limit in PLAN if s in module_sets] for s in sets}
    if args.list:
        for set_name, modules in per_set.items():
            for module, _ in modules:
                for name in declared_tests(module):
                    print(f"{PREFIX}{module}.{name}@{set_name}")
        return 0

    run_start = time.time()
    missing = [tool for tool in ("verilator", "make", "g++") if shutil.which(tool) is None]
    missing += [f"{name} in {rtl}" for name in FILE_LISTS if not (rtl / name).exists()]
    for set_name, modules in per_set.items():
        for module, _ in modules:
            work = build_root / set_name / module
            work.mkdir(parents=True, exist_ok=True)
            for stale in (work / "results.xml", work / STATS_FILE):
                if stale.exists():
                    stale.unlink()

    notes = {}
    if missing:
        for set_name, modules in per_set.items():
            notes[set_name] = {module: f"missing tools: {', '.join(missing)}" for module, _ in modules}
    else:
        parallel = max(1, min(args.jobs, len(sets)))
        make_jobs = max(1, args.jobs // parallel)
        with concurrent.futures.ThreadPoolExecutor(max_workers=parallel) as pool:
            futures = {pool.submit(run_set, build_root, rtl, s, per_set[s], make_jobs): s for s in sets}
            for future in concurrent.futures.as_completed(futures):
                notes[futures[future]] = future.result()

    # RESULTS
    known = read_known_issues()
    rows = []
    figures = []
    for set_name, modules in per_set.items():
        for module, _ in modules:
            work = build_root / set_name / module
            outcome = parse_results(work / "results.xml")
            figures += [f"{line} [{set_name}]" for line in read_figures(work / STATS_FILE)]
            for name in declared_tests(module):
                full = f"{module}.{name}"
                listed = f"{full}@{set_name}" in known or full in known
                status, sim_ns, wall = outcome.get(name, ("NOT RUN", None, None))
                if status in ("FAIL", "SKIP", "NOT RUN"):
                    shown = f"KNOWN {status}" if listed else status
                else:
                    shown = "UNEXPECTED PASS" if listed else status
                note = (notes.get(set_name, {}).get(module) or "sim exited early") if status == "NOT RUN" else ""
                rows.append((PREFIX + full, set_name, shown, sim_ns, wall, note))

    width = max([len(r[0]) for r in rows] + [10])
    print()
    print(f"{'test'.ljust(width)}  {'set':8} {'result':16} {'sim us':>9} {'wall s':>7}  note")
    for full, set_name, shown, sim_ns, wall, note in rows:
        sim = f"{float(sim_ns) / 1000:.1f}" if sim_ns else "-"
        wall = f"{float(wall):.1f}" if wall else "-"
        print(f"{full.ljust(width)}  {set_name:8} {shown:16} {sim:>9} {wall:>7}  {note}")
    print(f"run time {time.time() - run_start:.0f} s")
    if figures:
        print()
        for line in figures:
            print(line)

    # A listed failure counts as neither passed nor failed, and a skip or a missing result counts as failed
    known_count = sum(row[2].startswith("KNOWN") for row in rows)
    passed = sum(row[2] in ("PASS", "UNEXPECTED PASS") for row in rows)
    failed = len(rows) - passed - known_count
    print()
    if known_count:
        print(f"{known_count} known issue{'s' if known_count != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
