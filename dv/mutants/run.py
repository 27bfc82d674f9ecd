#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the tree and run its test against the copy.

Each row gets its own copy under build/mutants/<id>/ (the whole tree but build/ and .git),
with the row's line replaced. The copy's RTL is first parsed by slang. The test then runs
inside the copy with one seed of one build through the mutant-sim target of
dv/mutants/tests.mk, and every simulator run leaves a status file that tells whether its
build was refused (tools/sim_outcome.py reads them). A copy that slang or the simulator's
build refuses is a build error, never a kill. A run that built and exited non-zero is a
kill, an exit of 0 a survivor, and a wall-clock time-out or a run with no status neither.
With --escalate a survivor is run again against the unit's whole test target. With --prune
the rows that do not build or whose line is gone leave the table, and removed.csv beside
it records each with its reason.
"""

import argparse
import collections
import concurrent.futures
import csv
import io
import os
import pathlib
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# one seed of one build of each unit's test target, taken from the first run of its tests.mk
QUICK_RUNS = {
    "test-csr": {"filelist": "dv/csr/tb_csr_large.f", "c": "", "seed": 11, "args": ""},
    "test-cmdq": {"filelist": "dv/cmdq/tb_cmdq_large.f", "c": "", "seed": 31, "args": ""},
    "test-rtree": {"filelist": "dv/rtree/tb_rtree_large.f", "c": "", "seed": 21, "args": ""},
    "test-pgm": {"filelist": "dv/pgm/tb_pgm_large.f", "c": "", "seed": 1, "args": ""},
    "test-sched": {"filelist": "dv/sched/sched_large.f", "c": "", "seed": 1, "args": ""},
    "test-kvdma": {"filelist": "dv/kvdma/kvdma_large.f", "c": "", "seed": 31, "args": ""},
    "test-array": {"filelist": "dv/array/array_large.f", "c": "dv/array/array_model.c", "seed": 1, "args": ""},
}

KILLED = "killed"
SURVIVED = "survived"
BUILD_ERROR = "build-error"
TIME_OUT = "time-out"
LINE_GONE = "line-gone"
NO_RUN = "no-run"


def read_table(path):
    with open(path, newline="") as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(io.StringIO("".join(lines))))


def waived(row):
    return row["note"].strip().lower().startswith("waived:")


LOG_HEAD = 4 << 20
LOG_TAIL = 256 << 10


def pump(stream, out):
    """Copy a run's output to its log, keeping the first LOG_HEAD and last LOG_TAIL bytes.

    A planted fault can make a testbench report every cycle, which fills gigabytes.
    """
    written = 0
    left_out = 0
    tail = collections.deque()
    tail_size = 0
    for chunk in iter(lambda: stream.read(65536), b""):
        if written < LOG_HEAD:
            part = chunk[:LOG_HEAD - written]
            out.write(part)
            written += len(part)
            chunk = chunk[len(part):]
        if chunk:
            tail.append(chunk)
            tail_size += len(chunk)
            while tail_size - len(tail[0]) >= LOG_TAIL:
                tail_size -= len(tail[0])
                left_out += len(tail.popleft())
    if left_out:
        out.write(f"\n[run.py: {left_out} bytes of output left out]\n".encode())
    for chunk in tail:
        out.write(chunk)


def run_command(command, cwd, log, timeout, env=None):
    """Run a command in its own process group; return its exit code, or None on a time-out."""
    with open(log, "ab") as out:
        out.write(f"$ {' '.join(command)}\n".encode())
        out.flush()
        proc = subprocess.Popen(command, cwd=cwd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                start_new_session=True, env=env)
        reader = threading.Thread(target=pump, args=(proc.stdout, out))
        reader.start()
        try:
            code = proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            code = None
        reader.join()
        if code is None:
            out.write(f"\nrun.py: wall-clock time-out after {timeout} s\n".encode())
        return code


def evidence(log, offset):
    """First line of the run's output that reads as a failure, for the results file."""
    with open(log, "rb") as handle:
        handle.seek(offset)
        text = handle.read(LOG_HEAD + LOG_TAIL + 4096).decode(errors="replace")
    lines = [" ".join(line.split()) for line in text.splitlines()]
    for words in (("error:", "watchdog", "failed"), ("error", "fail", "mismatch", "expected")):
        for line in lines:
            if any(word in line.lower() for word in words):
                return line[:160]
    return ""


def copy_tree(dest, rev):
    """The work tree's known files but build/, or with a revision the files of that commit."""
    if dest.exists():
        shutil.rmtree(dest)
    if rev:
        dest.mkdir(parents=True)
        archive = subprocess.run(["git", "archive", "--format=tar", rev], cwd=ROOT, check=True,
                                 capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", str(dest)], input=archive, check=True)
        # the mutant-sim target may not be committed yet at that revision
        (dest / "dv" / "mutants").mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / "dv" / "mutants" / "tests.mk", dest / "dv" / "mutants" / "tests.mk")
        return

    # only the files git knows, so that scratch files other runs create and delete in the
    # tree meanwhile are never copied; a file deleted after the listing is skipped
    listing = subprocess.run(["git", "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
                             cwd=ROOT, check=True, capture_output=True).stdout
    for name in listing.decode().split("\0"):
        if not name or name.startswith("build/") or "__pycache__" in name:
            continue
        target = dest / name
        target.parent.mkdir(parents=True, exist_ok=True)
        try:
            shutil.copy2(ROOT / name, target, follow_symlinks=False)
        except FileNotFoundError:
            pass


def source_lines(path, rev):
    if rev:
        proc = subprocess.run(["git", "show", f"{rev}:{path}"], cwd=ROOT, capture_output=True, text=True)
        return proc.stdout.splitlines(keepends=True) if proc.returncode == 0 else []
    source = ROOT / path
    return source.read_text().splitlines(keepends=True) if source.exists() else []


def simulate(command, copy, log, timeout, status_dir):
    """Run a make target whose simulator runs leave status files; return (exit code, outcome, detail)."""
    if status_dir.exists():
        shutil.rmtree(status_dir)
    status_dir.mkdir(parents=True)
    env = dict(os.environ, SIM_STATUS_DIR=str(status_dir))
    code = run_command(command, copy, log, timeout, env)
    proc = subprocess.run([sys.executable, str(ROOT / "tools" / "sim_outcome.py"), str(status_dir)],
                          capture_output=True, text=True)
    word, _, detail = proc.stdout.strip().partition(" ")
    if proc.returncode != 0 or not word:
        word, detail = "unknown", f"status files could not be read: {proc.stderr.strip()[:120]}"
    return code, word, detail


def judge(code, word, detail, stage, log, offset):
    """Result of one run: a build error or a run without status is never a kill."""
    if word == "build-error":
        return {"result": BUILD_ERROR, "stage": f"{stage}, build", "evidence": (detail + "; " + evidence(log, offset))[:160]}
    if code is None:
        return {"result": TIME_OUT, "stage": stage}
    if word != "ran":
        return {"result": NO_RUN, "stage": stage, "evidence": (f"simulator status {word} {detail}".strip() + "; " + evidence(log, offset))[:160]}
    if code == 0:
        return {"result": SURVIVED, "stage": stage}
    return {"result": KILLED, "stage": stage, "evidence": evidence(log, offset)}


def rtl_filelist(copy, filelist, out):
    """The design part of a testbench's file list: every line that does not name dv/."""
    kept = [line for line in (copy / filelist).read_text().splitlines()
            if line.strip() and not line.strip().startswith("dv/")]
    out.write_text("\n".join(kept) + "\n")


def run_row(row, args):
    ident = row["id"]
    work = pathlib.Path(args.work).resolve()
    copy = work / ident
    log = work / "logs" / f"{ident}.log"
    log.parent.mkdir(parents=True, exist_ok=True)
    log.write_text(f"mutant {ident}: {row['file']}:{row['line']} ({row['operator']})\n")
    start = time.monotonic()
    result = {"id": ident, "stage": "", "evidence": "", "seconds": 0.0}

    lines = source_lines(row["file"], args.rev)
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        result.update(result=LINE_GONE, evidence=f"{row['file']}:{number} no longer reads as the old text")
        return result

    test = row["test"]
    if test not in QUICK_RUNS:
        result.update(result=BUILD_ERROR, evidence=f"no run is defined for {test}")
        return result
    quick = QUICK_RUNS[test]

    copy_tree(copy, args.rev)
    target = copy / row["file"]
    old_line = lines[number - 1]
    indent = old_line[:len(old_line) - len(old_line.lstrip())]
    ending = "\n" if old_line.endswith("\n") else ""
    lines[number - 1] = indent + row["new"] + ending
    target.write_text("".join(lines))

    # build: parse and elaborate the design files of the test's file list
    design_list = copy / "build" / "mutant_design.f"
    design_list.parent.mkdir(parents=True, exist_ok=True)
    rtl_filelist(copy, quick["filelist"], design_list)
    slang = os.environ.get("SLANG", "slang")
    code = run_command([slang, "-q", "-f", str(design_list)], copy, log, args.timeout)
    if code != 0:
        result.update(result=BUILD_ERROR if code is not None else TIME_OUT, stage="build",
                      evidence=evidence(log, 0))
        finish(copy, args, result, start)
        return result

    status_root = work / "status" / ident
    offset = log.stat().st_size
    command = ["make", "--no-print-directory", "mutant-sim", f"MUTANT_FILELIST={quick['filelist']}",
               f"MUTANT_C={quick['c']}", f"MUTANT_SEED={quick['seed']}", f"MUTANT_ARGS={quick['args']}"]
    code, word, detail = simulate(command, copy, log, args.timeout, status_root / "seed")
    outcome = judge(code, word, detail, f"seed {quick['seed']}", log, offset)
    if outcome["result"] == SURVIVED and args.escalate:
        offset = log.stat().st_size
        code, word, detail = simulate(["make", "--no-print-directory", test], copy, log, args.full_timeout,
                                      status_root / "whole")
        outcome = judge(code, word, detail, f"whole {test}", log, offset)
    result.update(outcome)
    finish(copy, args, result, start)
    return result


def finish(copy, args, result, start):
    result["seconds"] = time.monotonic() - start
    if not args.keep:
        shutil.rmtree(copy, ignore_errors=True)


def commit_name(rev):
    proc = subprocess.run(["git", "rev-parse", "--short=12", rev or "HEAD"], cwd=ROOT, capture_output=True, text=True)
    name = proc.stdout.strip() if proc.returncode == 0 else "unknown"
    if rev:
        return f"{name} (files of the commit)"
    dirty = subprocess.run(["git", "status", "--porcelain", "--untracked-files=no"], cwd=ROOT,
                           capture_output=True, text=True).stdout.strip()
    return name + (" with uncommitted changes" if dirty else "")


def write_results(path, rows, results, args):
    by_id = {r["id"]: r for r in results}
    out = []
    out.append("# Results of the mutant table: deliberate test bugs planted in copies of the RTL.")
    flags = "".join(f" {flag}" for flag, on in (("--escalate", args.escalate), ("--prune", args.prune)) if on)
    out.append(f"# Generated by dv/mutants/run.py{flags} at commit {commit_name(args.rev)}.")
    out.append("# A run is one seed of one build (stage 'seed N'); with --escalate a survivor of it is run")
    out.append("# again against the unit's whole test target (stage 'whole TARGET'). A build error (slang or")
    out.append("# the simulator's build refused the copy), a line gone, a time-out and a run that left no")
    out.append("# simulator status are not kills.")
    out.append("")
    header = f"{'id':4} {'unit':9} {'class':8} {'operator':10} {'test':11} {'result':11} {'stage':17} {'time':>5}  evidence"
    out.append(header)
    for row in rows:
        r = by_id[row["id"]]
        tag = r["result"] + ("*" if waived(row) and r["result"] != KILLED else "")
        out.append(f"{row['id']:4} {row['unit']:9} {row['class']:8} {row['operator']:10} {row['test']:11} "
                   f"{tag:11} {r['stage']:17} {r['seconds']:5.0f}  {r['evidence']}")
    out.append("")
    out.append("# per unit: killed / survived / other (build error, time-out, line gone, no run); * marks a waived row")
    units = sorted({row["unit"] for row in rows})
    for unit in units:
        mine = [by_id[row["id"]]["result"] for row in rows if row["unit"] == unit]
        killed = mine.count(KILLED)
        survived = mine.count(SURVIVED)
        out.append(f"{unit:9} {killed:3} killed {survived:3} survived {len(mine) - killed - survived:3} other")
    total = [r["result"] for r in results]
    out.append(f"{'all':9} {total.count(KILLED):3} killed {total.count(SURVIVED):3} survived "
               f"{len(total) - total.count(KILLED) - total.count(SURVIVED):3} other")
    pathlib.Path(path).parent.mkdir(parents=True, exist_ok=True)
    pathlib.Path(path).write_text("\n".join(out) + "\n")


def prune(table, rows, results, removed_path):
    """Take the rows that do not build or whose line is gone out of the table, with their reason."""
    by_id = {r["id"]: r for r in results}
    leaving = [row for row in rows if by_id.get(row["id"], {}).get("result") in (BUILD_ERROR, LINE_GONE)]
    if not leaving:
        return []
    ids = {row["id"] for row in leaving}
    kept = []
    for line in pathlib.Path(table).read_text().splitlines(keepends=True):
        if not line.startswith("#") and line.split(",", 1)[0] in ids:
            continue
        kept.append(line)
    pathlib.Path(table).write_text("".join(kept))
    path = pathlib.Path(removed_path)
    new_file = not path.exists()
    with path.open("a", newline="") as handle:
        if new_file:
            handle.write("# Rows taken out of the mutant table by dv/mutants/run.py --prune, because they do not\n")
            handle.write("# build or their line is gone. They are deliberate test bugs like the rest of the table.\n")
        writer = csv.writer(handle, lineterminator="\n")
        if new_file:
            writer.writerow(["id", "unit", "file", "line", "old", "new", "test", "reason"])
        for row in leaving:
            r = by_id[row["id"]]
            reason = ("does not build" if r["result"] == BUILD_ERROR else "line gone") + \
                f" at commit {commit_name(None)}: {r['evidence']}"
            writer.writerow([row["id"], row["unit"], row["file"], row["line"], row["old"], row["new"],
                             row["test"], reason])
    return sorted(ids)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--table", default="dv/mutants/table.csv")
    parser.add_argument("--ids", help="comma-separated row ids; all rows when left out")
    parser.add_argument("--units", help="comma-separated units whose rows run; all rows when left out")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one run, in seconds")
    parser.add_argument("--full-timeout", type=int, default=1500)
    parser.add_argument("--escalate", action="store_true",
                        help="run a survivor of the single seed against the unit's whole test target")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--results", default="build/mutants/results.txt")
    parser.add_argument("--rev", help="plant the mutants in the files of this commit, not the work tree")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy of the tree")
    parser.add_argument("--prune", action="store_true",
                        help="take rows that do not build or whose line is gone out of the table")
    parser.add_argument("--removed", default="dv/mutants/removed.csv")
    args = parser.parse_args()
    os.chdir(ROOT)

    rows = read_table(args.table)
    if not rows:
        print(f"run.py: no rows in {args.table}", file=sys.stderr)
        return 1
    waivers = [row["id"] for row in rows if waived(row)]
    if len(waivers) > 2:
        print(f"run.py: {len(waivers)} waived rows ({', '.join(waivers)}); at most two are allowed", file=sys.stderr)
        return 1
    if args.units:
        units = args.units.split(",")
        unknown = [unit for unit in units if unit not in {row["unit"] for row in rows}]
        if unknown:
            print(f"run.py: units with no row: {unknown}", file=sys.stderr)
            return 1
        rows = [row for row in rows if row["unit"] in units]
    if args.ids:
        wanted = args.ids.split(",")
        missing = [ident for ident in wanted if ident not in {row["id"] for row in rows}]
        if missing:
            print(f"run.py: no such rows: {missing}", file=sys.stderr)
            return 1
        rows = [row for row in rows if row["id"] in wanted]

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_row, row, args): row for row in rows}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            result = future.result()
            results.append(result)
            print(f"{result['result']:11} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"({result['stage'] or '-'}, {result['seconds']:.0f} s)", flush=True)
    write_results(args.results, rows, results, args)
    print(f"run.py: results in {args.results}")
    if args.prune:
        if args.rev:
            print("run.py: --prune works on the work tree's table, not with --rev", file=sys.stderr)
            return 1
        gone = prune(args.table, rows, results, args.removed)
        if gone:
            print(f"run.py: {', '.join(gone)} left the table; reasons in {args.removed}")

    bad = [r for r in results if r["result"] != KILLED
           and not any(row["id"] == r["id"] and waived(row) for row in rows)]
    for r in sorted(bad, key=lambda r: r["id"]):
        print(f"run.py: {r['id']} {r['result']} {r['evidence']}")
        if r["result"] in (BUILD_ERROR, LINE_GONE) and not args.prune:
            print(f"run.py: {r['id']} leaves the table by its rule; run again with --prune to record it")
    print(f"run.py: {len(results) - len(bad)} of {len(results)} rows killed or waived")
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
