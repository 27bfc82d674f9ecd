#!/usr/bin/env python3
"""Print one word for the simulator runs whose status files are in a folder.

Each run started with --status FILE writes "ran N" once it has built and run, or "refused"
when its build failed. The word printed is build-error when any run was refused, ran when
every run ran, none when the folder holds no status file, and unknown for anything else
(a run that crashed or was killed before it wrote its status).
"""

import pathlib
import sys


def outcome(folder):
    files = sorted(pathlib.Path(folder).glob("*.status"))
    if not files:
        return "none", ""
    words = {}
    for path in files:
        lines = path.read_text(errors="replace").split()
        words[path.name] = lines[0] if lines else ""
    refused = [name for name, word in words.items() if word == "refused"]
    if refused:
        return "build-error", f"the simulator refused to build {', '.join(refused)}"
    if all(word == "ran" for word in words.values()):
        return "ran", ""
    odd = [f"{name}: {word or 'empty'}" for name, word in words.items() if word != "ran"]
    return "unknown", "; ".join(odd)


def main():
    if len(sys.argv) != 2:
        print("usage: sim_outcome.py FOLDER", file=sys.stderr)
        return 2
    word, detail = outcome(sys.argv[1])
    print(word if not detail else f"{word} {detail}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
