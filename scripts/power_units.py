#!/usr/bin/env python3
"""Power of each synthesized unit with OpenSTA, from the SAIF of a scene run.

Each unit's netlist is timed with syn/power.tcl once per instance of its top
module in the simulated design. The instance is found in the SAIF as the
scope under the design that has a net for every port of the netlist's top.
"""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys

NET_LINE = re.compile(r"^\s*\(((?:\\.|[^\s\\])+)\s+\(T0")


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--saif", required=True)
    parser.add_argument("--design-scope", required=True, help="SAIF scope of cz_top, e.g. tb_top/dut")
    parser.add_argument("--syn-work", required=True, help="WORK_HOME of the unit synthesis runs")
    parser.add_argument("--libs", required=True, help="file with the liberty files")
    parser.add_argument("--units", required=True, nargs="+", help="unit=top[,top] pairs to report")
    parser.add_argument("--absent", nargs="*", default=[], help="unit=reason pairs not reported")
    parser.add_argument("--work", required=True)
    parser.add_argument("--sta", default="sta")
    parser.add_argument("--jobs", type=int, default=2)
    return parser.parse_args()


def unescape(name):
    return re.sub(r"\\(.)", r"\1", name)


def read_saif_scopes(path):
    """Net base names of every instance scope, by scope path."""
    scopes = {}
    stack = []  # ("I", name) or ("N", None)
    with open(path, errors="replace") as handle:
        for line in handle:
            text = line.strip()
            if text.startswith("(INSTANCE"):
                parts = text.split(None, 1)
                if len(parts) != 2:
                    sys.exit(f"power_units: cannot parse '{text}' in {path}")
                stack.append(("I", unescape(parts[1].strip('"'))))
                scopes.setdefault("/".join(n for k, n in stack if k == "I"), set())
            elif text == "(NET":
                stack.append(("N", None))
            elif text == ")":
                if stack:
                    stack.pop()
            elif stack and stack[-1][0] == "N":
                match = NET_LINE.match(line)
                if match:
                    base = unescape(match.group(1)).split("[", 1)[0]
                    scopes["/".join(n for k, n in stack if k == "I")].add(base)
    if not scopes:
        sys.exit(f"power_units: no instance in {path}")
    if stack:
        sys.exit(f"power_units: {path} ends inside a scope")
    return scopes


def paren_depth(text):
    text = re.sub(r"\\.", "", text)
    return text.count("(") - text.count(")")


def keep_design(path, root, out):
    """Copies the SAIF with only the root instance, because the simulator also
    writes one root instance per package and OpenSTA reads only one."""
    kept = 0
    with open(path, errors="replace") as source, open(out, "w") as target:
        depth = 0
        copying = True
        for line in source:
            text = line.strip()
            if depth == 1 and text.startswith("(INSTANCE"):
                copying = text.split(None, 1)[1].strip('"') == root
                kept += copying
            if copying or depth == 0:
                target.write(line)
            depth += paren_depth(text)
            if depth == 1:
                copying = True
    if kept != 1:
        sys.exit(f"power_units: {path} has {kept} root instances named {root}")


def netlist_ports(path, top):
    with open(path, errors="replace") as handle:
        text = handle.read()
    match = re.search(r"^module\s+" + re.escape(top) + r"\s*\(([^;]*)\);", text, re.M)
    if not match:
        sys.exit(f"power_units: module {top} not found in {path}")
    return {unescape(p.strip()).split("[", 1)[0] for p in match.group(1).split(",") if p.strip()}


def run_sta(args, libs, top, netlist, sdc, scope, saif, log):
    env = dict(os.environ, CZ_SYN_LIBS=libs, CZ_SYN_NETLIST=netlist, CZ_SYN_TOP=top,
               CZ_SYN_SDC=sdc, CZ_POWER_SCOPE=scope, CZ_POWER_SAIF=saif)
    with open(log, "w") as handle:
        code = subprocess.run([args.sta, "-no_init", "-no_splash", "-exit", "syn/power.tcl"],
                              env=env, stdout=handle, stderr=subprocess.STDOUT).returncode
    text = open(log, errors="replace").read()
    if code != 0:
        sys.exit(f"power_units: sta exited with {code}, see {log}")
    if re.search(r"^(Error|\[ERROR)", text, re.M):
        sys.exit(f"power_units: sta reported an error, see {log}")
    if "== ANNOTATION" not in text or "== POWER" not in text:
        sys.exit(f"power_units: sta report lacks a section, see {log}")
    annotation = text.split("== ANNOTATION", 1)[1].split("== POWER", 1)[0]
    counts = {}
    for line in annotation.splitlines():
        found = re.match(r"^\s*(\S+)\s+(\d+)\s*$", line)
        if found:
            counts[found.group(1)] = int(found.group(2))
    if "unannotated" not in counts:
        sys.exit(f"power_units: no unannotated count in {log}")
    total = None
    for line in text.split("== POWER", 1)[1].splitlines():
        if line.startswith("Total"):
            fields = line.split()
            total = [float(v) for v in fields[1:5]]
            break
    if total is None:
        sys.exit(f"power_units: no Total line in {log}")
    return counts, total


def main():
    args = parse_args()
    os.makedirs(args.work, exist_ok=True)
    libs = open(args.libs).read().strip()
    if not libs:
        sys.exit(f"power_units: {args.libs} names no liberty file")
    design = args.design_scope.strip("/")
    saif = os.path.join(args.work, "design.saif")
    keep_design(args.saif, design.split("/")[0], saif)
    scopes = read_saif_scopes(saif)
    if design not in scopes:
        sys.exit(f"power_units: scope {design} not in {args.saif}")

    jobs = []
    for pair in args.units:
        unit, _, tops = pair.partition("=")
        for top in tops.split(","):
            base = os.path.join(args.syn_work, "results", "asap7", top, "base")
            netlist = os.path.join(base, "1_2_yosys.v")
            sdc = os.path.join(args.syn_work, f"{top}.sdc")
            for path in (netlist, sdc):
                if not os.path.isfile(path) or os.path.getsize(path) == 0:
                    sys.exit(f"power_units: {unit}: {path} missing (run make synth UNIT={unit})")
            ports = netlist_ports(netlist, top)
            found = sorted(s for s, nets in scopes.items()
                           if s.startswith(design + "/") and ports <= nets)
            if not found:
                sys.exit(f"power_units: {unit}: no instance of {top} in {args.saif}")
            for scope in found:
                jobs.append((unit, top, netlist, sdc, scope))

    def measure(job):
        unit, top, netlist, sdc, scope = job
        label = scope[len(design) + 1:]
        log = os.path.join(args.work, f"{top}__{label.replace('/', '.')}.log")
        counts, total = run_sta(args, libs, top, netlist, sdc, scope, saif, log)
        annotated = sum(v for k, v in counts.items() if k != "unannotated")
        pins = annotated + counts["unannotated"]
        print(f"{unit:6} {label:32} annotated {annotated:7}/{pins:7} pins "
              f"({100.0 * annotated / max(1, pins):5.1f} %)  total {total[3] * 1e3:8.3f} mW",
              flush=True)
        return unit, top, label, annotated, pins, total

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(measure, jobs))

    print()
    print(f"{'unit':6} {'instance':32} {'internal':>10} {'switching':>10} {'leakage':>10} "
          f"{'total':>10}  annotated")
    sums = [0.0] * 4
    for unit, top, label, annotated, pins, total in rows:
        sums = [a + b for a, b in zip(sums, total)]
        print(f"{unit:6} {label:32} " + " ".join(f"{v * 1e3:10.3f}" for v in total)
              + f"  {100.0 * annotated / max(1, pins):5.1f} %")
    print(f"{'sum':6} {'':32} " + " ".join(f"{v * 1e3:10.3f}" for v in sums) + "  (mW)")
    for pair in args.absent:
        unit, _, reason = pair.partition("=")
        print(f"not in: {unit}: {reason}")
    print(f"METRIC power_units_mw {sums[3] * 1e3:.3f}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
