#!/usr/bin/env python3
"""Build the gate with Verilator and run the top-level cocotb tests.

Usage: python3 dv/run.py [--build DIR] [--only NAME,...] [--sets small,default] [--list]
"""

import argparse
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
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
    "max": {"ACCOUNTS": 64, "INSTRUMENTS": 4096, "OPEN_ORDERS": 8192},
}
DEFAULT_SETS = ("small", "default")

# Test modules in priority order, each with the parameter sets it runs on and its time limit in seconds.
PLAN = [
    ("test_smoke", ("small", "default", "max"), 600),
    ("test_random", ("small", "default"), 600),
    ("test_throughput", ("small", "default", "max"), 600),
    ("test_corners", ("small",), 600),
    ("test_stateful", ("small",), 600),
    ("test_registers", ("small", "default"), 600),
    ("test_reset", ("small",), 300),
]

SEED = 20240611
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "-O3",
]


def rtl_sources():
    files = []
    for line in (ROOT / "rtl" / "prg.f").read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith(("+", "-")):
            files.append(ROOT / line)
    return files


def build_stamp(params):
    digest = hashlib.sha256(repr((sorted(params.items()), BUILD_ARGS)).encode())
    for path in rtl_sources() + [ROOT / "rtl" / "prg.f"]:
        digest.update(path.read_bytes())
    return digest.hexdigest()


def build(build_dir, params):
    """Build unless the folder already holds a build of the same sources and parameters."""
    stamp = build_dir / "build.stamp"
    wanted = build_stamp(params)
    if stamp.exists() and stamp.read_text() == wanted and (build_dir / "prg_top").exists():
        return
    if stamp.exists():
        stamp.unlink()
    from cocotb_tools import runner as cocotb_runner

    cocotb_runner.MAX_PARALLEL_BUILD_JOBS = 2
    runner = cocotb_runner.get_runner("verilator")
    runner.build(
        sources=rtl_sources(),
        includes=[ROOT / "rtl"],
        hdl_toplevel="prg_top",
        parameters=params,
        build_args=BUILD_ARGS,
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
        log_file=build_dir / "build.log",
    )
    stamp.write_text(wanted)


def run_child(build_dir, set_name, module, results, testcase):
    from cocotb_tools import runner as cocotb_runner

    params = PARAMETER_SETS[set_name]
    runner = cocotb_runner.get_runner("verilator")
    env = {f"PRG_{k}": str(v) for k, v in params.items()}
    sys.path[:0] = [str(DV), str(TESTS)]
    runner.test(
        test_module=module,
        hdl_toplevel="prg_top",
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=Path(results).parent,
        results_xml=results,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED % 1000 + 1}"],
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


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", default=str(ROOT / "build" / "top"), help="build folder")
    parser.add_argument("--only", default="", help="comma-separated test modules or module.test names")
    parser.add_argument("--sets", default="", help="parameter sets to run: small, default (both by default), max")
    parser.add_argument("--list", action="store_true", help="list the tests and exit")
    parser.add_argument("--child", nargs=4, help=argparse.SUPPRESS)
    args = parser.parse_args()

    if args.child:
        build_dir, set_name, module, results = args.child
        testcase = os.environ.get("PRG_TESTCASE", "")
        run_child(Path(build_dir), set_name, module, Path(results), testcase)
        return 0

    build_root = Path(args.build).resolve()
    only = [x for x in args.only.split(",") if x]
    sets = [x for x in args.sets.split(",") if x] or list(DEFAULT_SETS)
    known = read_known_issues()

    jobs = []
    for module, module_sets, limit in PLAN:
        names = declared_tests(module)
        if only:
            picked = [n for n in names if module in only or f"{module}.{n}" in only]
        else:
            picked = names
        for set_name in module_sets:
            if set_name in sets and picked:
                jobs.append((module, set_name, limit, picked, len(picked) != len(names)))

    if args.list:
        for module, set_name, _, picked, _ in jobs:
            for name in picked:
                print(f"{module}.{name}@{set_name}")
        return 0

    rows = []
    failures = 0
    if not only or "model" in only:
        start = time.time()
        check = subprocess.run([sys.executable, "-m", "unittest", "-q", "model.test_gate"], cwd=DV,
                               capture_output=True, text=True, timeout=300)
        shown = "PASS" if check.returncode == 0 else "FAIL"
        failures += check.returncode != 0
        if check.returncode:
            print(check.stderr[-2000:])
        rows.append(("model.test_gate", "-", shown, None, f"{time.time() - start:.1f}", ""))
    missing = [tool for tool in ("verilator", "make", "g++") if shutil.which(tool) is None]
    built = {}
    for module, set_name, limit, picked, filtered in jobs:
        build_dir = build_root / set_name
        if set_name not in built:
            start = time.time()
            if missing:
                built[set_name] = f"missing tools: {', '.join(missing)}"
            else:
                try:
                    build(build_dir, PARAMETER_SETS[set_name])
                    built[set_name] = None
                except BaseException as exc:  # the runner raises SystemExit or CalledProcessError on errors
                    built[set_name] = f"build failed ({type(exc).__name__}), see {build_dir / 'build.log'}"
            print(f"build {set_name}: {'ok' if built[set_name] is None else built[set_name]} "
                  f"in {time.time() - start:.0f} s", flush=True)
        work = build_dir / module
        results = work / "results.xml"
        if results.exists():
            results.unlink()
        work.mkdir(parents=True, exist_ok=True)
        note = built[set_name]
        elapsed = 0.0
        if note is None:
            env = dict(os.environ)
            env["PRG_TESTCASE"] = ",".join(picked) if filtered else ""
            cmd = [sys.executable, str(Path(__file__).resolve()), "--child", str(build_dir), set_name, module,
                   str(results)]
            start = time.time()
            proc = subprocess.Popen(cmd, env=env, start_new_session=True,
                                    stdout=open(work / "run.log", "w"), stderr=subprocess.STDOUT)
            try:
                proc.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                os.killpg(proc.pid, signal.SIGKILL)
                proc.wait()
                note = f"timeout after {limit} s"
            elapsed = time.time() - start
        outcome = parse_results(results)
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
            else:
                shown = status
            rows.append((full, set_name, shown, sim_ns, wall, (note or "sim exited early") if status == "NOT RUN" else ""))
        print(f"{module}@{set_name}: {elapsed:.0f} s", flush=True)

    width = max([len(r[0]) for r in rows] + [10])
    print()
    print(f"{'test'.ljust(width)}  {'set':8} {'result':16} {'sim us':>9} {'wall s':>7}  note")
    for full, set_name, shown, sim_ns, wall, note in rows:
        sim = f"{float(sim_ns) / 1000:.1f}" if sim_ns else "-"
        wall = f"{float(wall):.1f}" if wall else "-"
        print(f"{full.ljust(width)}  {set_name:8} {shown:16} {sim:>9} {wall:>7}  {note}")
    counts = {}
    for row in rows:
        counts[row[2]] = counts.get(row[2], 0) + 1
    print("totals: " + ", ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
