#!/usr/bin/env python3
"""Run every registered test target in parallel and print one summary line.

Each target's simulator runs leave status files in the target's own folder, so a target whose
build was refused is reported as a build error rather than as a failed test. Either way it
fails.
"""

import argparse
import concurrent.futures
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]


def read_list(path):
    entries = {}
    if not path.exists():
        return entries
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        name, _, reason = line.partition(" ")
        entries[name] = reason.strip()
    return entries


def read_times(path):
    """Rows of an earlier run's table of times, by target: status, wall and CPU seconds."""
    rows = {}
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        words = line.split()
        if len(words) == 4 and not line.startswith("#"):
            try:
                rows[words[0]] = (words[1], float(words[2]), float(words[3]))
            except ValueError:
                pass
    return rows


def write_times(path, rows):
    lines = ["# target, status, wall seconds, CPU seconds (user and system), most CPU first"]
    for target, (status, seconds, cpu) in sorted(rows.items(), key=lambda row: -row[1][2]):
        lines.append(f"{target} {status} {seconds:.1f} {cpu:.1f}")
    path.write_text("\n".join(lines) + "\n")


def build_refused(status_dir):
    proc = subprocess.run([sys.executable, str(ROOT / "tools" / "sim_outcome.py"), str(status_dir)],
                          capture_output=True, text=True)
    return proc.stdout.startswith("build-error")


def run_one(target, log_dir, timeout):
    log = log_dir / f"{target}.log"
    status_dir = log_dir / "status" / target
    if status_dir.exists():
        shutil.rmtree(status_dir)
    status_dir.mkdir(parents=True)
    env = dict(os.environ, SIM_STATUS_DIR=str(status_dir.resolve()))
    start = time.monotonic()
    cpu = 0.0
    with log.open("w") as out:
        proc = subprocess.Popen(["make", "--no-print-directory", target], stdout=out,
                                stderr=subprocess.STDOUT, env=env, start_new_session=True)
        # reap the target here rather than through Popen, so that the CPU time of its process
        # tree is known
        timed_out = False
        while True:
            pid, code, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if not timed_out and time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                out.write(f"\nrun_tests: time-out after {timeout} s\n")
                timed_out = True
            time.sleep(0.2)
        proc.returncode = os.waitstatus_to_exitcode(code)
        cpu = usage.ru_utime + usage.ru_stime
        status = "pass" if proc.returncode == 0 and not timed_out else "fail"
    if build_refused(status_dir):
        status = "build"
        with log.open("a") as out:
            out.write("\nrun_tests: the simulator refused to build this test\n")
    return target, status, time.monotonic() - start, cpu, log


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("targets", nargs="+")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--known", default="dv/known_failures.txt")
    parser.add_argument("--logs", default="build/logs")
    args = parser.parse_args()

    known = read_list(pathlib.Path(args.known))
    log_dir = pathlib.Path(args.logs)
    log_dir.mkdir(parents=True, exist_ok=True)

    # Targets start in the order of their CPU time in the last run, those without one first, so
    # that the run does not end waiting on one long target. The table keeps the other targets'
    # rows of earlier runs.
    times_path = log_dir / "times.txt"
    times = read_times(times_path)
    order = sorted(args.targets, key=lambda t: -times[t][2] if t in times else -float("inf"))

    results = []
    total_cpu = 0.0
    began = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, t, log_dir, args.timeout) for t in order]
        for future in concurrent.futures.as_completed(futures):
            target, status, seconds, cpu, log = future.result()
            tag = "BUILD" if status == "build" else status.upper()
            if target in known:
                tag = "XFAIL" if status != "pass" else "XPASS"
            print(f"{tag:5} {target} ({seconds:.0f} s, {cpu:.0f} s CPU, {log})", flush=True)
            results.append((target, status))
            times[target] = (status, seconds, cpu)
            total_cpu += cpu
    write_times(times_path, times)

    for target in known:
        if target not in args.targets:
            print(f"run_tests: listed known failure {target} is not a registered test", file=sys.stderr)
            return 2

    passed = sum(1 for t, s in results if s == "pass")
    failed = [t for t, s in results if s != "pass" and t not in known]
    expected = [t for t, s in results if s != "pass" and t in known]
    refused = [t for t, s in results if s == "build"]
    for target in failed:
        print(f"--- {target} ---")
        print("\n".join((log_dir / f"{target}.log").read_text().splitlines()[-25:]))
    if expected:
        print(f"known issues: {len(expected)} listed tests failed as listed in {args.known}")
    if refused:
        print(f"build errors (counted as failures): {' '.join(sorted(refused))}")
    print(f"test: {passed} passed, {len(failed)} failed, {time.monotonic() - began:.0f} s, "
          f"{total_cpu / 60:.1f} CPU minutes (user and system) with {args.jobs} jobs")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
