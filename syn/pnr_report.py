#!/usr/bin/env python3
"""Per-unit results of make pnr, read from the flow's reports; exits 1 on any miss.

Setup and hold are judged at the slow (WC) and the fast (BC) corner alike.

Cells are the standard cells of the routed unit without taps and fill, macros apart.
"""

import argparse
import json
import re
import sys
from pathlib import Path

STAGE_METRICS = {
    "cells": "finish__design__instance__count__stdcell",
    "taps": "finish__design__instance__count__class:tap_cell",
    "macros": "finish__design__instance__count__macros",
    "area": "finish__design__instance__area",
    "utilization": "finish__design__instance__utilization",
}
CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"
SLACK_LINE = re.compile(rf"^(\S+)(?:\s+\([^)]*\))?\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s*\((MET|VIOLATED)\)$")
TABLE_LINE = re.compile(r"^((max|min)_delay/\w+ group \S+|Required\s+Actual|Endpoint\s+Delay\s+Delay\s+Slack|-+|No paths found\.)$")


class ReportError(Exception):
    pass


def unit_params(units_mk):
    params = {}
    for line in units_mk.read_text().splitlines():
        match = re.match(r"^FK_PARAMS_(\w+)\s*:?=\s*(.*)$", line)
        if match:
            params[match.group(1)] = match.group(2).strip()
    return params


def read_sections(path):
    """Sections of the corner report as lists of lines, and the unrouted count."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    sections = {}
    unrouted = None
    current = None
    for line in path.read_text().splitlines():
        if line.startswith("section "):
            if current is not None:
                raise ReportError(f"{path}: section '{current}' has no end line")
            current = line[len("section "):]
            if current in sections:
                raise ReportError(f"{path}: section '{current}' given twice")
            sections[current] = []
        elif line.startswith("end "):
            if current != line[len("end "):]:
                raise ReportError(f"{path}: unmatched line '{line}'")
            current = None
        elif line.startswith("unrouted nets "):
            unrouted = int(line.split()[-1])
        elif current is not None:
            sections[current].append(line)
        elif line.strip():
            raise ReportError(f"{path}: line outside a section '{line}'")
    if current is not None:
        raise ReportError(f"{path}: section '{current}' has no end line")
    if unrouted is None:
        raise ReportError(f"{path}: no unrouted net count")
    return sections, unrouted


def slacks(lines, title, path):
    """Slack of each endpoint row of a report_checks -format end table."""
    values = []
    for line in lines:
        text = line.strip()
        if not text or TABLE_LINE.match(text):
            continue
        match = SLACK_LINE.match(text)
        if not match:
            raise ReportError(f"{path}: cannot parse '{text}' in section '{title}'")
        values.append(float(match.group(4)))
    return values


def section(sections, title, path):
    if title not in sections:
        raise ReportError(f"{path}: no section '{title}'")
    return sections[title]


def drc_count(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type"):
            count += 1
        elif line.strip() and not line[0].isspace():
            raise ReportError(f"{path}: cannot parse '{line}'")
    return count


def unit_result(work, nickname):
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    metrics_path = logs / "6_report.json"
    if not metrics_path.is_file():
        raise ReportError(f"missing report {metrics_path}")
    metrics = json.loads(metrics_path.read_text())
    result = {}
    for name, key in STAGE_METRICS.items():
        if key not in metrics:
            raise ReportError(f"{metrics_path}: no metric {key}")
        result[name] = float(metrics[key])
    result["cells"] -= result["taps"]

    corners = reports / "6_corners.rpt"
    sections, result["unrouted"] = read_sections(corners)
    for corner in CORNERS:
        worst_setup = slacks(section(sections, f"setup {corner} worst", corners), f"setup {corner} worst", corners)
        negative = slacks(section(sections, f"setup {corner} negative", corners), f"setup {corner} negative",
                          corners)
        worst_hold = slacks(section(sections, f"hold {corner} worst", corners), f"hold {corner} worst", corners)
        if not worst_setup or not worst_hold:
            raise ReportError(f"{corners}: no timed endpoint at corner {corner}")
        result[f"setup_wns_{corner}"] = min(worst_setup)
        result[f"setup_tns_{corner}"] = sum(value for value in negative if value < 0)
        result[f"hold_wns_{corner}"] = min(worst_hold)
    unknown = set(sections) - {f"{check} {corner} {kind}" for corner in CORNERS
                               for check, kind in (("setup", "worst"), ("setup", "negative"), ("hold", "worst"))}
    if unknown:
        raise ReportError(f"{corners}: unexpected section '{sorted(unknown)[0]}'")
    result["drc"] = drc_count(reports / "5_route_drc.rpt")

    seconds = work / f"{nickname}.seconds"
    result["minutes"] = float(seconds.read_text()) / 60 if seconds.is_file() else None
    commit = work / f"{nickname}.commit"
    result["commit"] = commit.read_text().strip() if commit.is_file() else "not recorded"
    return result


def misses(result):
    found = []
    for corner in CORNERS:
        if result[f"setup_wns_{corner}"] < 0:
            found.append(f"setup {corner}")
        if result[f"hold_wns_{corner}"] < 0:
            found.append(f"hold {corner}")
    if result["drc"]:
        found.append("drc")
    if result["unrouted"]:
        found.append("unrouted")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--build", default="large")
    parser.add_argument("--units-mk", type=Path, default=Path(__file__).with_name("units.mk"))
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    params = unit_params(args.units_mk)
    header = ("unit", "size", "cells", "macros", "area um2", "util %", "setup WC ps", "TNS WC ps", "hold WC ps",
              "setup BC ps", "TNS BC ps", "hold BC ps", "DRC", "unrouted", "minutes", "RTL", "result")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = False
    for unit in args.units:
        nickname = f"{unit}_{args.build}"
        size = params.get(unit) or "full"
        try:
            result = unit_result(args.work, nickname)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            failed = True
            print(f"| {unit} | {size} | " + " | ".join([""] * (len(header) - 3)) + f" | FAIL: {error} |")
            continue
        missed = misses(result)
        failed = failed or bool(missed)
        minutes = f"{result['minutes']:.1f}" if result["minutes"] is not None else "not timed"
        timing = []
        for corner in CORNERS:
            timing += [f"{result[f'setup_wns_{corner}']:.1f}", f"{result[f'setup_tns_{corner}']:.1f}",
                       f"{result[f'hold_wns_{corner}']:.1f}"]
        row = (unit, size, f"{result['cells']:.0f}", f"{result['macros']:.0f}", f"{result['area']:.0f}",
               f"{result['utilization'] * 100:.1f}", *timing, str(result["drc"]), str(result["unrouted"]), minutes,
               result["commit"], "FAIL: " + ", ".join(missed) if missed else "pass")
        print("| " + " | ".join(row) + " |")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
