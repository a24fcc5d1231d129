#!/usr/bin/env python3
# ============================================================================
# pnr_check.py : pass or fail the unit layout runs
# ============================================================================

import json
import re
import sys
from pathlib import Path

CHECKS = [
    ("setup", "WC"),
    ("hold", "WC"),
    ("setup", "BC"),
    ("hold", "BC"),
]

SECTIONS = [
    title
    for check, corner in CHECKS
    for title in (f"{check.title()} {corner}", f"{check.title()} {corner} failing endpoints")
] + ["Routing", "End"]

# Past this size a block is laid out unit by unit, so no unit run may exceed it
CELL_LIMIT = 40000

NUMBER = r"-?\d+(?:\.\d+)?(?:[eE][-+]?\d+)?"
RULE = re.compile(r"^(#\s*=+|-+)$")
WARNING = re.compile(r"^\[WARNING [A-Z]+-\d+\]")
GROUP_LINE = re.compile(rf"^(\S+)\s+({NUMBER})$")
ENDPOINT_LINE = re.compile(
    rf"^(\S+) \((\w+)\)\s+({NUMBER})\s+({NUMBER})\s+({NUMBER})(?: \((?:VIOLATED|MET)\))?$"
)
ENDPOINT_HEADER = re.compile(
    r"^(max_delay/setup|min_delay/hold) group \S+$|^Required\s+Actual$|^Endpoint\s+Delay\s+Delay\s+Slack$"
)


class RunError(Exception):
    pass


# ============================================================================
# Summary written by the final hook
# ============================================================================


def split_sections(text):
    sections = {"": []}
    current = ""
    for line in text.splitlines():
        if line.startswith("# ") and not RULE.match(line.strip()):
            current = line[2:].strip()
            sections[current] = []
        else:
            sections[current].append(line)
    return sections


def useful_lines(lines, warnings):
    kept = []
    for line in lines:
        line = line.strip()
        if not line or RULE.match(line):
            continue
        if WARNING.match(line):
            warnings.append(line)
            continue
        kept.append(line)
    return kept


def parse_groups(lines, title):
    slacks = {}
    for line in lines:
        if line == "No paths found.":
            continue
        if re.match(r"^Group\s+Slack$", line):
            continue
        match = GROUP_LINE.match(line)
        if not match:
            raise RunError(f"unparsed line in {title}: {line}")
        slacks[match.group(1)] = float(match.group(2))
    if not slacks:
        raise RunError(f"no timed path in {title}")
    return slacks


def parse_endpoints(lines, title):
    slacks = []
    for line in lines:
        if line == "No paths found." or ENDPOINT_HEADER.match(line):
            continue
        match = ENDPOINT_LINE.match(line)
        if not match:
            raise RunError(f"unparsed line in {title}: {line}")
        slacks.append((match.group(1), float(match.group(5))))
    return slacks


def parse_routing(lines):
    count = None
    names = []
    for line in lines:
        match = re.match(r"^unrouted nets (\d+)$", line)
        if match:
            count = int(match.group(1))
            continue
        match = re.match(r"^unrouted (\S+)$", line)
        if match:
            names.append(match.group(1))
            continue
        raise RunError(f"unparsed line in Routing: {line}")
    if count is None:
        raise RunError("no unrouted net count in Routing")
    return count, names


# ============================================================================
# One run
# ============================================================================


def read_json(path):
    if not path.is_file():
        raise RunError(f"missing {path}")
    return json.loads(path.read_text())


def metric(data, key, path):
    if key not in data:
        raise RunError(f"missing metric {key} in {path}")
    return data[key]


def check_run(build, unit):
    run = build / unit
    base = f"asap7/{unit}/base"
    reports = run / "reports" / base
    logs = run / "logs" / base

    for name in ("commit.txt", "seconds.txt"):
        if not (run / name).is_file():
            raise RunError(f"missing {run / name} (run not finished)")
    commit = (run / "commit.txt").read_text().split()[0][:12]
    if "changed" in (run / "commit.txt").read_text():
        commit += "+"
    seconds = int((run / "seconds.txt").read_text().strip())

    summary = reports / "pnr_summary.rpt"
    if not summary.is_file():
        raise RunError(f"missing {summary}")
    sections = split_sections(summary.read_text())
    for title in SECTIONS:
        if title not in sections:
            raise RunError(f"section {title} missing in {summary}")
    if useful_lines(sections["End"], []) != []:
        raise RunError(f"unparsed line after End in {summary}")
    header = useful_lines(sections[""], [])
    if header != [f"design {unit}"]:
        raise RunError(f"summary {summary} is not of {unit}")

    warnings = []
    timing = {}
    for check, corner in CHECKS:
        title = f"{check.title()} {corner}"
        groups = parse_groups(useful_lines(sections[title], warnings), title)
        ends = parse_endpoints(
            useful_lines(sections[f"{title} failing endpoints"], warnings), f"{title} endpoints"
        )
        failing = sorted((slack, name) for name, slack in ends if slack < 0)
        wns = min(groups.values())
        if wns < 0 and not failing:
            raise RunError(f"{title} slack is {wns} ps but no failing endpoint is listed")
        timing[check, corner] = (wns, failing)
    unrouted, names = parse_routing(useful_lines(sections["Routing"], warnings))

    route_json = logs / "5_2_route.json"
    drc = int(metric(read_json(route_json), "detailedroute__route__drc_errors", route_json))
    drc_report = reports / "5_route_drc.rpt"
    if not drc_report.is_file():
        raise RunError(f"missing {drc_report}")
    markers = sum(1 for line in drc_report.read_text().splitlines() if line.startswith("violation type:"))
    if markers != drc:
        raise RunError(f"{drc_report} lists {markers} violations, the router counted {drc}")

    final_json = logs / "6_report.json"
    final = read_json(final_json)
    figures = {
        "unit": unit,
        "cells": int(metric(final, "finish__design__instance__count__stdcell", final_json)),
        "macros": int(metric(final, "finish__design__instance__count__macros", final_json)),
        "area": float(metric(final, "finish__design__instance__area", final_json)),
        "utilisation": float(metric(final, "finish__design__instance__utilization", final_json)),
        "wns": {key: wns for key, (wns, _) in timing.items()},
        "tns": {key: sum(slack for slack, _ in failing) for key, (_, failing) in timing.items()},
        "drc": drc,
        "unrouted": unrouted,
        "minutes": seconds / 60.0,
        "commit": commit,
    }

    faults = []
    for (check, corner), (wns, failing) in timing.items():
        if wns < 0:
            faults.append(
                f"{check} slack {wns:.1f} ps at {corner}, {len(failing)} failing endpoints, "
                f"worst {failing[0][1]}"
            )
    if figures["cells"] > CELL_LIMIT:
        faults.append(f"{figures['cells']} cells, more than the {CELL_LIMIT} of a unit run")
    if drc:
        faults.append(f"{drc} DRC violations")
    if unrouted:
        faults.append(f"{unrouted} unrouted nets, first {names[0] if names else '?'}")
    return figures, faults, warnings


# ============================================================================
# All runs
# ============================================================================


def main():
    if len(sys.argv) < 3:
        print("usage: pnr_check.py PNR_DIR UNIT...", file=sys.stderr)
        return 2
    build = Path(sys.argv[1])
    failed = False
    print(
        f"{'unit':18} {'cells':>7} {'mac':>4} {'area um2':>10} {'util':>5} {'setup WC':>8} "
        f"{'TNS WC':>9} {'hold WC':>8} {'setup BC':>8} {'hold BC':>8} {'DRC':>4} {'open':>4} "
        f"{'min':>5}  commit"
    )
    for unit in sys.argv[2:]:
        try:
            figures, faults, warnings = check_run(build, unit)
        except (RunError, ValueError, OSError) as error:
            print(f"FAIL {unit}: {error}")
            failed = True
            continue
        wns = figures["wns"]
        print(
            f"{unit:18} {figures['cells']:7d} {figures['macros']:4d} {figures['area']:10.1f} "
            f"{figures['utilisation']:5.2f} {wns['setup', 'WC']:8.1f} "
            f"{figures['tns']['setup', 'WC']:9.1f} {wns['hold', 'WC']:8.1f} "
            f"{wns['setup', 'BC']:8.1f} {wns['hold', 'BC']:8.1f} {figures['drc']:4d} "
            f"{figures['unrouted']:4d} {figures['minutes']:5.1f}  {figures['commit']}"
        )
        for warning in sorted(set(warnings)):
            print(f"  note {warning}")
        for fault in faults:
            print(f"FAIL {unit}: {fault}")
            failed = True
    print("FAIL layout" if failed else "PASS layout")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
