#!/usr/bin/env python3
"""Merge the regression's coverage files and check the RTL against its targets."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
sys.path.insert(0, os.path.join(ROOT, "scripts"))
import regress  # noqa: E402

# Arms of an if, else, case item and ?: count as branches; every line point
# also marks the source lines of its block.
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
COVER_LINE = re.compile(r"^COVER\s+(?!POINTS\s)(\S+)\s+(\d+)\s*$", re.M)
COVER_DONE = re.compile(r"^COVER POINTS\s+(\d+)\s*$", re.M)
# A cover property of the RTL, as the assertion macro names it
RTL_COVER = re.compile(r"`CZ_COVER\s*\(\s*(\w+)\s*,")
COMMENT = re.compile(r"//[^\n]*|/\*.*?\*/", re.S)


def parse_dat(path):
    """Points of a verilator_coverage data file, summed over instances, and the
    lines that could not be read."""
    points = collections.Counter()
    problems = []
    with open(path, errors="replace") as handle:
        for number, line in enumerate(handle, start=1):
            if line.startswith("#") or not line.strip():
                continue
            body, _, count = line.rstrip("\n").rpartition("' ")
            fields = {}
            for item in body[3:].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            if not line.startswith("C '") or not count.isdigit() \
                    or not fields.get("f") or not fields.get("l", "").isdigit() \
                    or not fields.get("t") \
                    or (fields["t"] == "user" and not (fields.get("o") and fields.get("h"))):
                problems.append(f"{path}:{number}: cannot read coverage point")
                continue
            key = (os.path.normpath(fields["f"]), int(fields["l"]),
                   fields.get("n", ""), fields["t"], fields.get("o", ""),
                   fields.get("S", ""), fields["h"] if fields["t"] == "user" else "")
            points[key] += int(count)
    return points, problems


def source_covers(root="rtl"):
    """Cover properties written in the RTL sources, as (file, name) to their lines."""
    found = collections.defaultdict(list)
    for path in sorted(glob.glob(os.path.join(root, "**", "*.sv"), recursive=True)
                       + glob.glob(os.path.join(root, "**", "*.svh"), recursive=True)):
        with open(path, errors="replace") as handle:
            text = handle.read()
        # Comments are blanked with their line breaks kept, so lines still count
        text = COMMENT.sub(lambda m: re.sub(r"[^\n]", " ", m.group(0)), text)
        for match in RTL_COVER.finditer(text):
            line = text.count("\n", 0, match.start()) + 1
            if text[text.rfind("\n", 0, match.start()) + 1:match.start()].lstrip() \
                    .startswith("`define"):
                continue
            found[(os.path.normpath(path), match.group(1))].append(line)
    return found


def span(text, line):
    lines = set()
    for part in filter(None, text.split(",")):
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {line}


def read_waivers(path):
    """Lines 'file:line', 'file:first-last' or 'file:*', 'cover NAME' or
    'property file:NAME', then '|' and a reason."""
    waivers = []
    problems = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            what, _, reason = text.partition("|")
            what, reason = what.strip(), reason.strip()
            if not reason:
                problems.append(f"{path}:{number}: waiver without a reason")
                continue
            if what.startswith("cover "):
                waivers.append({"kind": "cover", "name": what.split()[1], "reason": reason,
                                "used": False, "where": f"{path}:{number}"})
                continue
            if what.startswith("property "):
                match = re.fullmatch(r"property\s+(\S+):(\w+)", what)
                if not match:
                    problems.append(f"{path}:{number}: cannot read '{what}'")
                    continue
                waivers.append({"kind": "property", "file": os.path.normpath(match.group(1)),
                                "name": match.group(2), "reason": reason, "used": False,
                                "where": f"{path}:{number}"})
                continue
            match = re.fullmatch(r"(\S+):(\*|(\d+)(?:-(\d+))?)", what)
            if not match:
                problems.append(f"{path}:{number}: cannot read '{what}'")
                continue
            first = int(match.group(3)) if match.group(3) else 0
            last = int(match.group(4) or first) if match.group(3) else 1 << 30
            waivers.append({"kind": "lines", "file": os.path.normpath(match.group(1)),
                            "first": first, "last": last, "reason": reason, "used": False,
                            "where": f"{path}:{number}"})
    return waivers, problems


def waived(waivers, path, line):
    for waiver in waivers:
        if waiver["kind"] == "lines" and waiver["file"] == path \
                and waiver["first"] <= line <= waiver["last"]:
            return waiver
    return None


def unit_of(path):
    parts = path.split(os.sep)
    return parts[1] if len(parts) > 2 else parts[-1]


def expand(pattern):
    """Names of a pattern with {a,b} groups, every combination."""
    match = re.search(r"\{([^{}]*)\}", pattern)
    if not match:
        return [pattern]
    names = []
    for choice in match.group(1).split(","):
        names += expand(pattern[:match.start()] + choice + pattern[match.end():])
    return names


def read_points(path):
    names = {}
    with open(path) as handle:
        for text in handle:
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            pattern, _, meaning = text.partition("|")
            for name in expand(pattern.strip()):
                names[name] = meaning.strip()
    return names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("list")
    parser.add_argument("--build", default="build")
    parser.add_argument("--waivers", default="dv/coverage_waivers.txt")
    parser.add_argument("--points", default="dv/cover_points.list")
    parser.add_argument("--minimum", type=float, default=90.0, help="percent of lines and branches")
    args = parser.parse_args()
    os.chdir(ROOT)
    build = os.path.abspath(args.build)
    out = os.path.join(build, "coverage")
    failures = []

    # DATA
    entries = regress.read_list(args.list)
    files = []
    for entry in entries:
        if entry.get("nocoverage"):
            print(f"coverage: {entry['id']} runs without coverage (marked nocoverage)")
            continue
        data = os.path.join(out, regress.entry_file(entry) + ".dat")
        if os.path.exists(data):
            files.append(data)
        else:
            failures.append(f"no coverage file for {entry['id']} (run make test first)")
    if not files:
        print("\n".join(failures))
        print("coverage: no data")
        return 1
    merged = os.path.join(out, "merged.dat")
    for tool_args in (["--write", merged], ["--write-info", os.path.join(out, "merged.info")]):
        code = subprocess.run(["verilator_coverage", *tool_args, *files]).returncode
        if code != 0:
            print(f"coverage: verilator_coverage {tool_args[0]} failed with {code}")
            return 1
    points, problems = parse_dat(merged)
    if problems:
        print("\n".join(problems[:20]))
        print(f"coverage: {len(problems)} lines of {os.path.relpath(merged, ROOT)} "
              "could not be read")
        return 1
    if not points:
        print(f"coverage: no points in {os.path.relpath(merged, ROOT)}")
        return 1

    # WAIVERS
    waivers, problems = read_waivers(args.waivers)
    failures += problems

    # LINES AND BRANCHES
    line_hits = collections.defaultdict(int)
    branches = []
    covers = []
    for (path, line, column, kind, arm, lines, hier), count in points.items():
        if not path.startswith("rtl" + os.sep):
            continue
        if kind == "user":
            covers.append((hier, path, line, count))
            continue
        if kind == "line":
            for number in span(lines, line):
                line_hits[(path, number)] = max(line_hits[(path, number)], count)
        if arm in BRANCH_ARMS:
            branches.append((path, line, column, arm, count))
    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    uncovered = []
    waived_lines = waived_branches = 0
    for (path, number), count in sorted(line_hits.items()):
        waiver = waived(waivers, path, number) if count == 0 else None
        if waiver:
            waiver["used"] = True
            waived_lines += 1
            continue
        per_unit[unit_of(path)][0] += 1
        per_unit[unit_of(path)][1] += count > 0
        if count == 0:
            uncovered.append(f"{path}:{number} line")
    for path, number, column, arm, count in sorted(branches):
        waiver = waived(waivers, path, number) if count == 0 else None
        if waiver:
            waiver["used"] = True
            waived_branches += 1
            continue
        per_unit[unit_of(path)][2] += 1
        per_unit[unit_of(path)][3] += count > 0
        if count == 0:
            uncovered.append(f"{path}:{number} {arm} (column {column})")
    with open(os.path.join(out, "uncovered.txt"), "w") as handle:
        handle.write("\n".join(uncovered) + "\n")

    print(f"{'unit':8} {'lines':>15} {'%':>6} {'branches':>15} {'%':>6}")
    totals = [0, 0, 0, 0]
    for unit, (lines, lines_hit, arms, arms_hit) in sorted(per_unit.items()):
        for i, value in enumerate((lines, lines_hit, arms, arms_hit)):
            totals[i] += value
        print(f"{unit:8} {lines_hit:7}/{lines:<7} {100.0 * lines_hit / max(lines, 1):6.1f} "
              f"{arms_hit:7}/{arms:<7} {100.0 * arms_hit / max(arms, 1):6.1f}")
    line_pct = 100.0 * totals[1] / max(totals[0], 1)
    branch_pct = 100.0 * totals[3] / max(totals[2], 1)
    print(f"{'all':8} {totals[1]:7}/{totals[0]:<7} {line_pct:6.1f} "
          f"{totals[3]:7}/{totals[2]:<7} {branch_pct:6.1f}")
    print(f"waived: {waived_lines} lines, {waived_branches} branches; "
          f"uncovered list in {os.path.relpath(os.path.join(out, 'uncovered.txt'), ROOT)}")
    print(f"METRIC line_coverage_pct {line_pct:.1f}")
    print(f"METRIC branch_coverage_pct {branch_pct:.1f}")
    if totals[0] == 0 or totals[2] == 0:
        failures.append("no RTL line or branch points in the data")
    if line_pct < args.minimum:
        failures.append(f"line coverage {line_pct:.1f} % is below {args.minimum:.0f} %")
    if branch_pct < args.minimum:
        failures.append(f"branch coverage {branch_pct:.1f} % is below {args.minimum:.0f} %")
    for waiver in waivers:
        if waiver["kind"] == "lines" and not waiver["used"]:
            print(f"note: waiver at {waiver['where']} matches no uncovered line")

    # RTL COVER PROPERTIES
    # A property counts as hit when any instance in any bench hit it, so the
    # counts are merged by file, line and name. Verilator names a property
    # inside a generate block after the block, and the name is its last part.
    # A property the RTL sources hold and no bench built is not hit either.
    properties = {}
    for hier, path, line, count in covers:
        name = hier.rsplit(".", 1)[-1].split("__DOT__")[-1]
        entry = properties.setdefault((path, line, name), {"count": 0, "benches": set(),
                                                           "instances": 0})
        entry["count"] += count
        entry["benches"].add(hier.split(".", 1)[0])
        entry["instances"] += 1
    written = source_covers()
    if not written:
        failures.append("no cover property found in the RTL sources")
    if not properties:
        failures.append("no RTL cover property in the coverage data")
    for (path, name), lines in written.items():
        built = {line for (p, line, n) in properties if (p, n) == (path, name)}
        if not built:
            for line in lines:
                properties[(path, line, name)] = {"count": 0, "benches": set(), "instances": 0}
        elif len(built) < len(lines):
            failures.append(f"cannot tell which of the {len(lines)} cover properties {name} in "
                            f"{path} the data holds")
    property_waivers = {(w["file"], w["name"]): w for w in waivers if w["kind"] == "property"}
    unhit = []
    waived_properties = []
    for (path, line, name), entry in sorted(properties.items()):
        if entry["count"] > 0:
            continue
        waiver = property_waivers.get((path, name))
        where = f"{path}:{line}"
        if waiver:
            waiver["used"] = True
            waived_properties.append(f"  waived  {where:40} {name:32} {waiver['reason']}")
            continue
        seen = (f"{entry['instances']} instances in {len(entry['benches'])} benches"
                if entry["instances"] else "in no bench's build")
        unhit.append(f"  UNHIT   {where:40} {name:32} {seen}")
    hit = sum(1 for entry in properties.values() if entry["count"] > 0)
    print(f"RTL cover properties, merged over instances: {hit} hit, {len(waived_properties)} "
          f"waived, {len(unhit)} unhit, of {len(properties)} ({len(covers)} instances)")
    for text in waived_properties + unhit:
        print(text)
    print(f"METRIC rtl_cover_properties_unhit {len(unhit)}")
    if unhit:
        failures.append(f"{len(unhit)} RTL cover properties hit in no bench and not waived")
    for waiver in property_waivers.values():
        key = (waiver["file"], waiver["name"])
        if not any((path, name) == key for path, _, name in properties):
            failures.append(f"waiver at {waiver['where']} names no cover property of the RTL")
        elif not waiver["used"]:
            print(f"note: waiver at {waiver['where']} names a cover property that was hit")

    # TEST PLAN COVER POINTS
    wanted = read_points(args.points)
    hits = collections.Counter()
    for entry in entries:
        if entry["kind"] != "top":
            continue
        log = os.path.join(build, "logs", regress.entry_file(entry) + ".log")
        text = open(log, errors="replace").read() if os.path.exists(log) else ""
        if not COVER_DONE.search(text):
            failures.append(f"{entry['id']}: no cover point report in its log")
            continue
        for name, count in COVER_LINE.findall(text):
            hits[name] += int(count)
    for name, meaning in wanted.items():
        if meaning.startswith("rtl:"):
            prop = meaning.split()[0][len("rtl:"):]
            hits[name] += sum(c[3] for c in covers
                              if c[0].startswith("tb_top.") and c[0].endswith("." + prop))
    cover_waivers = {}
    for waiver in waivers:
        if waiver["kind"] == "cover":
            for name in expand(waiver["name"]):
                cover_waivers[name] = waiver
    missed = 0
    print("test plan cover points:")
    for name in wanted:
        if hits[name] > 0:
            print(f"  hit     {name:44} {hits[name]}")
        elif name in cover_waivers:
            print(f"  waived  {name:44} {cover_waivers[name]['reason']}")
        else:
            print(f"  MISSED  {name:44} {wanted[name]}")
            missed += 1
    for name in sorted(n for n in hits if hits[n] and n not in wanted):
        failures.append(f"cover point {name} is reported but not listed in {args.points}")
    for name in sorted(set(cover_waivers) - set(wanted)):
        failures.append(f"waiver names cover point {name}, which is not listed")
    print(f"cover points: {sum(1 for n in wanted if hits[n] > 0)} hit, "
          f"{sum(1 for n in wanted if hits[n] == 0 and n in cover_waivers)} waived, "
          f"{missed} missed, of {len(wanted)}")
    if missed:
        failures.append(f"{missed} test plan cover points missed")

    for failure in failures:
        print(f"coverage: {failure}")
    print("coverage " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
