#!/usr/bin/env python3
"""Check a finished layout run and print its summary table.

The run fails on any unrouted net, any router DRC violation, any negative
setup, hold, recovery or removal slack at a corner, on a final port delay
margin below what the finished clock tree asks for at either corner, and on
any report, metric or section that is missing or cannot be read. Recovery and
removal endpoints are required unless the final netlist has no asynchronous
reset or set pin.
"""

import argparse
import glob
import gzip
import json
import os
import re
import sys

CORNERS = ("WC", "BC")
ROLES = ("setup", "hold", "recovery", "removal")
ASYNC_ROLES = ("recovery", "removal")
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\..*"
                     r"Peak memory: (\d+)KB\.")
PORT_REPAIR = re.compile(r"^repair (input|output|reset) (min|max) ([-0-9.]+) clock (\S+) reference (.+)$")
PORT_BUDGET = re.compile(r"^budget port_max ([-0-9.]+) port_min_in ([-0-9.]+) port_min_out ([-0-9.]+) "
                         r"reset_max ([-0-9.]+) reset_min ([-0-9.]+)$")
PORT_TREE = re.compile(r"^tree (\S+) early ([-0-9.]+) to ([-0-9.]+) late ([-0-9.]+) to ([-0-9.]+)$")
PORT_REFERENCE = re.compile(r"^reference (\S+) early ([-0-9.]+) late ([-0-9.]+)$")
PORT_USED = re.compile(r"^used (input setup|input hold|output setup|output hold) ([-0-9.]+)$")
MARGINS = ("input setup", "input hold", "output setup", "output hold")
# Arrivals and margins are printed to 0.01 ps. A margin taken from two rounded
# arrivals can exceed the rounded margin of the same arrivals by 0.015 ps.
PRINT_STEP = 0.01
ROUNDING = 2 * PRINT_STEP
SUMMARY = re.compile(r"^corner (\S+) (\S+) endpoints (\d+)"
                     r"(?: wns (-?[\d.]+) tns (-?[\d.]+) violators (\d+))?$")
LIB_CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)')
LIB_ASYNC = re.compile(r'^\s*(?:clear|preset)\s*:\s*"([^"]*)"')
# Escaped identifiers come first, so that a comment start inside one is not
# taken for a comment. Comments, attributes and strings are dropped.
TOKEN = re.compile(r"\\\S+|//[^\n]*|/\*.*?\*/|\(\*.*?\*\)|\"(?:\\.|[^\"\\])*\""
                   r"|[A-Za-z_][\w$]*|\d*'[sS]?[bBoOdDhH][\w?]+|\d+|\S", re.S)
CONSTANT = re.compile(r"\d*'[bB][01]+")
KEYWORDS = {"module", "endmodule", "input", "output", "inout", "wire", "reg", "assign",
            "supply0", "supply1", "tri", "parameter", "localparam", "defparam"}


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
        return routing, summary, False, {}
    recovery_enabled = False
    port = {}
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
        elif section == "PORT DELAYS":
            repair = PORT_REPAIR.match(line)
            budget = PORT_BUDGET.match(line)
            tree = PORT_TREE.match(line)
            reference = PORT_REFERENCE.match(line)
            used = PORT_USED.match(line)
            if repair:
                direction, bound, value, clock, pin = repair.groups()
                if clock != "clk_i":
                    check.fail(f"{path}: repair {direction} {bound} delay counts from {clock}")
                port.setdefault("repair reference", set()).add(pin)
                port.setdefault(f"repair {direction} {bound}", set()).add(float(value))
            elif line == "repair delay without a reference pin":
                check.fail(f"{path}: the stage SDC has a port delay without the reference pin")
            elif budget:
                port["budget"] = dict(zip(("port_max", "port_min_in", "port_min_out", "reset_max", "reset_min"),
                                          map(float, budget.groups())))
            elif line.startswith("registers "):
                port["registers"] = int(line.split()[1])
            elif tree:
                port[f"tree {tree.group(1)}"] = tuple(map(float, tree.groups()[1:]))
            elif reference:
                port[f"reference {reference.group(1)}"] = (float(reference.group(2)), float(reference.group(3)))
            elif line.startswith("reference "):
                port["reference"] = line.split(" ", 1)[1]
            elif used:
                port[f"used {used.group(1)}"] = float(used.group(2))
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
    for name in ("ROUTING", "PORT DELAYS", "SUMMARY"):
        if name not in sections:
            check.fail(f"{path} lacks section '{name}'")
    for key in ("routed", "unrouted"):
        if key not in routing:
            check.fail(f"{path} lacks the {key} net count")
    keys = (("budget", "registers", "reference", "repair reference")
            + tuple(f"used {margin}" for margin in MARGINS)
            + tuple(f"{kind} {corner}" for kind in ("tree", "reference") for corner in CORNERS))
    for key in keys:
        if key not in port:
            check.fail(f"{path} lacks the port delays' {key} value")
    for key, values in port.items():
        if key.startswith("repair ") and len(values) != 1:
            check.fail(f"{path}: the stage SDC holds more than one {key[7:]} value")

    # Each margin must cover, at every corner, what separates the reference
    # register from the worst placed neighbour between our earliest and latest
    # register: tree is early_min, early_max, late_min, late_max.
    for corner in CORNERS:
        tree = port.get(f"tree {corner}")
        reference = port.get(f"reference {corner}")
        if tree is None or reference is None:
            continue
        early_min, _, _, late_max = tree
        ref_early, ref_late = reference
        needed = {"input setup": late_max - ref_late, "input hold": ref_early - early_min,
                  "output setup": ref_late - early_min, "output hold": late_max - ref_early}
        for margin, value in needed.items():
            used = port.get(f"used {margin}")
            if used is not None and used < value - ROUNDING:
                check.fail(f"{path}: {margin} margin {used:.2f} ps is below the finished tree's "
                           f"{value:.2f} ps at {corner}")
    return routing, summary, recovery_enabled, port


def read_async_pins(paths, check):
    """Cells of the liberty files and the pins named in their clear and preset."""
    cells = {}
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        try:
            with opener(path, "rt", errors="replace") as handle:
                cell = None
                for line in handle:
                    if "cell" not in line and "clear" not in line and "preset" not in line:
                        continue
                    match = LIB_CELL.match(line)
                    if match:
                        cell = match.group(1)
                        cells.setdefault(cell, set())
                        continue
                    match = LIB_ASYNC.match(line)
                    if match and cell is not None:
                        cells[cell].update(re.findall(r"[A-Za-z_]\w*", match.group(1)))
        except OSError as error:
            check.fail(f"cannot read {path}: {error}")
    if not cells:
        check.fail("no liberty cells read")
    return cells


def count_async_pins(path, cells, check):
    """Connected asynchronous reset and set pins of the cell instances in a netlist.

    Returns None when the netlist cannot be read or holds an instance of a
    type that is neither a liberty cell nor a module of the netlist.
    """
    try:
        with open(path, errors="replace") as handle:
            text = handle.read()
    except OSError as error:
        check.fail(f"cannot read {path}: {error}")
        return None
    tokens = [token for token in TOKEN.findall(text)
              if not token.startswith(("//", "/*", "(*", '"'))]
    modules = {tokens[i + 1] for i, token in enumerate(tokens[:-1]) if token == "module"}
    unknown = set()
    pins = 0
    index = 0
    start = True
    while index < len(tokens):
        token = tokens[index]
        if token == ";":
            start = True
            index += 1
            continue
        if not start or token in KEYWORDS or index + 2 >= len(tokens):
            start = False
            index += 1
            continue
        start = False
        if tokens[index + 2] != "(" or tokens[index + 1] in ("(", "#", "="):
            index += 1
            continue
        if token not in cells and token not in modules:
            unknown.add(token)
        index += 3
        depth = 1
        pin = None
        connected = False
        while index < len(tokens) and depth > 0:
            item = tokens[index]
            if item == "(":
                depth += 1
            elif item == ")":
                depth -= 1
                if depth == 1 and pin is not None:
                    if connected and pin in cells.get(token, ()):
                        pins += 1
                    pin = None
            elif depth == 1 and item == "." and index + 1 < len(tokens):
                pin = tokens[index + 1]
                connected = False
                index += 1
            elif depth >= 2 and pin is not None and not CONSTANT.fullmatch(item):
                connected = True
            index += 1
    if unknown:
        check.fail(f"{path}: instances of types in no liberty file: {', '.join(sorted(unknown))}")
        return None
    if not modules:
        check.fail(f"{path}: no module")
        return None
    return pins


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
    parser.add_argument("--liberty", nargs="+", required=True,
                        help="liberty files of the run, for the asynchronous pins of its cells")
    args = parser.parse_args()

    check = Check()
    sub = os.path.join(args.platform, args.top, args.variant)
    logs = os.path.join(args.dir, "logs", sub)
    reports = os.path.join(args.dir, "reports", sub)
    results = os.path.join(args.dir, "results", sub)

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

    routing, summary, recovery_enabled, port = read_corners(
        os.path.join(reports, "6_final_corners.rpt"), check)
    if routing.get("unrouted", 0) != 0:
        check.fail(f"{routing['unrouted']} unrouted nets")
    if routing.get("routed") == 0:
        check.fail("no routed nets")
    if not recovery_enabled:
        check.fail("recovery and removal checks were not enabled")

    # RESET PINS
    # A netlist without asynchronous reset or set pins has no recovery or
    # removal endpoint, and that count stands in for the missing figures.
    async_pins = count_async_pins(os.path.join(results, "6_final.v"),
                                  read_async_pins(args.liberty, check), check)

    # TIMING
    for corner in CORNERS:
        for role in ROLES:
            entry = summary.get((corner, role))
            if entry is None:
                check.fail(f"no {role} line for corner {corner}")
            elif entry["endpoints"] == 0 and not (role in ASYNC_ROLES and async_pins == 0):
                check.fail(f"no {role} checks at corner {corner}")
            elif entry["endpoints"] > 0 and role in ASYNC_ROLES and async_pins == 0:
                check.fail(f"{role} endpoints at corner {corner} without asynchronous pins")
    for (corner, role), entry in sorted(summary.items()):
        if corner not in CORNERS:
            check.fail(f"unexpected corner {corner}")
        if entry.get("wns", 0.0) < 0 or entry.get("violators", 0) > 0:
            check.fail(f"negative {role} slack at {corner}: wns {entry['wns']:.1f} ps, "
                       f"tns {entry['tns']:.1f} ps, {entry['violators']} endpoints")

    seconds, peak_kb, steps = read_times(logs, check)

    def slack(corner, role):
        entry = summary.get((corner, role))
        if role in ASYNC_ROLES and entry and entry["endpoints"] == 0 and async_pins == 0:
            return "none, asynchronous reset pins 0"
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
        ("Asynchronous reset pins", shown(async_pins, ",")),
        ("Port delay reference register", port.get("reference", "missing")),
    ]
    repair = port.get("repair reference", set())
    rows.append(("Reference register in repair",
                 "missing" if not repair else ("the same" if repair == {port.get("reference")}
                                               else ", ".join(sorted(repair)))))
    budget = port.get("budget", {})

    def repair_value(key):
        values = port.get(f"repair {key}")
        return "missing" if not values else f"{min(values):.1f}"

    rows.append(("Port delays in repair ps",
                 f"input {repair_value('input min')} to {repair_value('input max')}, "
                 f"output {repair_value('output min')} to {repair_value('output max')}"))
    rows.append(("Port budgets ps", "missing" if not budget else
                 f"{budget['port_min_in']:.1f} and {budget['port_max']:.1f} in, "
                 f"{budget['port_min_out']:.1f} and {budget['port_max']:.1f} out"))
    rows.append(("Final margins ps", ", ".join(f"{margin} {shown(port.get(f'used {margin}'), '.1f')}"
                                               for margin in MARGINS)))
    for corner in CORNERS:
        tree = port.get(f"tree {corner}")
        reference = port.get(f"reference {corner}")
        rows.append((f"{corner} register clock arrival ps",
                     "missing" if tree is None else
                     f"early {tree[0]:.1f} to {tree[1]:.1f}, late {tree[2]:.1f} to {tree[3]:.1f}"))
        rows.append((f"{corner} reference register arrival ps",
                     "missing" if reference is None else f"early {reference[0]:.1f}, late {reference[1]:.1f}"))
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
