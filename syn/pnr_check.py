#!/usr/bin/env python3
"""Check a finished layout run and print its summary table.

The run fails on any unrouted net, any router DRC violation, any negative
setup, hold, recovery or removal slack at a corner, and on any report, metric
or section that is missing or cannot be read.
"""

import argparse
import glob
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
ROLES = ("setup", "hold", "recovery", "removal")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.")
SUMMARY = re.compile(r"^corner (\S+) (\S+) endpoints (\d+)"
                     r"(?: wns (-?[\d.]+) tns (-?[\d.]+) violators (\d+))?$")


class Check:
    def __init__(self):
        self.errors = []

    def fail(self, message):
        self.errors.append(message)


def read_json(path, check):
    try:
        with open(path) as handle:
            return json.load(handle)
    except (OSError, ValueError) as error:
        check.fail(f"cannot read {path}: {error}")
        return {}


def metric(metrics, key, check, where):
    if key not in metrics:
        check.fail(f"{where} has no metric {key}")
        return None
    return metrics[key]


def read_corners(path, check):
    """Routing counts and the per-corner summary of the corner report."""
    routing = {}
    summary = {}
    sections = set()
    try:
        with open(path) as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        check.fail(f"cannot read {path}: {error}")
        return routing, summary, False
    recovery_enabled = False
    section = None
    for line in lines:
        if line.startswith("== "):
            section = line[3:].strip()
            sections.add(section)
            continue
        if section == "ROUTING":
            match = re.match(r"^(routed|unrouted) nets (\d+)$", line)
            if match:
                routing[match.group(1)] = int(match.group(2))
            elif line.startswith("recovery removal checks "):
                recovery_enabled = line.split()[-1] == "1"
            elif line.strip():
                check.fail(f"{path}: unparsed line '{line}'")
        elif section == "SUMMARY":
            if not line.startswith("corner "):
                section = None
                continue
            match = SUMMARY.match(line)
            if not match:
                check.fail(f"{path}: unparsed line '{line}'")
                continue
            corner, role, endpoints = match.group(1), match.group(2), int(match.group(3))
            entry = {"endpoints": endpoints}
            if match.group(4) is not None:
                entry.update(wns=float(match.group(4)), tns=float(match.group(5)),
                             violators=int(match.group(6)))
            summary[(corner, role)] = entry
    for name in ("ROUTING", "SUMMARY"):
        if name not in sections:
            check.fail(f"{path} lacks section '{name}'")
    for key in ("routed", "unrouted"):
        if key not in routing:
            check.fail(f"{path} lacks the {key} net count")
    return routing, summary, recovery_enabled


def read_drc(path, check):
    """Violations listed in the router's DRC report (absent means none written)."""
    if not os.path.exists(path):
        return None
    count = 0
    with open(path) as handle:
        for line in handle:
            if line.startswith("violation type:"):
                count += 1
    return count


def read_times(log_dir, check):
    seconds = 0.0
    peak_kb = 0
    steps = 0
    for path in sorted(glob.glob(os.path.join(log_dir, "*.log"))):
        with open(path, errors="replace") as handle:
            for line in handle:
                match = ELAPSED.match(line.strip())
                if match:
                    hours = int(match.group(1) or 0)
                    seconds += hours * 3600 + int(match.group(2)) * 60 + float(match.group(3))
                    peak_kb = max(peak_kb, int(match.group(4)))
                    steps += 1
    if steps == 0:
        check.fail(f"no step times in {log_dir}")
    return seconds, peak_kb, steps


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--run", required=True, help="run name of the Makefile table")
    parser.add_argument("--top", required=True, help="top module of the run")
    parser.add_argument("--dir", required=True, help="WORK_HOME of the run")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--variant", default="base")
    args = parser.parse_args()

    check = Check()
    sub = os.path.join(args.platform, args.top, args.variant)
    logs = os.path.join(args.dir, "logs", sub)
    reports = os.path.join(args.dir, "reports", sub)

    # SIZE
    final = read_json(os.path.join(logs, "6_report.json"), check)
    cells = metric(final, "finish__design__instance__count__stdcell", check, "6_report.json")
    area = metric(final, "finish__design__instance__area", check, "6_report.json")
    util = metric(final, "finish__design__instance__utilization", check, "6_report.json")
    macros = metric(final, "finish__design__instance__count__macros", check, "6_report.json")

    # ROUTING
    route = read_json(os.path.join(logs, "5_2_route.json"), check)
    drc = metric(route, "detailedroute__route__drc_errors", check, "5_2_route.json")
    listed = read_drc(os.path.join(reports, "5_route_drc.rpt"), check)
    if drc is not None and drc != 0:
        check.fail(f"router reports {drc} DRC violations")
    if listed:
        check.fail(f"DRC report lists {listed} violations")

    routing, summary, recovery_enabled = read_corners(
        os.path.join(reports, "6_final_corners.rpt"), check)
    if routing.get("unrouted", 0) != 0:
        check.fail(f"{routing['unrouted']} unrouted nets")
    if routing.get("routed") == 0:
        check.fail("no routed nets")
    if not recovery_enabled:
        check.fail("recovery and removal checks were not enabled")

    # TIMING
    for corner in CORNERS:
        for role in ROLES:
            entry = summary.get((corner, role))
            if entry is None:
                check.fail(f"no {role} line for corner {corner}")
            elif entry["endpoints"] == 0:
                check.fail(f"no {role} checks at corner {corner}")
    for (corner, role), entry in sorted(summary.items()):
        if corner not in CORNERS:
            check.fail(f"unexpected corner {corner}")
        if entry.get("wns", 0.0) < 0 or entry.get("violators", 0) > 0:
            check.fail(f"negative {role} slack at {corner}: wns {entry['wns']:.1f} ps, "
                       f"tns {entry['tns']:.1f} ps, {entry['violators']} endpoints")

    seconds, peak_kb, steps = read_times(logs, check)

    def slack(corner, role):
        entry = summary.get((corner, role))
        if not entry or "wns" not in entry:
            return "missing"
        return f"{entry['wns']:+.1f} / {entry['tns']:.1f} ({entry['violators']})"

    def shown(value, form):
        return "missing" if value is None else format(value, form)

    rows = [
        ("Top", args.top),
        ("Standard cells", shown(cells, ",")),
        ("Cell area (um2)", shown(area, ",.0f")),
        ("Utilization", "missing" if util is None else f"{100 * util:.1f} %"),
        ("Macros", shown(macros, "d")),
    ]
    for corner in CORNERS:
        for role in ROLES:
            rows.append((f"{corner} {role} WNS / TNS ps (endpoints failing)", slack(corner, role)))
    for (corner, role) in sorted(summary):
        if role not in ROLES:
            rows.append((f"{corner} {role} WNS / TNS ps (endpoints failing)", slack(corner, role)))
    rows += [
        ("Router DRC violations", shown(drc, "d")),
        ("Routed / unrouted nets", f"{shown(routing.get('routed'), ',')} / "
                                   f"{shown(routing.get('unrouted'), 'd')}"),
        ("Run time (steps)", f"{seconds / 60:.0f} min ({steps})"),
        ("Peak memory", f"{peak_kb / 1048576:.2f} GB"),
        ("Result", "FAIL" if check.errors else "PASS"),
    ]
    width = max(len(name) for name, _ in rows)
    print(f"make pnr RUN={args.run}")
    for name, value in rows:
        print(f"  {name:<{width}}  {value}")
    for error in check.errors:
        print(f"  error: {error}")
    return 1 if check.errors else 0


if __name__ == "__main__":
    sys.exit(main())
