#!/usr/bin/env python3
"""Run the unit testbenches of the order-entry engine and count their results.

Usage: python3 dv/oe_unit/run.py [--build DIR] [--jobs N] [--only BENCH,...] [--rtl DIR] [--coverage]
"""

import argparse
import concurrent.futures
import re
import subprocess
import sys
from pathlib import Path

UNIT_DIR = Path(__file__).resolve().parent
ROOT = UNIT_DIR.parent.parent
COUNT = re.compile(r"^(\d+) passed, (\d+) failed$", re.MULTILINE)
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# txbuf is a plain SystemVerilog bench: one run per size, passed when it prints PASS and exits 0
TXBUF_SIZES = {"small": (4, 2048), "default": (8, 4096), "large": (32, 16384)}
TXBUF_CYCLES = 60000
TXBUF_SEED = 20240611
TXBUF_RTL = ["prg_oe_pkg.sv", "prg_ram_read_select.sv", "prg_ram_1r1w.sv", "prg_oe_txbuf_walk.sv", "prg_oe_txbuf.sv"]

# The cocotb benches count their own tests and end with "N passed, N failed"
SCRIPTS = {
    "txframe": ["dv/oe_unit/txframe/test_txframe.py"],
    "rxpath": ["dv/oe_unit/rxpath/run.py"],
    "connsched": ["dv/oe_unit/connsched/run.py"],
}


def bench_folder(build, name, coverage):
    return build / (f"{name}-coverage" if coverage else name)


def run_txbuf(size, build, rtl, coverage):
    connections, send_buffer = TXBUF_SIZES[size]
    folder = bench_folder(build, "txbuf", coverage) / size
    folder.mkdir(parents=True, exist_ok=True)
    data = folder / "coverage.dat"
    data.unlink(missing_ok=True)
    sources = [str(rtl / name) for name in TXBUF_RTL] + [str(UNIT_DIR / "txbuf" / "prg_oe_txbuf_tb.sv")]
    compile_command = ["verilator", "--binary", "--assert", "--timing", "-Wno-fatal", "-Werror-USERFATAL",
                       f"-I{rtl}", "--Mdir", str(folder), "-o", "bench", "--top-module", "prg_oe_txbuf_tb",
                       f"-GCONNECTIONS={connections}", f"-GSEND_BUFFER={send_buffer}", "-CFLAGS", "-O1",
                       *(COVERAGE_ARGS if coverage else []), *sources]
    data_plusargs = [f"+verilator+coverage+file+{data}"] if coverage else []
    log = folder / "log.txt"
    with log.open("w") as output:
        built = subprocess.run(compile_command, stdout=output, stderr=subprocess.STDOUT).returncode == 0
        if built:
            result = subprocess.run([str(folder / "bench"), f"+seed={TXBUF_SEED}", f"+cycles={TXBUF_CYCLES}",
                                     *data_plusargs], stdout=output, stderr=subprocess.STDOUT)
    text = log.read_text(errors="replace")
    passed = built and result.returncode == 0 and re.search(r"^PASS: ", text, re.MULTILINE) is not None
    summary = f"txbuf {size}: {'pass' if passed else 'FAIL (see ' + str(log) + ')'}"
    return summary, int(passed), int(not passed)


def run_script(name, build, rtl, coverage):
    folder = bench_folder(build, name, coverage)
    folder.mkdir(parents=True, exist_ok=True)
    command = [sys.executable, *SCRIPTS[name], str(folder), "--rtl", str(rtl)] + (["--coverage"] if coverage else [])
    log = folder / "log.txt"
    with log.open("w") as output:
        status = subprocess.run(command, cwd=ROOT, stdout=output, stderr=subprocess.STDOUT).returncode
    text = log.read_text(errors="replace")
    counts = COUNT.findall(text)
    if not counts:
        return f"{name}: no count printed, exit {status} (see {log})", 0, 1
    passed, failed = (int(value) for value in counts[-1])
    if status != 0 and failed == 0:
        failed = 1
    return f"{name}: {passed} passed, {failed} failed", passed, failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "oe_unit"))
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--only", help="benches to run: txbuf, txframe, rxpath, connsched")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"))
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and user coverage and write one data file per simulation")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    rtl = Path(args.rtl).resolve()
    wanted = args.only.split(",") if args.only else ["txbuf", *SCRIPTS]
    if args.coverage:
        # Each bench starts from no data, so nothing left by an older run is merged
        for name in wanted:
            for stale in bench_folder(build, name, True).rglob("coverage*.dat"):
                stale.unlink()
    jobs = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        if "txbuf" in wanted:
            jobs += [pool.submit(run_txbuf, size, build, rtl, args.coverage) for size in TXBUF_SIZES]
        jobs += [pool.submit(run_script, name, build, rtl, args.coverage) for name in SCRIPTS if name in wanted]
        passed = failed = 0
        for job in jobs:
            summary, job_passed, job_failed = job.result()
            print(summary, flush=True)
            passed += job_passed
            failed += job_failed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
