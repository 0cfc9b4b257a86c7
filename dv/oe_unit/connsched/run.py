#!/usr/bin/env python3
import argparse
import re
import subprocess
import sys
import time
from pathlib import Path

BENCH_DIR = Path(__file__).resolve().parent
ROOT = BENCH_DIR.parents[2]
KNOWN_ISSUES = ROOT / "dv" / "known_issues.txt"
RTL = ["prg_oe_pkg.sv", "prg_oe_sched.sv", "prg_oe_conn_timer.sv", "prg_oe_conn.sv"]
TOP = "prg_oe_connsched_tb"
TESTS = ["grant_timing", "back_to_back", "rollback", "pending_ack", "unresolved", "ack_window",
         "receive_table", "fairness", "worst_case_wait", "random", "reset", "late_cancel_stall",
         "owed_ack", "resend_owed"]
CONFIGS = {
    "small": dict(CONNECTIONS=4),
    "default": dict(CONNECTIONS=8),
    "large": dict(CONNECTIONS=32),
}
BUILD_ARGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
              "--x-assign", "unique", "--x-initial", "unique"]
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
TEST_TIMEOUT = 900
RESULT = re.compile(r"^(small|default|large) +(\w+) +(pass|FAIL|not run)$", re.MULTILINE)


def read_known_issues():
    names = set()
    if KNOWN_ISSUES.exists():
        for line in KNOWN_ISSUES.read_text().splitlines():
            name = line.strip().split(" ")[0]
            if name.startswith("unit.connsched."):
                names.add(name)
    return names


def build(rtl, build_dir, connections, jobs, coverage):
    build_dir.mkdir(parents=True, exist_ok=True)
    command = ["verilator", *BUILD_ARGS, *(COVERAGE_ARGS if coverage else []), "-j", str(jobs), f"-I{rtl}", *[str(rtl / f) for f in RTL],
               str(BENCH_DIR / f"{TOP}.sv"), "--top-module", TOP, f"-GCONNECTIONS={connections}",
               "-Mdir", str(build_dir / "obj"), "-o", "tb"]
    log = build_dir / "build.log"
    with log.open("w") as out:
        done = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
    return done.returncode == 0, log


def run_test(build_dir, test, seed, cycles, coverage):
    log = build_dir / f"{test}.log"
    command = [str(build_dir / "obj" / "tb"), f"+test={test}", f"+seed={seed}",
               f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
    if coverage:
        command.append(f"+verilator+coverage+file+{build_dir / f'coverage_{test}.dat'}")
    if cycles:
        command.append(f"+cycles={cycles}")
    try:
        with log.open("w") as out:
            done = subprocess.run(command, stdout=out, stderr=subprocess.STDOUT, timeout=TEST_TIMEOUT)
        text = log.read_text()
        passed = done.returncode == 0 and "PASS:" in text
    except subprocess.TimeoutExpired:
        passed = False
    return passed, log


def main():
    parser = argparse.ArgumentParser(description="Unit testbench of the scheduler and the connection table")
    parser.add_argument("build", nargs="?", default=str(ROOT / "build" / "oe_unit" / "connsched"),
                        help="build folder")
    parser.add_argument("--config", choices=sorted(CONFIGS), action="append", help="size, default all")
    parser.add_argument("--test", action="append", help="test name, default all")
    parser.add_argument("--seed", type=int, default=20261221, help="random seed")
    parser.add_argument("--cycles", type=int, default=0, help="cycles of the random tests, default the bench's")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"), help="RTL folder, for example a mutated copy")
    parser.add_argument("--coverage", action="store_true", help="build with line and user coverage")
    args = parser.parse_args()

    rtl = Path(args.rtl).resolve()
    known = read_known_issues()
    outcome = []
    for name in args.config or list(CONFIGS):
        build_dir = Path(args.build).resolve() / name
        ok, log = build(rtl, build_dir, CONFIGS[name]["CONNECTIONS"], args.jobs, args.coverage)
        if not ok:
            print(f"{name}: build failed, see {log}")
            outcome.append((name, "build", "FAIL", 0.0))
            continue
        for test in TESTS:
            if args.test and test not in args.test:
                continue
            start = time.time()
            passed, log = run_test(build_dir, test, args.seed, args.cycles, args.coverage)
            state = "pass" if passed else "FAIL"
            if f"unit.connsched.{test}" in known or f"unit.connsched.{test}@{name}" in known:
                state = f"known {state}"
            outcome.append((name, test, state, time.time() - start))

    # The connection table alone, in its cocotb testbench
    if not args.test or "conn" in args.test:
        command = [sys.executable, str(BENCH_DIR / "test_conn.py"), str(Path(args.build).resolve() / "conn"),
                   "--rtl", str(rtl), "--seed", str(args.seed)] + (["--coverage"] if args.coverage else [])
        for name in args.config or []:
            command += ["--config", name]
        log = Path(args.build).resolve() / "conn.log"
        log.parent.mkdir(parents=True, exist_ok=True)
        start = time.time()
        with log.open("w") as out:
            subprocess.run(command, stdout=out, stderr=subprocess.STDOUT)
        results = RESULT.findall(log.read_text(errors="replace"))
        if not results:
            results = [("conn", "cocotb", "FAIL")]
        for name, test, state in results:
            outcome.append((name, f"conn.{test}", "pass" if state == "pass" else "FAIL", 0.0))
        conn_passed = sum(state == "pass" for *_, state in results)
        conn_failed = len(results) - conn_passed
        print(f"conn: {conn_passed} passed, {conn_failed} failed in {time.time() - start:.1f} s, see {log}")

    print()
    for name, test, state, seconds in outcome:
        print(f"{name:8} {test:26} {state:12} {seconds:6.1f} s")
    passed = sum(state == "pass" for *_, state, _ in outcome)
    known_count = sum(state.startswith("known") for *_, state, _ in outcome)
    failed = len(outcome) - passed - known_count
    if known_count:
        print(f"{known_count} known issue{'s' if known_count != 1 else ''}")
    print(f"{passed} passed, {failed} failed")
    return 0 if outcome and failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
