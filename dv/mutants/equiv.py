#!/usr/bin/env python3
"""Prove waived mutants equivalent to the RTL with eqy.

For each named row of the mutant table the row's file is copied into the work folder with the
row's line replaced, and formal/eqy/<id>.eqy is run from the top of the tree with @MUTANT@
standing for that copy. A row passes only when eqy ends with PASS. A line that no longer
holds the row's old text, a missing tool or job, an error or a time-out fails the row.
"""

import argparse
import pathlib
import shutil
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run import ROOT, read_table  # noqa: E402


def prove(row, work, timeout, jobs):
    ident = row["id"]
    job = ROOT / "formal" / "eqy" / f"{ident}.eqy"
    if not job.exists():
        return "FAIL", f"no job {job.relative_to(ROOT)}"

    folder = work / ident
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)

    source = ROOT / row["file"]
    lines = source.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"].strip():
        return "FAIL", f"line {row['line']} of {row['file']} no longer holds the old text"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip() + "\n"
    mutant = folder / source.name
    mutant.write_text("".join(lines))

    config = folder / f"{ident}.eqy"
    config.write_text(job.read_text().replace("@MUTANT@", str(mutant.relative_to(ROOT))))

    log = folder / "eqy.log"
    command = ["eqy", "-f", "-j", str(jobs), "-d", str((folder / "run").relative_to(ROOT)),
               str(config.relative_to(ROOT))]
    with open(log, "w") as out:
        try:
            proc = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                  timeout=timeout, start_new_session=True)
        except subprocess.TimeoutExpired:
            return "FAIL", f"time-out after {timeout} s, {log}"
        except FileNotFoundError:
            return "FAIL", "eqy not found"
    text = log.read_text()
    if proc.returncode == 0 and "DONE (PASS" in text:
        return "PASS", str(log)
    return "FAIL", f"eqy exit {proc.returncode}, {log}"


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("ids", nargs="+", help="rows of the mutant table")
    parser.add_argument("--table", default=str(ROOT / "dv" / "mutants" / "table.csv"))
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants-equiv"))
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(args.table)}
    work = pathlib.Path(args.work).resolve()
    failed = []
    for ident in args.ids:
        start = time.time()
        if ident not in rows:
            status, detail = "FAIL", "not in the table"
        else:
            status, detail = prove(rows[ident], work, args.timeout, args.jobs)
        print(f"mutants-equiv: {status}: {ident} ({time.time() - start:.0f} s, {detail})", flush=True)
        if status != "PASS":
            failed.append(ident)
    if failed:
        print(f"mutants-equiv: failed: {' '.join(failed)}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
