#!/usr/bin/env python3
"""Run top-level tests in Verilator and in the simulator and compare their pass or fail.

A Verilator run passes when it exits 0 and prints the testbench's pass line; a time-out is a
failure. The exit status is 1 when a result differs and the difference is not listed in --known,
or when a listed difference no longer occurs.
"""

import argparse
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

MESSAGE = re.compile(r"%Error|%Fatal|%Warning-USERFATAL|Error:|error:|Assertion failed|watchdog|time-out|refused")


def first_message(log):
    if not log.exists():
        return "no log"
    for line in log.read_text(errors="replace").splitlines():
        if MESSAGE.search(line) and not line.startswith("make"):
            return line.strip()[:160]
    return ""


def run_verilator(name, build, log_dir, timeout):
    target = f"vl-test-top-{name}-{build}"
    log = log_dir / f"{target}.log"
    start = time.monotonic()
    with log.open("w") as out:
        try:
            proc = subprocess.run(["make", "--no-print-directory", target], stdout=out,
                                  stderr=subprocess.STDOUT, timeout=timeout, cwd=ROOT)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            out.write(f"\nvl_compare: time-out after {timeout} s\n")
            code = None
    text = log.read_text(errors="replace")
    passed = code == 0 and f"tb: test {name} ({build}) passed" in text
    status = "pass" if passed else ("time-out" if code is None else "fail")
    return status, time.monotonic() - start, log


def run_simulator(name, build, log_dir, timeout):
    target, status, seconds, log = run_tests.run_one(f"test-top-{name}-{build}", log_dir, timeout)
    return status, seconds, log


def run_test(name, build, log_dir, timeout, simulator):
    verilator = run_verilator(name, build, log_dir, timeout)
    sim = run_simulator(name, build, log_dir, timeout) if simulator else ("not run", 0.0, None)
    return name, sim, verilator


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", required=True, choices=["large", "small"])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--no-simulator", action="store_true", help="run the Verilator side only")
    parser.add_argument("--known", default="dv/top/vl_known_differences.txt")
    parser.add_argument("--logs", default="build/verilator/runs")
    parser.add_argument("--table", default=None)
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()
    os.chdir(ROOT)

    log_dir = (ROOT / args.logs / args.build).resolve()
    log_dir.mkdir(parents=True, exist_ok=True)
    known = run_tests.read_list(ROOT / args.known)
    simulator = not args.no_simulator

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_test, name, args.build, log_dir, args.timeout, simulator)
                   for name in args.tests]
        for future in concurrent.futures.as_completed(futures):
            name, sim, verilator = future.result()
            results[name] = (sim, verilator)
            print(f"{verilator[0]:8} vl-test-top-{name}-{args.build} ({verilator[1]:.0f} s)"
                  + (f", simulator {sim[0]} ({sim[1]:.0f} s)" if simulator else ""), flush=True)

    rows = [f"{'test':14} {'simulator':9} {'verilator':9} {'result':8} first Verilator message"]
    unexpected = []
    for name in args.tests:
        sim, verilator = results[name]
        key = f"vl-test-top-{name}-{args.build}"
        if not simulator:
            verdict = "-"
        elif sim[0] == verilator[0]:
            verdict = "same"
        else:
            verdict = "known" if key in known else "DIFFERS"
            if key not in known:
                unexpected.append(key)
        message = first_message(verilator[2]) if verilator[0] != "pass" else ""
        rows.append(f"{name:14} {sim[0]:9} {verilator[0]:9} {verdict:8} {message}")
    if simulator:
        for key in known:
            name = key.removeprefix("vl-test-top-").removesuffix(f"-{args.build}")
            if key.endswith(f"-{args.build}") and name in results and results[name][0][0] == results[name][1][0]:
                unexpected.append(f"{key} is listed in {args.known} but no longer differs")

    table = "\n".join(rows) + "\n"
    sim_pass = sum(1 for s, v in results.values() if s[0] == "pass")
    vl_pass = sum(1 for s, v in results.values() if v[0] == "pass")
    table += f"{len(results)} tests, {vl_pass} pass in Verilator" + \
        (f", {sim_pass} in the simulator" if simulator else "") + "\n"
    print(table, end="")
    if args.table:
        pathlib.Path(args.table).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(args.table).write_text(table)
    for line in unexpected:
        print(f"vl_compare: {line}", file=sys.stderr)
    return 1 if unexpected else 0


if __name__ == "__main__":
    sys.exit(main())
