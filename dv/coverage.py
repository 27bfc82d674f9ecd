#!/usr/bin/env python3
"""Line and branch coverage of the RTL, from the unit and top-level testbenches run in Verilator.

Each testbench is built once per build with line coverage (which in Verilator also counts each
arm of an if or case as a branch point), every run listed below writes its own coverage file,
and the files are merged and reported per unit. The runs repeat the seeds and plusargs of the
tests.mk files; a random initial state is Verilator's random reset with the run's seed. A
testbench that does not build or a run that fails is reported and makes the exit status
non-zero, and the figures then cover only the runs that completed.
"""

import argparse
import collections
import concurrent.futures
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]

# testbench: {build: file list}, C sources, runs as (build, seed, plusargs, random start)
UNIT_BENCHES = {
    "csr": ({"large": "dv/csr/tb_csr_large.f", "small": "dv/csr/tb_csr_small.f"}, "",
            [("large", 11, "", False), ("small", 12, "", False)]),
    "cmdq": ({"large": "dv/cmdq/tb_cmdq_large.f", "small": "dv/cmdq/tb_cmdq_small.f"}, "",
             [("large", 31, "", False), ("small", 32, "", False), ("large", 33, "", True),
              ("small", 34, "", True)]),
    "rtree": ({"large": "dv/rtree/tb_rtree_large.f", "small": "dv/rtree/tb_rtree_small.f"}, "",
              [("large", 21, "", False), ("small", 22, "", False), ("large", 23, "", True),
               ("small", 24, "", True)]),
    "pgm": ({"large": "dv/pgm/tb_pgm_large.f", "small": "dv/pgm/tb_pgm_small.f"}, "",
            [("large", 1, "", False), ("large", 2, "", False), ("small", 3, "", False),
             ("small", 4, "", False), ("small", 5, "", True), ("large", 6, "", True)]),
    "sched": ({"large": "dv/sched/sched_large.f", "small": "dv/sched/sched_small.f"}, "",
              [(b, s, "", False) for b in ("large", "small") for s in (1, 2, 3)] +
              [("large", 1, "+fair", False), ("small", 1, "+fair", False), ("large", 4, "", True)]),
    "kvdma": ({"large": "dv/kvdma/kvdma_large.f", "small": "dv/kvdma/kvdma_small.f"}, "",
              [("large", 31, "", False), ("small", 32, "", False), ("large", 35, "+rotate", False),
               ("small", 36, "+rotate", False), ("large", 33, "", True), ("small", 34, "", True)]),
    "array": ({"large": "dv/array/array_large.f", "small": "dv/array/array_small.f"},
              "dv/array/array_model.c",
              [(b, s, a, False) for b in ("large", "small")
               for s, a in ((1, ""), (2, "+reset_at=3000 +backpressure=60"),
                            (3, "+backpressure=0 +slot_delay=0"))] +
              [("small", 4, "", True), ("large", 5, "", True)]),
}

# units by file name: the longest matching prefix wins, and shared files report on their own
UNITS = ["fk_csr", "fk_cmdq", "fk_rtree", "fk_pgm", "fk_lru", "fk_sched", "fk_btc", "fk_kvdma",
         "fk_qk", "fk_smx", "fk_pv", "fk_top", "fk_fifo", "fk_ram"]


def top_runs():
    """The top-level tests and seeds of dv/top/tests.mk, read from make's own variables."""
    names = {}
    out = subprocess.run(["make", "--no-print-directory", "-s", "print-top-tests"], cwd=ROOT,
                         capture_output=True, text=True)
    for line in out.stdout.splitlines():
        key, _, value = line.partition("=")
        names[key.strip()] = value.split()
    runs = []
    for build in ("large", "small"):
        tests = names.get(f"TOP_TESTS_{build.upper()}", [])
        for test in tests:
            seed = names.get(f"TOP_SEED_{test}", ["1"])[0]
            runs.append((build, int(seed if build == "large" else "2" + seed), f"+test={test}", True))
    return runs


def run(command, log, timeout=None, env=None):
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        try:
            return subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout,
                                  env=env).returncode
        except subprocess.TimeoutExpired:
            out.write(f"\ncoverage.py: time-out after {timeout} s\n")
            return None


def build(bench, build_name, filelist, c_sources, work, jobs):
    log = work / "logs" / f"build-{bench}-{build_name}.log"
    if bench == "top":
        # the top-level builds are shared with make vl-top-BUILD, which has coverage on
        binary = ROOT / "build" / "verilator" / f"top_{build_name}_cov" / "Vtb"
        command = ["make", "--no-print-directory", f"vl-top-{build_name}", f"VL_JOBS={jobs}", "VL_COVERAGE=1"]
    else:
        binary = work / f"{bench}_{build_name}" / "Vtb"
        command = ["make", "--no-print-directory", "vl-cov-build", f"VL_COV_BIN={binary.relative_to(ROOT)}",
                   f"VL_COV_LIST={filelist}", f"VL_COV_C={c_sources}", f"VL_JOBS={jobs}", "VL_COVERAGE=1"]
    start = time.monotonic()
    code = run(command, log)
    return bench, build_name, binary if code == 0 else None, time.monotonic() - start, log


def unit_of(path):
    name = pathlib.Path(path).stem
    best = ""
    for unit in UNITS:
        if (name == unit or name.startswith(unit + "_")) and len(unit) > len(best):
            best = unit
    return best or name


# arms of if, case and ?: ; Verilator's "block" points are statement blocks, counted as lines
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}


def report(info, out):
    """Per unit: source lines hit, and branch arms taken by any instance in any run."""
    lines = collections.defaultdict(lambda: [0, 0])
    arms = {}
    current = None
    path = ""
    for line in pathlib.Path(info).read_text().splitlines():
        if line.startswith("SF:"):
            path = line[3:]
            current = unit_of(path) if path.startswith("rtl/") else None
        elif current and line.startswith("DA:"):
            count = int(line[3:].split(",")[1])
            lines[current][1] += 1
            lines[current][0] += count > 0
        elif current and line.startswith("BRDA:"):
            number, _, kind, taken = line[5:].split(",")
            if kind in BRANCH_KINDS:
                key = (current, path, number, kind)
                arms[key] = arms.get(key, False) or taken not in ("-", "0")
    branches = collections.defaultdict(lambda: [0, 0])
    for (unit, _, _, _), hit in arms.items():
        branches[unit][1] += 1
        branches[unit][0] += hit
    rows = []
    total_l = [0, 0]
    total_b = [0, 0]
    for unit in sorted(set(lines) | set(branches)):
        hl, nl = lines[unit]
        hb, nb = branches[unit]
        total_l = [total_l[0] + hl, total_l[1] + nl]
        total_b = [total_b[0] + hb, total_b[1] + nb]
        rows.append((unit, hl, nl, hb, nb))
    rows.append(("all", total_l[0], total_l[1], total_b[0], total_b[1]))
    text = [f"{'unit':10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8}"]
    for unit, hl, nl, hb, nb in rows:
        pl = 100.0 * hl / nl if nl else 0.0
        pb = 100.0 * hb / nb if nb else 0.0
        text.append(f"{unit:10} {hl:7}/{nl:<7} {pl:6.1f}% {hb:7}/{nb:<7} {pb:7.1f}%")
    out.write_text("\n".join(text) + "\n")
    return "\n".join(text)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=2, help="benches built at once")
    parser.add_argument("--build-jobs", type=int, default=2, help="C++ jobs of each build")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--benches", help="comma-separated benches (units and top); all when left out")
    parser.add_argument("--builds", default="large,small", help="comma-separated builds to run")
    parser.add_argument("--also", action="append", default=[],
                        help="a folder of coverage files from other runs to merge as well")
    args = parser.parse_args()
    os.chdir(ROOT)
    work = (ROOT / args.work).resolve()
    (work / "logs").mkdir(parents=True, exist_ok=True)
    (work / "dat").mkdir(parents=True, exist_ok=True)
    if args.benches != "none":
        for old in (work / "dat").glob("*.dat"):
            old.unlink()

    benches = dict(UNIT_BENCHES)
    benches["top"] = ({"large": "dv/top/tb_large.f", "small": "dv/top/tb_small.f"}, "dv/model/fk_model.c",
                      top_runs())
    if args.benches:
        wanted = [] if args.benches == "none" else args.benches.split(",")
        benches = {name: value for name, value in benches.items() if name in wanted}
    builds = args.builds.split(",")
    benches = {name: (lists, c_sources, [r for r in runs if r[0] in builds])
               for name, (lists, c_sources, runs) in benches.items()}

    problems = []
    binaries = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for bench, (lists, c_sources, runs) in benches.items():
            for build_name in sorted({r[0] for r in runs}):
                futures.append(pool.submit(build, bench, build_name, lists[build_name], c_sources, work,
                                           args.build_jobs))
        for future in concurrent.futures.as_completed(futures):
            bench, build_name, binary, seconds, log = future.result()
            print(f"{'built' if binary else 'BUILD FAILED':12} {bench} {build_name} ({seconds:.0f} s, {log})",
                  flush=True)
            if binary:
                binaries[(bench, build_name)] = binary
            else:
                problems.append(f"{bench} {build_name}: the Verilator build failed ({log})")

    for bench, (lists, c_sources, runs) in benches.items():
        for build_name, seed, plusargs, random_start in runs:
            binary = binaries.get((bench, build_name))
            label = f"{bench}-{build_name}-{seed}{plusargs.replace('+', '_').replace('=', '-').replace(' ', '')}"
            if not binary:
                problems.append(f"{label}: not run, its bench did not build")
                continue
            command = [str(binary), f"+verilator+seed+{seed}",
                       f"+verilator+coverage+file+{work / 'dat' / (label + '.dat')}"] + plusargs.split()
            command.append("+verilator+rand+reset+2" if random_start else "+verilator+rand+reset+0")
            log = work / "logs" / f"run-{label}.log"
            start = time.monotonic()
            code = run(command, log, args.timeout)
            status = "pass" if code == 0 else ("time-out" if code is None else "FAIL")
            print(f"{status:12} {label} ({time.monotonic() - start:.0f} s, {log})", flush=True)
            if code != 0:
                problems.append(f"{label}: {status} ({log})")

    dats = sorted(str(p) for p in (work / "dat").glob("*.dat"))
    for folder in args.also:
        dats += sorted(str(p) for p in pathlib.Path(folder).glob("*.dat"))
    if not dats:
        print("coverage.py: no coverage file was written", file=sys.stderr)
        return 1
    merged = work / "merged.dat"
    info = work / "merged.info"
    if run(["verilator_coverage", "--write", str(merged)] + dats, work / "logs" / "merge.log") != 0 or \
            run(["verilator_coverage", "--write-info", str(info), str(merged)], work / "logs" / "info.log") != 0:
        print("coverage.py: merging the coverage files failed", file=sys.stderr)
        return 1
    print(report(info, work / "summary.txt"))
    print(f"coverage.py: {len(dats)} runs merged; summary in {work / 'summary.txt'}")
    for problem in problems:
        print(f"coverage.py: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
