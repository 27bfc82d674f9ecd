#!/usr/bin/env python3
"""Line and branch coverage of the RTL, from the unit and top-level testbenches run in Verilator.

Each testbench is built once per variant (build, file list or parameters) with line coverage,
which in Verilator also counts each arm of an if or case as a branch point. Every run listed
below writes its own coverage file, and the files are merged and reported per unit and for the
whole RTL against the coverage target. The runs repeat the seeds and plusargs of the tests.mk
files, and a random initial state is Verilator's random reset with the run's seed.

Lines and branch arms named in dv/coverage/exclusions.txt leave the figures, each with its
reason. A unit below the target fails the check unless dv/coverage/misses.txt lists it with its
reason. A testbench that does not build, a run that fails (other than a test listed in
dv/known_failures.txt or a run listed in dv/coverage/known_failures.txt), a time-out, an
exclusion whose anchor is gone and an unparsed report line also fail it.

The top-level tests of dv/coverage/top_runs.txt marked for the cover points run in the
simulator, and the counts that each prints at its end are summed. A cover point of the test plan
that no passing run hits fails the check, as does a run that prints no count or an unknown name.

By default only the runs chosen for CI are made: the unit runs marked below and the top-level
runs of dv/coverage/top_runs.txt. --full makes every unit run and every top-level test of both
builds.
"""

import argparse
import collections
import concurrent.futures
import fnmatch
import os
import pathlib
import shutil
import re
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[1]
TARGET = 90.0
EXCLUSIONS = ROOT / "dv" / "coverage" / "exclusions.txt"
MISSES = ROOT / "dv" / "coverage" / "misses.txt"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
KNOWN_RUNS = ROOT / "dv" / "coverage" / "known_failures.txt"
TOP_RUNS = ROOT / "dv" / "coverage" / "top_runs.txt"
COVER_POINTS = ROOT / "dv" / "top" / "tb_top_cover.svh"


class Slots:
    """Cores shared by the builds and runs, so that together they never use more than --jobs."""

    def __init__(self, count):
        self.free = count
        self.lock = threading.Condition()

    def take(self, count):
        with self.lock:
            self.lock.wait_for(lambda: self.free >= count)
            self.free -= count

    def give(self, count):
        with self.lock:
            self.free += count
            self.lock.notify_all()


SLOTS = None


def with_slots(count, function, *arguments):
    SLOTS.take(count)
    try:
        return function(*arguments)
    finally:
        SLOTS.give(count)


class Run:
    def __init__(self, variant, seed, plusargs="", random_start=False, target="", ci=True):
        self.variant = variant
        self.seed = seed
        self.plusargs = plusargs
        self.random_start = random_start
        self.target = target
        self.ci = ci


def both(filelists):
    return {build: (filelist, "tb", "") for build, filelist in filelists.items()}


# testbench: (variants as {name: (file list, top, extra Verilator options)}, C sources, runs).
# Runs with ci=False are made by --full only. The CI runs were chosen by what each adds to the
# lines and branch arms of the others, against the CPU time of its build and run.
def ci_runs(runs, chosen):
    """Runs, with ci set only for the labels (variant-seed, as in the log names) in chosen."""
    for item in runs:
        item.ci = f"{item.variant}-{item.seed}{item.plusargs.replace('+', '_').replace('=', '-').replace(' ', '')}" \
            in chosen
    return runs


UNIT_BENCHES = {
    "csr": (both({"large": "dv/csr/tb_csr_large.f", "small": "dv/csr/tb_csr_small.f"}), "",
            ci_runs([Run("large", 11, target="test-csr"), Run("small", 12, target="test-csr")], {"small-12"})),
    "cmdq": (both({"large": "dv/cmdq/tb_cmdq_large.f", "small": "dv/cmdq/tb_cmdq_small.f"}), "",
             ci_runs([Run("large", 31), Run("small", 32), Run("large", 33, random_start=True),
                      Run("small", 34, random_start=True)], {"small-32"})),
    "rtree": (both({"large": "dv/rtree/tb_rtree_large.f", "small": "dv/rtree/tb_rtree_small.f"}), "",
              ci_runs([Run("large", 21), Run("small", 22), Run("large", 23, random_start=True),
                       Run("small", 24, random_start=True)], {"small-22"})),
    "pgm": (both({"large": "dv/pgm/tb_pgm_large.f", "small": "dv/pgm/tb_pgm_small.f"}), "",
            ci_runs([Run(b, s, "", r) for b, s, r in
                     (("large", 1, False), ("large", 2, False), ("small", 3, False), ("small", 4, False),
                      ("small", 5, True), ("large", 6, True))], {"small-5"})),
    "pgm_alloc": ({"alloc": ("dv/pgm/tb_pgm_alloc.f", "tb_pgm_alloc", "")}, "",
                  ci_runs([Run("alloc", 7, target="test-pgm"), Run("alloc", 8, target="test-pgm")], {"alloc-8"})),
    "pgm_props": ({"single": ("dv/pgm_props/tb_pgm_props.f", "tb", "-GHeldReadErrors=0"),
                   "held": ("dv/pgm_props/tb_pgm_props.f", "tb", "")}, "",
                  ci_runs([Run("single", s, target="test-pgm-props") for s in (1, 2, 3)] +
                          [Run("held", s, target="test-pgm-props-step-writes") for s in (1, 2)], {"held-2"})),
    "lru": ({"pages4": ("dv/lru/tb_lru.f", "tb", ""), "pages16": ("dv/lru/tb_lru_16.f", "tb", "")}, "",
            ci_runs([Run("pages4", 51, random_start=True, target="test-lru"),
                     Run("pages16", 52, random_start=True, target="test-lru")], {"pages4-51", "pages16-52"})),
    "ram": ({"behavioural": ("dv/ram/ram_behavioural.f", "tb", ""),
             "macros": ("dv/ram/ram_macros.f", "tb", "")}, "",
            ci_runs([Run(v, s) for v in ("behavioural", "macros") for s in (1, 2)], {"macros-2"})),
    "sched": (both({"large": "dv/sched/sched_large.f", "small": "dv/sched/sched_small.f"}), "",
              ci_runs([Run(b, s) for b in ("large", "small") for s in (1, 2, 3)] +
                      [Run(b, 1, m) for b in ("large", "small") for m in ("+fair", "+fair +batch", "+directed")] +
                      [Run("large", 4, random_start=True)], {"small-1", "small-2", "small-1_directed"})),
    "kvdma": (both({"large": "dv/kvdma/kvdma_large.f", "small": "dv/kvdma/kvdma_small.f"}), "",
              ci_runs([Run("large", 31), Run("small", 32), Run("large", 35, "+rotate"), Run("small", 36, "+rotate"),
                       Run("large", 37, "+hammer"), Run("small", 38, "+hammer"), Run("large", 39, "+batch"),
                       Run("small", 40, "+batch"), Run("large", 33, random_start=True),
                       Run("small", 34, random_start=True), Run("large", 41, "+perf", target="test-kvdma-perf"),
                       Run("small", 42, "+perf", target="test-kvdma-perf"), Run("large", 46, "+resv"),
                       Run("small", 47, "+resv")], {"large-39_batch", "large-33"})),
    "array": (both({"large": "dv/array/array_large.f", "small": "dv/array/array_small.f"}),
              "dv/array/array_model.c",
              ci_runs([Run(b, s, a) for b in ("large", "small")
                       for s, a in ((1, ""), (2, "+reset_at=3000 +backpressure=60"),
                                    (3, "+backpressure=0 +slot_delay=0"))] +
                      [Run("small", 4, random_start=True), Run("large", 5, random_start=True)], {"small-4"})),
}

# units by file name: the longest matching prefix wins, and shared files report on their own
UNITS = ["fk_csr", "fk_cmdq", "fk_rtree", "fk_pgm", "fk_lru", "fk_sched", "fk_btc", "fk_kvdma",
         "fk_qk", "fk_smx", "fk_pv", "fk_top", "fk_fifo", "fk_ram"]


def top_runs(full):
    """The top-level tests of dv/coverage/top_runs.txt, with the seeds of dv/top/tests.mk read from
    make's own variables: those run in Verilator for line and branch coverage (every test of
    both builds with full) and those run in the simulator for the cover points."""
    names = {}
    out = subprocess.run(["make", "--no-print-directory", "-s", "print-top-tests"], cwd=ROOT,
                         capture_output=True, text=True)
    if out.returncode != 0:
        raise SystemExit(f"coverage.py: make print-top-tests failed: {out.stderr.strip()}")
    for line in out.stdout.splitlines():
        key, _, value = line.partition("=")
        names[key.strip()] = value.split()
    runs = []
    for build in ("large", "small"):
        for test in names.get(f"TOP_TESTS_{build.upper()}", []):
            seed = names.get(f"TOP_SEED_{test}", ["1"])[0]
            runs.append(Run(build, int(seed if build == "large" else "2" + seed), f"+test={test}", True,
                            f"test-top-{test}-{build}"))
    if not runs:
        raise SystemExit("coverage.py: no top-level test was found")
    targets = {item.target: item for item in runs}
    lines, cover = [], []
    for name, reason in read_listed(TOP_RUNS).items():
        kind = reason.split()[0] if reason else ""
        if f"test-top-{name}" not in targets or kind not in ("lines", "cover", "both"):
            raise SystemExit(f"coverage.py: {TOP_RUNS.relative_to(ROOT)}: want 'NAME-BUILD lines|cover|both "
                             f"reason' with a top-level test, not '{name} {reason}'")
        if kind in ("lines", "both"):
            lines.append(targets[f"test-top-{name}"])
        if kind in ("cover", "both"):
            cover.append(f"test-top-{name}")
    return (runs if full else lines), cover


def test_log(target):
    """The log of make test's run of the target, when it passed and is newer than every source file of
    the design and the testbench, so that it ran on this tree."""
    log = ROOT / "build" / "logs" / f"{target}.log"
    if not log.is_file():
        return None
    stamp = log.stat().st_mtime
    for folder in ("rtl", "dv"):
        for source in (ROOT / folder).rglob("*"):
            if source.is_file() and source.stat().st_mtime > stamp:
                return None
    if not re.search(r"^tb: test \S+ \(\w+\) passed", log.read_text(errors="replace"), re.M):
        return None
    return log


def simulate_top(target, work, timeout):
    """One top-level test in the simulator, through its make target, for the cover points. With
    FK_COVER_FROM_TEST_LOGS set, the log of make test's run of the same target and seed is read
    instead where it passed on this tree, because the run would be the same."""
    log = work / "logs" / f"sim-{target}.log"
    start = time.monotonic()
    earlier = test_log(target) if os.environ.get("FK_COVER_FROM_TEST_LOGS") else None
    if earlier:
        shutil.copyfile(earlier, log)
        return target, 0, time.monotonic() - start, 0.0, log
    code, cpu = run(["make", "--no-print-directory", target], log, timeout)
    return target, code, time.monotonic() - start, cpu, log


def cover_point_names():
    """The cover points of the top-level testbench, in the order it prints them."""
    text = COVER_POINTS.read_text()
    match = re.search(r"CoverNames = (\d+);\s*string cover_name\[CoverNames\] = '\{(.*?)\};", text, re.S)
    if not match:
        raise SystemExit(f"coverage.py: no cover point list found in {COVER_POINTS.relative_to(ROOT)}")
    names = re.findall(r'"(\w+)"', match.group(2))
    if len(names) != int(match.group(1)) or len(set(names)) != len(names):
        raise SystemExit(f"coverage.py: the cover point list of {COVER_POINTS.relative_to(ROOT)} does not "
                         f"hold {match.group(1)} distinct names")
    return names


def read_cover_counts(log):
    """Cover counts printed at the end of a top-level run, {name: count}."""
    counts = {}
    for line in pathlib.Path(log).read_text(errors="replace").splitlines():
        match = re.match(r"cover: (\w+) (\d+)$", line.strip())
        if match:
            counts[match.group(1)] = counts.get(match.group(1), 0) + int(match.group(2))
    return counts


def cover_report(names, hits, runs, work):
    """Table of the cover points over the passing top-level runs; a point not hit fails."""
    text = [f"{'cover point':36} {'hits':>12} {'runs':>5}  of {runs} passing top-level runs"]
    failed = []
    for name in names:
        count, tests = hits.get(name, (0, 0))
        text.append(f"{name:36} {count:12,} {tests:5}  {'hit' if count else 'NOT HIT'}")
        if not count:
            failed.append(f"cover point {name} is not hit by any passing top-level run")
    (work / "cover_points.txt").write_text("\n".join(text) + "\n")
    return "\n".join(text), failed


def normalize(dats, folder):
    """Copies of the coverage files without the instance path and module name of each point.

    The points of one source line then have the same name in every testbench, build and
    instance, so that merging adds their counts; left as they are, the lcov report lists a
    point once per name, and its arms would be counted once per testbench.
    """
    folder.mkdir(parents=True, exist_ok=True)
    for old in folder.glob("*.dat"):
        old.unlink()
    copies = []
    for number, source in enumerate(dats):
        target = folder / f"{number:04d}-{pathlib.Path(source).name}"
        with open(source, errors="surrogateescape") as text, open(target, "w", errors="surrogateescape") as out:
            for line in text:
                if line.startswith("C '"):
                    line = re.sub("\x01h\x02[^\x01']*", "", line)
                    line = re.sub("(\x01page\x02[^/\x01']*)/[^\x01']*", r"\1", line)
                out.write(line)
        copies.append(str(target))
    return copies


def read_listed(path):
    """Entries of a list file: the first word, then the reason."""
    entries = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                entries[name] = reason.strip()
    return entries


def run(command, log, timeout=None):
    """Exit code (None after a time-out) and CPU seconds (user and system) of the command's tree."""
    with open(log, "w") as out:
        out.write(" ".join(command) + "\n")
        out.flush()
        start = time.monotonic()
        proc = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        # reaped here rather than through Popen, so that wait4 gives the CPU time
        timed_out = False
        while True:
            pid, status, usage = os.wait4(proc.pid, os.WNOHANG)
            if pid:
                break
            if timeout and not timed_out and time.monotonic() - start > timeout:
                os.killpg(proc.pid, signal.SIGKILL)
                out.write(f"\ncoverage.py: time-out after {timeout} s\n")
                timed_out = True
            time.sleep(0.2)
        proc.returncode = os.waitstatus_to_exitcode(status)
        cpu = usage.ru_utime + usage.ru_stime
        return (None if timed_out else proc.returncode), cpu


def build(bench, variant, spec, c_sources, work, jobs, reuse, optimization):
    filelist, top, options = spec
    log = work / "logs" / f"build-{bench}-{variant}.log"
    if bench == "top":
        # the top-level builds are shared with make vl-top-BUILD, which has coverage on
        binary = ROOT / "build" / "verilator" / f"top_{variant}_cov" / "Vtb"
        command = ["make", "--no-print-directory", f"vl-top-{variant}", f"VL_JOBS={jobs}", "VL_COVERAGE=1"]
    else:
        binary = work / f"{bench}_{variant}" / "Vtb"
        command = ["make", "--no-print-directory", "vl-cov-build", f"VL_COV_BIN={binary.relative_to(ROOT)}",
                   f"VL_COV_LIST={filelist}", f"VL_COV_C={c_sources}", f"VL_COV_TOP={top}",
                   f"VL_COV_OPTIONS={options}", f"VL_JOBS={jobs}", f"VL_OPT={optimization}", "VL_COVERAGE=1"]
    start = time.monotonic()
    if reuse and binary.exists():
        return bench, variant, binary, 0.0, 0.0, log
    code, cpu = run(command, log)
    return bench, variant, binary if code == 0 else None, time.monotonic() - start, cpu, log


def simulate(bench, item, binary, work, timeout):
    label = (f"{bench}-{item.variant}-{item.seed}"
             f"{item.plusargs.replace('+', '_').replace('=', '-').replace(' ', '')}")
    command = [str(binary), f"+verilator+seed+{item.seed}",
               f"+verilator+coverage+file+{work / 'dat' / (label + '.dat')}"] + item.plusargs.split()
    command.append("+verilator+rand+reset+2" if item.random_start else "+verilator+rand+reset+0")
    log = work / "logs" / f"run-{label}.log"
    start = time.monotonic()
    code, cpu = run(command, log, timeout)
    return label, code, time.monotonic() - start, cpu, log


def unit_of(path):
    name = pathlib.Path(path).stem
    best = ""
    for unit in UNITS:
        if (name == unit or name.startswith(unit + "_")) and len(unit) > len(best):
            best = unit
    return best or name


def read_exclusions(path):
    """Entries as (file pattern, first-line pattern, last-line pattern, reason), separated by ' | '."""
    entries = []
    problems = []
    for number, line in enumerate(path.read_text().splitlines() if path.exists() else [], 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 4 or not all(fields):
            problems.append(f"{path.name}:{number}: want 'files | first line | last line | reason'")
            continue
        entries.append((fields[0], re.compile(fields[1]), re.compile(fields[2]), fields[3]))
    return entries, problems


def excluded_lines(entries, sources):
    """Excluded line numbers per source file; every entry must match in some file."""
    lines = collections.defaultdict(set)
    problems = []
    for pattern, first, last, reason in entries:
        matched = False
        for source in sources:
            if not fnmatch.fnmatch(source, pattern) or not (ROOT / source).exists():
                continue
            text = (ROOT / source).read_text().splitlines()
            index = 0
            while index < len(text):
                if first.search(text[index]):
                    end = next((j for j in range(index, len(text)) if last.search(text[j])), None)
                    if end is None:
                        problems.append(f"exclusion '{first.pattern}' in {source}: no line matches "
                                        f"'{last.pattern}' after line {index + 1}")
                        break
                    lines[source].update(range(index + 1, end + 2))
                    matched = True
                    index = end
                index += 1
        if not matched:
            problems.append(f"exclusion '{first.pattern}' matches no line of {pattern} ({reason})")
    return lines, problems


# arms of if, case and ?: ; Verilator's "block" points are statement blocks, counted as lines
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
OTHER_KINDS = {"block", "line", "toggle", "expr", "user", "fsm_arc", "fsm_state"}


def parse_info(info):
    """Per source file: {line: hits} and {(line, block, kind): taken}, RTL files only."""
    line_hits = collections.defaultdict(dict)
    arms = collections.defaultdict(dict)
    problems = []
    path = ""
    for text in pathlib.Path(info).read_text().splitlines():
        if text.startswith("SF:"):
            path = text[3:]
            if os.path.isabs(path):
                try:
                    path = str(pathlib.Path(path).relative_to(ROOT))
                except ValueError:
                    pass
        elif text.startswith("DA:"):
            if path.startswith("rtl/"):
                number, count = text[3:].split(",")[:2]
                line_hits[path][int(number)] = max(line_hits[path].get(int(number), 0), int(count))
        elif text.startswith("BRDA:"):
            fields = text[5:].split(",")
            if len(fields) != 4:
                problems.append(f"unparsed report line: {text}")
                continue
            number, block, kind, taken = fields
            if kind not in BRANCH_KINDS and kind not in OTHER_KINDS:
                problems.append(f"unknown branch kind {kind}: {text}")
            elif path.startswith("rtl/") and kind in BRANCH_KINDS:
                key = (int(number), block, kind)
                arms[path][key] = arms[path].get(key, False) or taken not in ("-", "0")
        elif text.startswith(("TN:", "FN:", "FNDA:", "FNF:", "FNH:", "LF:", "LH:", "BRF:", "BRH:")) or \
                text == "end_of_record" or not text.strip():
            continue
        else:
            problems.append(f"unparsed report line: {text}")
    return line_hits, arms, problems


def report(info, work, misses):
    """Per unit: source lines hit and branch arms taken by any instance in any run, against the target."""
    line_hits, arms, problems = parse_info(info)
    entries, entry_problems = read_exclusions(EXCLUSIONS)
    problems += entry_problems
    excluded, match_problems = excluded_lines(entries, sorted(set(line_hits) | set(arms)))
    problems += match_problems

    lines = collections.defaultdict(lambda: [0, 0])
    branches = collections.defaultdict(lambda: [0, 0])
    left_out = collections.defaultdict(lambda: [0, 0])
    missed_lines = collections.defaultdict(list)
    for path, hits in line_hits.items():
        unit = unit_of(path)
        for number, count in sorted(hits.items()):
            if number in excluded[path]:
                left_out[unit][0] += 1
                continue
            lines[unit][1] += 1
            lines[unit][0] += count > 0
            if count == 0:
                missed_lines[path].append(number)
    for path, points in arms.items():
        unit = unit_of(path)
        for (number, block, kind), taken in sorted(points.items()):
            if number in excluded[path]:
                left_out[unit][1] += 1
                continue
            branches[unit][1] += 1
            branches[unit][0] += taken
            if not taken and number not in missed_lines[path]:
                missed_lines[path].append(number)

    rows = [(unit, *lines[unit], *branches[unit]) for unit in sorted(set(lines) | set(branches) | set(UNITS))]
    total = [sum(row[i] for row in rows) for i in range(1, 5)]
    rows.append(("all", *total))
    failed = []
    text = [f"{'unit':10} {'lines':>15} {'line %':>7} {'branches':>15} {'branch %':>8} "
            f"{'excluded':>9}  target {TARGET:.0f}%"]
    for unit, hl, nl, hb, nb in rows:
        pl = 100.0 * hl / nl if nl else 0.0
        pb = 100.0 * hb / nb if nb else 0.0
        low = [name for name, value, count in (("lines", pl, nl), ("branches", pb, nb))
               if count and value < TARGET]
        if not nl and not nb and unit in misses:
            verdict = f"not measured, listed in {MISSES.relative_to(ROOT)}"
        elif not nl and not nb:
            verdict = "NOT MEASURED"
            failed.append(f"{unit}: no run reached its files, and {MISSES.relative_to(ROOT)} does not list it")
        elif not low:
            verdict = "met"
        elif unit in misses:
            verdict = f"missed ({', '.join(low)}), listed in {MISSES.relative_to(ROOT)}"
        else:
            verdict = f"MISSED ({', '.join(low)})"
            failed.append(f"{unit}: {' and '.join(low)} below {TARGET:.0f}% and not listed in "
                          f"{MISSES.relative_to(ROOT)}")
        skipped = left_out[unit] if unit != "all" else [sum(v[0] for v in left_out.values()),
                                                        sum(v[1] for v in left_out.values())]
        text.append(f"{unit:10} {hl:7}/{nl:<7} {pl:6.1f}% {hb:7}/{nb:<7} {pb:7.1f}% "
                    f"{skipped[0]:4}/{skipped[1]:<4}  {verdict}")
    text.append("excluded: lines / branch arms left out by the exclusions, each with its reason in "
                f"{EXCLUSIONS.relative_to(ROOT)}")
    (work / "summary.txt").write_text("\n".join(text) + "\n")

    # uncovered lines and arms per file, for writing new cases
    with open(work / "uncovered.txt", "w") as out:
        for path in sorted(missed_lines):
            numbers = sorted(missed_lines[path])
            if numbers:
                out.write(f"{path}: {' '.join(str(n) for n in numbers)}\n")
    return "\n".join(text), failed, problems


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--work", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2,
                        help="runs at once; builds at once are this over --build-jobs")
    parser.add_argument("--build-jobs", type=int, default=2, help="C++ jobs of each build")
    parser.add_argument("--opt", default="-O0",
                        help="C++ optimization of the unit benches, whose runs are short beside their builds")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--benches", help="comma-separated benches ('units' for every unit bench, "
                        "'top', or names); all when left out")
    parser.add_argument("--builds", default="large,small",
                        help="comma-separated builds of the benches that have large and small variants")
    parser.add_argument("--reuse", action="store_true",
                        help="run the testbenches already built in the work folder without building them again")
    parser.add_argument("--also", action="append", default=[],
                        help="a folder of coverage files from other runs to merge as well")
    parser.add_argument("--annotate", action="store_true",
                        help="also write the sources annotated with their counts into the work folder")
    parser.add_argument("--full", action="store_true",
                        help="every unit run and every top-level test of both builds, not only those chosen for CI")
    args = parser.parse_args()
    os.chdir(ROOT)
    work = (ROOT / args.work).resolve()
    (work / "logs").mkdir(parents=True, exist_ok=True)
    (work / "dat").mkdir(parents=True, exist_ok=True)
    if args.benches != "none":
        for old in (work / "dat").glob("*.dat"):
            old.unlink()
    began = time.monotonic()

    # the top-level benches first, whose builds take longest
    benches = {}
    wanted = None
    if args.benches:
        wanted = set()
        for name in args.benches.split(","):
            wanted |= set(UNIT_BENCHES) if name == "units" else {name}
        unknown = wanted - set(UNIT_BENCHES) - {"top", "none"}
        if unknown:
            print(f"coverage.py: no such bench: {', '.join(sorted(unknown))}", file=sys.stderr)
            return 1
    cover_targets = []
    if wanted is None or "top" in wanted:
        line_runs, cover_targets = top_runs(args.full)
        benches["top"] = ({"large": ("dv/top/tb_large.f", "tb", ""), "small": ("dv/top/tb_small.f", "tb", "")},
                          "dv/model/fk_model.c", line_runs)
    benches.update(UNIT_BENCHES)
    if wanted is not None:
        benches = {name: value for name, value in benches.items() if name in wanted}
    builds = args.builds.split(",")
    benches = {name: (variants, c_sources,
                      [r for r in runs if (r.variant in builds or r.variant not in ("large", "small")) and
                       (r.ci or args.full)])
               for name, (variants, c_sources, runs) in benches.items()}
    benches = {name: value for name, value in benches.items() if value[2]}
    for name, (variants, c_sources, runs) in benches.items():
        for item in runs:
            item.target = item.target or f"test-{name}"

    known = read_listed(KNOWN_FAILURES)
    known_runs = read_listed(KNOWN_RUNS)
    misses = read_listed(MISSES)
    problems = []
    expected = []
    cpu = collections.Counter()
    cover_names = cover_point_names() if cover_targets else []
    cover_hits = {}
    cover_runs = 0

    # builds, and each bench's runs as soon as its build is there; the builds take --build-jobs
    # cores each, so fewer of them run at once than runs
    global SLOTS
    build_jobs = max(1, min(args.build_jobs, args.jobs))
    SLOTS = Slots(args.jobs)
    build_pool = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // build_jobs))
    run_pool = concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs)
    pending = set()

    # the simulator runs of the cover points share the cores with the first builds
    for target in cover_targets:
        task = run_pool.submit(with_slots, 1, simulate_top, target, work, args.timeout)
        task.cover = True
        pending.add(task)
    for bench, (variants, c_sources, runs) in benches.items():
        for variant in sorted({r.variant for r in runs}):
            pending.add(build_pool.submit(with_slots, build_jobs, build, bench, variant, variants[variant],
                                          c_sources, work, build_jobs, args.reuse, args.opt))
    while pending:
        done, pending = concurrent.futures.wait(pending, return_when=concurrent.futures.FIRST_COMPLETED)
        for future in done:
            result = future.result()
            if getattr(future, "cover", False):
                target, code, seconds, used, log = result
                cpu["cover runs"] += used
                status = "pass" if code == 0 else ("time-out" if code is None else "FAIL")
                if code == 0:
                    counts = read_cover_counts(log)
                    unknown = sorted(set(counts) - set(cover_names))
                    if not counts or unknown:
                        problems.append(f"{target}: " + (f"unknown cover points {', '.join(unknown)}" if unknown
                                                         else "no cover count printed") + f" ({log})")
                    cover_runs += 1
                    for name, count in counts.items():
                        total, tests = cover_hits.get(name, (0, 0))
                        cover_hits[name] = (total + count, tests + (count > 0))
                elif target in known:
                    status = "xfail"
                    expected.append(f"{target}: a listed known failure, its cover points are not counted")
                else:
                    problems.append(f"{target}: {status} in the simulator ({log})")
                print(f"{status:12} {target} in the simulator ({seconds:.0f} s, {used:.0f} CPU s, {log})",
                      flush=True)
            elif len(result) == 6:
                bench, variant, binary, seconds, used, log = result
                cpu["builds"] += used
                print(f"{'built' if binary else 'BUILD FAILED':12} {bench} {variant} ({seconds:.0f} s, "
                      f"{used:.0f} CPU s, {log})", flush=True)
                runs = [r for r in benches[bench][2] if r.variant == variant]
                if not binary:
                    problems.append(f"{bench} {variant}: the Verilator build failed ({log})")
                    problems += [f"{bench} {variant} seed {r.seed}: not run, its bench did not build" for r in runs]
                    continue
                for item in runs:
                    task = run_pool.submit(with_slots, 1, simulate, bench, item, binary, work, args.timeout)
                    task.item = item
                    task.bench = bench
                    pending.add(task)
            else:
                label, code, seconds, used, log = result
                cpu["runs"] += used
                item = future.item
                status = "pass" if code == 0 else ("time-out" if code is None else "FAIL")
                if code != 0 and item.target in known:
                    status = "xfail"
                    expected.append(f"{label}: {item.target} is a listed known failure")
                elif code != 0 and label in known_runs:
                    status = "xfail"
                    expected.append(f"{label}: listed in {KNOWN_RUNS.relative_to(ROOT)}")
                elif code != 0:
                    problems.append(f"{label}: {status} ({log})")
                elif item.target in known or label in known_runs:
                    status = "xpass"
                    expected.append(f"{label}: listed as failing, but passed")
                if code != 0:
                    # a failing run counts no coverage
                    (work / "dat" / f"{label}.dat").unlink(missing_ok=True)
                print(f"{status:12} {label} ({seconds:.0f} s, {used:.0f} CPU s, {log})", flush=True)
    build_pool.shutdown()
    run_pool.shutdown()

    dats = sorted(str(p) for p in (work / "dat").glob("*.dat"))
    for folder in args.also:
        dats += sorted(str(p) for p in pathlib.Path(folder).glob("*.dat"))
    if not dats:
        print("coverage.py: no coverage file was written", file=sys.stderr)
        return 1
    dats = normalize(dats, work / "normalized")
    merged = work / "merged.dat"
    info = work / "merged.info"
    for command, name in ((["verilator_coverage", "--write", str(merged)] + dats, "merge"),
                          (["verilator_coverage", "--write-info", str(info), str(merged)], "info")):
        code, used = run(command, work / "logs" / f"{name}.log")
        cpu["merge"] += used
        if code != 0:
            print(f"coverage.py: merging the coverage files failed ({work / 'logs' / name}.log)", file=sys.stderr)
            return 1
    if args.annotate:
        run(["verilator_coverage", "--annotate", str(work / "annotated"), "--annotate-min", "1", str(merged)],
            work / "logs" / "annotate.log")
    text, failed, report_problems = report(info, work, misses)
    print(text)
    if cover_names:
        cover_text, cover_failed = cover_report(cover_names, cover_hits, cover_runs, work)
        print(cover_text)
        failed += cover_failed
    print(f"coverage.py: {len(dats)} runs merged in {time.monotonic() - began:.0f} s, "
          f"{sum(cpu.values()) / 60:.1f} CPU minutes (Verilator builds {cpu['builds'] / 60:.1f}, their runs "
          f"{cpu['runs'] / 60:.1f}, simulator runs of the cover points {cpu['cover runs'] / 60:.1f}, merge "
          f"{cpu['merge'] / 60:.1f}); summary in {work / 'summary.txt'}, uncovered lines in {work / 'uncovered.txt'}")
    for line in expected:
        print(f"coverage.py: {line}")
    for problem in problems + report_problems + failed:
        print(f"coverage.py: {problem}")
    return 1 if problems or report_problems or failed else 0


if __name__ == "__main__":
    sys.exit(main())
