#!/usr/bin/env python3
"""Per-unit results of make pnr, read from the flow's reports; exits 1 on any miss.

Setup and hold are judged at the slow (WC) and the fast (BC) corner alike, on the extracted
parasitics, under the final SDC of the run, which must keep the clock of syn/fk.sdc and a
minimum and a maximum delay on every port.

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
    "flow_errors": "finish__flow__errors__count",
}
CORNERS = ("WC", "BC")
NUMBER = r"(-?\d+(?:\.\d+)?)"
SLACK_LINE = re.compile(rf"^(\S+)(?:\s+\([^)]*\))?\s+{NUMBER}\s+{NUMBER}\s+{NUMBER}\s*\((MET|VIOLATED)\)$")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?([\w$]+)\s*;")
GET_PORTS = re.compile(r"\[get_ports\s+(?:\{([^}]*)\}|([^\]\s]+))\s*\]")
CLOCK_PERIOD = re.compile(r"^set\s+clock_period\s+(\S+)\s*$")
# commands that would take a path out of timing; the reset's false path of syn/fk.sdc must be
# gone by the end of the flow
EXCEPTIONS = ("set_false_path", "set_disable_timing", "set_case_analysis")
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
    """Slack of each endpoint row of a report_checks -format end table, and whether any row is
    marked VIOLATED, which also covers a slack that rounds to -0.00."""
    values = []
    violated = False
    for line in lines:
        text = line.strip()
        if not text or TABLE_LINE.match(text):
            continue
        match = SLACK_LINE.match(text)
        if not match:
            raise ReportError(f"{path}: cannot parse '{text}' in section '{title}'")
        values.append(float(match.group(4)))
        violated = violated or match.group(5) == "VIOLATED"
    return values, violated


def section(sections, title, path):
    if title not in sections:
        raise ReportError(f"{path}: no section '{title}'")
    return sections[title]


def sdc_commands(path):
    """Commands of a written SDC, continuation lines joined, comments left out."""
    commands = []
    pending = ""
    for line in path.read_text().splitlines():
        if line.endswith("\\"):
            pending += line[:-1] + " "
            continue
        line = pending + line
        pending = ""
        if line.strip() and not line.lstrip().startswith("#"):
            commands.append(line.strip())
    if pending:
        raise ReportError(f"{path}: the last command has no end")
    return commands


def design_ports(netlist, design):
    """Bits of the top module's ports, by direction, from the written netlist."""
    ports = {"input": set(), "output": set(), "inout": set()}
    inside = False
    with netlist.open() as handle:
        for line in handle:
            if not inside:
                inside = re.match(rf"^\s*module\s+{re.escape(design)}\b", line) is not None
                continue
            if re.match(r"^\s*(endmodule|wire|reg)\b", line) or re.match(r"^\s*\S+\s+\S+\s*\(", line):
                break
            match = PORT_LINE.match(line)
            if not match:
                continue
            direction, high, low, name = match.groups()
            if high is None:
                ports[direction].add(name)
            else:
                step = 1 if int(high) >= int(low) else -1
                ports[direction].update(f"{name}[{bit}]" for bit in range(int(low), int(high) + step, step))
    if not any(ports.values()):
        raise ReportError(f"{netlist}: no ports of module {design}")
    return ports


def sdc_check(sdc, netlist, design, clock_period):
    """Constraint misses of the run's final SDC: another clock period, a port without both a
    minimum and a maximum delay (each for rise and fall), or an exception left in it."""
    if not sdc.is_file():
        raise ReportError(f"missing SDC {sdc}")
    ports = design_ports(netlist, design)
    found = []
    clock_ports = set()
    periods = []
    delays = {"set_input_delay": {}, "set_output_delay": {}}
    for command in sdc_commands(sdc):
        words = command.split()
        name = words[0]
        if name == "create_clock":
            match = re.search(r"-period\s+(\S+)", command)
            if not match:
                raise ReportError(f"{sdc}: no period in '{command}'")
            periods.append(float(match.group(1)))
            for group in GET_PORTS.findall(command):
                clock_ports.update((group[0] or group[1]).split())
        elif name in delays:
            min_max = [flag for flag in ("min", "max") if f"-{flag}" in words] or ["min", "max"]
            rise_fall = [flag for flag in ("rise", "fall") if f"-{flag}" in words] or ["rise", "fall"]
            targets = GET_PORTS.findall(command)
            if not targets:
                raise ReportError(f"{sdc}: no port in '{command[:120]}'")
            for group in targets:
                for port in (group[0] or group[1]).split():
                    delays[name].setdefault(port, set()).update(
                        (bound, edge) for bound in min_max for edge in rise_fall)
        elif name in EXCEPTIONS:
            found.append(f"{name} in the run's SDC")
    if not periods:
        found.append("no clock in the run's SDC")
    elif any(abs(period - clock_period) > 1e-6 for period in periods):
        found.append(f"clock period {max(periods):g} ps against {clock_period:g} ps")
    complete = {(bound, edge) for bound in ("min", "max") for edge in ("rise", "fall")}
    for command, direction in (("set_input_delay", "input"), ("set_output_delay", "output")):
        missing = sorted(port for port in ports[direction] - clock_ports
                         if delays[command].get(port, set()) != complete)
        if missing:
            found.append(f"{len(missing)} {direction}s without a minimum and a maximum delay, as {missing[0]}")
    if ports["inout"]:
        found.append(f"{len(ports['inout'])} inout ports, which the check does not cover")
    return found


def sdc_clock_period(path):
    for line in path.read_text().splitlines():
        match = CLOCK_PERIOD.match(line)
        if match:
            return float(match.group(1))
    raise ReportError(f"{path}: no 'set clock_period' line")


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


def antenna_count(path):
    """The router's antenna check writes an empty report when it finds nothing."""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return sum(1 for line in path.read_text().splitlines() if line.strip())


def unit_result(work, unit, nickname, clock_period):
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    results = work / "results" / "asap7" / nickname / "base"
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
        worst_setup, setup_violated = slacks(section(sections, f"setup {corner} worst", corners),
                                             f"setup {corner} worst", corners)
        negative, _ = slacks(section(sections, f"setup {corner} negative", corners), f"setup {corner} negative",
                             corners)
        worst_hold, hold_violated = slacks(section(sections, f"hold {corner} worst", corners),
                                           f"hold {corner} worst", corners)
        if not worst_setup or not worst_hold:
            raise ReportError(f"{corners}: no timed endpoint at corner {corner}")
        result[f"setup_wns_{corner}"] = min(worst_setup)
        result[f"setup_tns_{corner}"] = sum(value for value in negative if value < 0)
        result[f"hold_wns_{corner}"] = min(worst_hold)
        result[f"setup_violated_{corner}"] = setup_violated
        result[f"hold_violated_{corner}"] = hold_violated
    unknown = set(sections) - {f"{check} {corner} {kind}" for corner in CORNERS
                               for check, kind in (("setup", "worst"), ("setup", "negative"), ("hold", "worst"))}
    if unknown:
        raise ReportError(f"{corners}: unexpected section '{sorted(unknown)[0]}'")
    result["drc"] = drc_count(reports / "5_route_drc.rpt")
    result["antenna"] = antenna_count(reports / "drt_antennas.log")

    # timing on extracted parasitics, and a layout written out to its end
    for name in ("6_final.spef", "6_final.v", "6_final.gds"):
        if not (results / name).is_file():
            raise ReportError(f"missing result {results / name}")
    result["constraints"] = sdc_check(results / "6_final.sdc", results / "6_final.v", unit, clock_period)

    seconds = work / f"{nickname}.seconds"
    result["minutes"] = float(seconds.read_text()) / 60 if seconds.is_file() else None
    commit = work / f"{nickname}.commit"
    result["commit"] = commit.read_text().strip() if commit.is_file() else "not recorded"
    return result


def misses(result, commit):
    found = []
    for corner in CORNERS:
        if result[f"setup_wns_{corner}"] < 0 or result[f"setup_violated_{corner}"]:
            found.append(f"setup {corner}")
        if result[f"hold_wns_{corner}"] < 0 or result[f"hold_violated_{corner}"]:
            found.append(f"hold {corner}")
    if result["drc"]:
        found.append("drc")
    if result["antenna"]:
        found.append("antenna")
    if result["unrouted"]:
        found.append("unrouted")
    if result["flow_errors"]:
        found.append(f"{result['flow_errors']:.0f} errors in the final report")
    found += result["constraints"]
    if commit is not None and result["commit"] != commit:
        found.append(f"laid out on {result['commit']}, not {commit}")
    return found


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, type=Path, help="the flow's WORK_HOME")
    parser.add_argument("--build", default="large")
    parser.add_argument("--units-mk", type=Path, default=Path(__file__).with_name("units.mk"))
    parser.add_argument("--sdc", type=Path, default=Path(__file__).with_name("fk.sdc"),
                        help="the SDC whose clock period the runs must keep")
    parser.add_argument("--commit", help="the commit that every unit must have been laid out on")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    params = unit_params(args.units_mk)
    clock_period = sdc_clock_period(args.sdc)
    header = ("unit", "size", "cells", "macros", "area um2", "util %", "setup WC ps", "TNS WC ps", "hold WC ps",
              "setup BC ps", "TNS BC ps", "hold BC ps", "DRC", "unrouted", "minutes", "RTL", "result")
    print("| " + " | ".join(header) + " |")
    print("|" + "---|" * len(header))
    failed = False
    for unit in args.units:
        nickname = f"{unit}_{args.build}"
        size = params.get(unit) or ("full" if args.build == "large" else f"{args.build} build")
        try:
            result = unit_result(args.work, unit, nickname, clock_period)
        except (ReportError, ValueError, json.JSONDecodeError) as error:
            failed = True
            print(f"| {unit} | {size} | " + " | ".join([""] * (len(header) - 3)) + f" | FAIL: {error} |")
            continue
        missed = misses(result, args.commit)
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
