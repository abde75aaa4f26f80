#!/usr/bin/env python3

import argparse
import re
import sys

MACRO_RE = re.compile(r"^(fakeram7_\w+|fakeregfile_\w+)$")
FLOP_RE = re.compile(r"^(DFF\w*|ASYNC_DFF\w*|SDF\w*|DHL\w*|DLL\w*)_ASAP7")


def fail(message):
    print(f"synth_summary: {message}", file=sys.stderr)
    sys.exit(1)


def hierarchy_section(text, top):
    """Return the totals of the top module with its submodules."""
    marker = "=== design hierarchy ==="
    if marker in text:
        return text[text.index(marker):]
    marker = f"=== {top} ==="
    if marker in text:
        return text[text.index(marker):]
    fail(f"no statistics for {top}")
    return ""


def parse_stat(path, top):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    section = hierarchy_section(text, top)
    cells = None
    area = None
    kinds = {}
    for line in section.splitlines():
        match = re.match(r"^\s*(\d+)\s+(?:\S+\s+)?cells$", line)
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = re.match(r"^\s*Number of cells:\s+(\d+)", line)
        if match and cells is None:
            cells = int(match.group(1))
            continue
        match = re.search(r"Chip area for (?:top )?module '\\?(\S+)':\s+([\d.]+)", line)
        if match and match.group(1) == top:
            area = float(match.group(2))
            continue
        match = re.match(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?(\S+_ASAP7\w*|fake\w+)\s*$", line)
        if match:
            kinds[match.group(2)] = kinds.get(match.group(2), 0) + int(match.group(1))
            continue
        match = re.match(r"^\s*(\S+_ASAP7\w*|fake\w+)\s+(\d+)\s*$", line)
        if match:
            kinds[match.group(1)] = kinds.get(match.group(1), 0) + int(match.group(2))
    if cells is None:
        fail(f"no cell count in {path}")
    if area is None:
        fail(f"no chip area for {top} in {path}")
    if not kinds:
        fail(f"no cell types in {path}")
    flops = sum(count for name, count in kinds.items() if FLOP_RE.match(name))
    macros = {name: count for name, count in kinds.items() if MACRO_RE.match(name)}
    return cells, area, flops, macros


def count_instances(path, modules):
    """Count the cells of the given module types in the hierarchy totals."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    count = 0
    for line in hierarchy_section(text, "").splitlines():
        match = re.match(r"^\s*(\d+)\s+(?:[\d.E+-]+\s+)?(\S+)\s*$", line)
        if match and match.group(2) in modules:
            count += int(match.group(1))
    return count


def parse_units(path, top):
    """Sum the local figures of every module below each instance of the top."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    if "=== design hierarchy ===" in text:
        text = text[:text.index("=== design hierarchy ===")]
    units = {}
    for block in re.split(r"^=== ", text, flags=re.M)[1:]:
        name = block.split(" ===", 1)[0].strip()
        path_match = re.search(r"\$" + re.escape(top) + r"\.(\w+)", name)
        unit = path_match.group(1) if path_match else "(top)"
        figures = units.setdefault(unit, {"cells": 0, "area": 0.0, "flops": 0, "macros": 0})
        for line in block.splitlines():
            match = re.match(r"^\s*(\d+)\s+\S+\s+cells$", line)
            if match:
                figures["cells"] += int(match.group(1))
            match = re.search(r"Chip area for module '\\?(\S+)':\s+([\d.]+)", line)
            if match:
                figures["area"] += float(match.group(2))
            match = re.match(r"^\s*(\d+)\s+\S+\s+(\S+)\s*$", line)
            if match and FLOP_RE.match(match.group(2)):
                figures["flops"] += int(match.group(1))
            if match and MACRO_RE.match(match.group(2)):
                figures["macros"] += int(match.group(1))
    return units


def parse_unit_timing(path):
    """Merge the timing lines of each instance of the top, keyed as parse_units keys them."""
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    result = {}
    for line in text.splitlines():
        if not line.startswith("unit "):
            continue
        match = re.match(r"^unit (\S+)\s+worst\s+(-?[\d.]+) tns\s+(-?[\d.]+) violating (\d+)$", line)
        if not match:
            fail(f"unparsed unit line in {path}: {line}")

        # The report names an instance by its netlist path, which keeps the
        # dots of a flattened parent or a generate block (u_wr.u_cmd_fifo,
        # g_lane[3].u_lane). Fold it into the unit its cells are counted under.
        name = match.group(1)
        if name != "(top)":
            unit_match = re.match(r"\w+", name)
            if not unit_match:
                fail(f"no instance name in unit line of {path}: {line}")
            name = unit_match.group(0)
        worst, tns, count = float(match.group(2)), float(match.group(3)), int(match.group(4))
        if name in result:
            old_worst, old_tns, old_count = result[name]
            worst, tns, count = min(worst, old_worst), tns + old_tns, count + old_count
        result[name] = (worst, tns, count)
    if not result:
        fail(f"no per-unit timing in {path}")
    return result


def parse_timing(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    wns = re.search(r"^wns max\s+(-?[\d.]+)", text, re.M) or re.search(r"^wns\s+(-?[\d.]+)", text, re.M)
    tns = re.search(r"^tns max\s+(-?[\d.]+)", text, re.M) or re.search(r"^tns\s+(-?[\d.]+)", text, re.M)
    count = re.search(r"^violating endpoints\s+(\d+)", text, re.M)
    worst = re.search(r"^worst slack max\s+(-?[\d.]+)", text, re.M)
    recovery = re.search(r"^recovery removal checks (on|off)$", text, re.M)
    if not (wns and tns and count and worst and recovery):
        fail(f"no WNS, TNS, worst slack, violating endpoints or recovery setting in {path}")
    return (float(wns.group(1)), float(tns.group(1)), int(count.group(1)), float(worst.group(1)),
            recovery.group(1))


def parse_runtime(path):
    with open(path, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"synthesis took (\d+) min", text)
    if not match:
        fail(f"no run time in {path}")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser(
        description="Print the figures of one make synth run and fail on a missing one.")
    parser.add_argument("--top", required=True)
    parser.add_argument("--stat", required=True)
    parser.add_argument("--timing", required=True)
    parser.add_argument("--time", required=True)
    parser.add_argument("--unit", action="append", default=[], metavar="INSTANCE=MODULE=STAT",
                        help="a unit synthesized on its own and read as a black box by the top")
    args = parser.parse_args()

    cells, area, flops, macros = parse_stat(args.stat, args.top)
    units = parse_units(args.stat, args.top)
    separate = {}
    for entry in args.unit:
        parts = entry.split("=", 2)
        if len(parts) != 3:
            fail(f"bad --unit {entry}")
        separate[parts[1]] = (parts[0], parts[2])
    if separate:
        cells -= count_instances(args.stat, separate)
    for module, (instance, path) in sorted(separate.items()):
        unit_cells, unit_area, unit_flops, unit_macros = parse_stat(path, module)
        cells += unit_cells
        area += unit_area
        flops += unit_flops
        for name, count in unit_macros.items():
            macros[name] = macros.get(name, 0) + count
        units[instance] = {"cells": unit_cells, "area": unit_area, "flops": unit_flops,
                           "macros": sum(unit_macros.values())}
    wns, tns, violating, worst, recovery = parse_timing(args.timing)
    minutes = parse_runtime(args.time)
    timing = parse_unit_timing(args.timing)
    missing = sorted(set(units) - set(timing))
    if missing:
        fail(f"no timing for {', '.join(missing)} in {args.timing}")
    unknown = sorted(set(timing) - set(units))
    if unknown:
        fail(f"timing for {', '.join(unknown)} has no cells in {args.stat}")

    macro_text = ", ".join(f"{count} {name}" for name, count in sorted(macros.items())) or "none"
    print(f"top              {args.top}")
    print(f"run time         {minutes} min")
    print(f"cells            {cells}")
    print(f"area             {area:.1f} um2")
    print(f"register bits    {flops}")
    print(f"macros           {macro_text}")
    print(f"worst slack      {worst:.1f} ps")
    print(f"wns              {wns:.1f} ps")
    print(f"tns              {tns:.1f} ps")
    print(f"violating        {violating}")
    if recovery == "off":
        print("recovery         recovery and removal checks off, left to placement")
    else:
        print("recovery         recovery and removal checks on")

    if len(units) > 1:
        print()
        print(f"{'instance':16} {'cells':>8} {'area um2':>10} {'reg bits':>9} {'macros':>6}"
              f" {'worst ps':>9} {'tns ps':>10} {'violating':>9}")
        for unit in sorted(units):
            figures = units[unit]
            worst, tns_unit, count = timing[unit]
            print(f"{unit:16} {figures['cells']:8d} {figures['area']:10.1f} {figures['flops']:9d}"
                  f" {figures['macros']:6d} {worst:9.1f} {tns_unit:10.1f} {count:9d}")


if __name__ == "__main__":
    main()
