#!/usr/bin/env python3
"""Power of every unit with OpenSTA, with activity from a scene run.

The simulation's SAIF names RTL signals and the synthesized netlists name
cells. Each flop of a netlist is named after the RTL register bit it holds
(with the flop type after a "$"), a clock gate after its wrapper and a macro
after its place in the RAM wrapper, so their output pins take the toggle
counts of those signals, and the unit's ports take the ports' counts. The
activity is written as a SAIF in the netlist's names and read by
syn/power.tcl, which also lists the pins it annotated.
"""

import argparse
import concurrent.futures
import gzip
import os
import re
import subprocess
import sys

NET_LINE = re.compile(r"^\s*\(((?:\\.|[^\s\\])+)\s+\(T0 (\d+)\)\s+\(T1 (\d+)\).*\(TC (\d+)\)\)\s*$")
CELL_LINE = re.compile(r"^\s+(\\\S+|[A-Za-z_][\w$]*)\s+(\\\S+|[A-Za-z_][\w$]*)\s*\($")
PORT_LINE = re.compile(r"^\s*(input|output|inout)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|[\w$]+)\s*;")
MACRO_DATA = {"fakeregfile_32x46": 46, "fakeregfile_64x64": 64, "fakeregfile_128x64": 64,
              "fakeram7_64x256": 256}


def parse_args():
    parser = argparse.ArgumentParser()
    parser.add_argument("--saif", required=True)
    parser.add_argument("--design-scope", required=True, help="SAIF scope of cz_top, e.g. tb_top/dut")
    parser.add_argument("--libs", required=True, help="file with the liberty files")
    parser.add_argument("--units", required=True, nargs="+",
                        help="unit:top:instance:synthesis work folder, one per unit")
    parser.add_argument("--work", required=True)
    parser.add_argument("--sta", default="sta")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--min-share", type=float, default=90.0,
                        help="least share of sequential outputs annotated, in percent")
    return parser.parse_args()


def unescape_saif(name):
    return re.sub(r"\\(.)", r"\1", name)


def escape_saif(name):
    return re.sub(r"([\[\]\\()])", r"\\\1", name)


def plain_name(name):
    """Verilog identifier without its escape."""
    return name[1:] if name.startswith("\\") else name


# ===========================================================================
# SIMULATION ACTIVITY
# ===========================================================================
def read_simulation(path, design, scopes_wanted):
    """Toggle counts of the design's own nets and of every net below the wanted
    scopes, by scope path and bit name."""
    nets = {}
    groups = []  # kind of each open group, and the instance names of the open scopes
    names = []
    duration = None
    timescale = None
    current = None
    with open(path, errors="replace") as handle:
        for line in handle:
            text = line.strip()
            if not text or text.startswith("//"):
                continue
            if text.startswith("(INSTANCE"):
                parts = text.split(None, 1)
                if len(parts) != 2:
                    sys.exit(f"power_units: cannot parse '{text}' in {path}")
                groups.append("I")
                names.append(unescape_saif(parts[1].strip('"')))
                scope = "/".join(names)
                current = None
                if scope == design or any(scope == w or scope.startswith(w + "/")
                                          for w in scopes_wanted):
                    current = nets.setdefault(scope, {})
            elif text == "(NET" or text == "(SAIFILE":
                groups.append(text[1:])
            elif text == ")":
                if not groups:
                    sys.exit(f"power_units: unbalanced ')' in {path}")
                if groups.pop() == "I":
                    names.pop()
                    scope = "/".join(names)
                    current = nets.get(scope)
            elif text.startswith("(DURATION"):
                duration = int(text.split()[1].rstrip(")"))
            elif text.startswith("(TIMESCALE"):
                timescale = text[len("(TIMESCALE"):].strip().rstrip(")").strip()
            elif groups and groups[-1] == "NET":
                if current is None:
                    continue
                match = NET_LINE.match(line)
                if not match:
                    sys.exit(f"power_units: cannot parse '{text}' in {path}")
                current[unescape_saif(match.group(1))] = (int(match.group(2)), int(match.group(3)),
                                                          int(match.group(4)))
            elif not re.match(r"^\((SAIFVERSION|DIRECTION|PROGRAM_NAME|DIVIDER|DESIGN|DATE|VENDOR|VERSION)\b",
                              text):
                sys.exit(f"power_units: cannot parse '{text}' in {path}")
    if groups:
        sys.exit(f"power_units: {path} ends inside a group")
    if duration is None or timescale is None:
        sys.exit(f"power_units: {path} has no DURATION or TIMESCALE")
    return nets, duration, timescale


# ===========================================================================
# LIBERTY AND NETLIST
# ===========================================================================
def read_liberty(files):
    """Output pins of every sequential cell and macro, by cell name."""
    sequential = {}
    for path in files:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt", errors="replace") as handle:
            cell = None
            outputs = []
            is_sequential = False
            depth = 0
            cell_depth = 0
            group = None
            group_depth = 0
            for line in handle:
                text = line.strip()
                match = re.match(r"^cell\s*\(\s*\"?([\w$]+)\"?\s*\)", text)
                if match and cell is None:
                    cell = match.group(1)
                    outputs = []
                    is_sequential = False
                    cell_depth = depth
                elif cell is not None:
                    pin = re.match(r"^(pin|bus)\s*\(\s*\"?([\w$]+)\"?\s*\)", text)
                    if pin and group is None:
                        group = pin.group(2)
                        group_kind = pin.group(1)
                        group_depth = depth
                    if group is not None and re.match(r"^direction\s*:\s*\"?output", text):
                        outputs.append((group, group_kind))
                    if re.match(r"^(ff|latch|memory)\s*\(", text) or \
                            text.startswith("clock_gating_integrated_cell"):
                        is_sequential = True
                depth += text.count("{") - text.count("}")
                if group is not None and depth <= group_depth:
                    group = None
                if cell is not None and depth <= cell_depth:
                    if is_sequential:
                        sequential[cell] = outputs
                    cell = None
    if not sequential:
        sys.exit("power_units: no sequential cell in the liberty files")
    return sequential


def read_netlist(path, top, sequential):
    """Modules of a netlist: leaf sequential cells, submodule instances and the top's ports."""
    modules = {}
    ports = []
    current = None
    with open(path, errors="replace") as handle:
        for line in handle:
            if line.startswith("module "):
                name = line.split()[1].split("(")[0]
                current = modules.setdefault(plain_name(name), {"cells": [], "children": []})
                current_name = plain_name(name)
                continue
            if current is None:
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            match = CELL_LINE.match(line)
            if match:
                kind, name = plain_name(match.group(1)), plain_name(match.group(2))
                if kind in sequential:
                    current["cells"].append((kind, name))
                elif not kind.endswith("_ASAP7_75t_R"):
                    current["children"].append((kind, name))
                continue
            if current_name == top:
                port = PORT_LINE.match(line)
                if port:
                    base = plain_name(port.group(4))
                    if port.group(2) is None:
                        ports.append(base)
                    else:
                        high, low = int(port.group(2)), int(port.group(3))
                        for bit in range(min(high, low), max(high, low) + 1):
                            ports.append(f"{base}[{bit}]")
    if top not in modules:
        sys.exit(f"power_units: module {top} not found in {path}")
    return modules, ports


# ===========================================================================
# MAPPING
# ===========================================================================
def output_pins(kind, sequential):
    pins = []
    for name, group_kind in sequential[kind]:
        if group_kind == "bus":
            width = MACRO_DATA.get(kind)
            if width is None:
                sys.exit(f"power_units: no width known for bus {name} of {kind}")
            pins.extend(f"{name}[{bit}]" for bit in range(width))
        else:
            pins.append(name)
    return pins


def rtl_source(kind, cell, pin, scope, nets):
    """Simulation scope, net and inversion that give a cell output its activity."""
    parts = cell.split(".")
    if kind.startswith("ICG"):
        return "/".join([scope] + parts[:-1]), "clk_o", False
    if kind in MACRO_DATA:
        # g_macro.g_bank[b].g_slice[s].g_<shape>.u_ram of the two-port wrapper or
        # g_macro.g_<shape>.g_slice[s].u_ram of the single-port one
        pin_match = re.match(r"(rdata_out|rd_out)\[(\d+)\]$", pin)
        if "g_macro" not in parts or not pin_match:
            return None
        where = parts.index("g_macro")
        slices = [re.match(r"g_slice\[(\d+)\]$", part) for part in parts[where:]]
        slices = [found for found in slices if found]
        if len(slices) != 1:
            return None
        bit = int(slices[0].group(1)) * MACRO_DATA[kind] + int(pin_match.group(2))
        return "/".join([scope] + parts[:where]), f"rdata_o[{bit}]", False
    if "$" not in cell:
        return None
    base = cell.split("$", 1)[0]
    if not base:
        return None
    parts = base.split(".")
    return "/".join([scope] + parts[:-1]), parts[-1], pin.startswith("QN")


def build_activity(unit, top, modules, ports, sequential, nets, scope):
    """SAIF entries in the netlist's names, and the sequential output pins."""
    entries = []  # (instance path parts, pin, (T0, T1, TC))
    seq_pins = []
    missing = []

    def walk(module, path, sim_scope):
        for kind, cell in modules[module]["cells"]:
            for pin in output_pins(kind, sequential):
                full = "/".join(path + [cell, pin])
                seq_pins.append(full)
                # read_saif splits instance names at "/", so such a cell cannot be annotated
                source = None if "/" in cell or any("/" in p for p in path) else rtl_source(
                    kind, cell, pin, sim_scope, nets)
                counts = None
                if source is not None:
                    sim_path, net, inverted = source
                    counts = nets.get(sim_path, {}).get(net)
                    if counts is not None and inverted:
                        counts = (counts[1], counts[0], counts[2])
                if counts is None:
                    missing.append(full)
                    continue
                entries.append((path + [cell], pin, counts))
        for kind, child in modules[module]["children"]:
            if kind not in modules:
                continue
            walk(kind, path + [child], "/".join([sim_scope] + child.split(".")))

    walk(top, [], scope)
    port_missing = []
    for port in ports:
        counts = nets.get(scope, {}).get(port)
        if counts is None:
            port_missing.append(port)
            continue
        entries.append(([], port, counts))
    return entries, seq_pins, missing, port_missing


def write_saif(path, root, instance, entries, duration, timescale):
    tree = {}
    for parts, pin, counts in entries:
        node = tree
        for part in parts:
            node = node.setdefault(("I", part), {})
        node.setdefault(("N", None), []).append((pin, counts))

    def emit(handle, node, indent):
        nets = node.get(("N", None), [])
        if nets:
            handle.write(f"{indent}(NET\n")
            for pin, (t0, t1, tc) in nets:
                handle.write(f"{indent} ({escape_saif(pin)} (T0 {t0}) (T1 {t1}) (TC {tc}))\n")
            handle.write(f"{indent})\n")
        for key, child in node.items():
            if key[0] == "I":
                handle.write(f"{indent}(INSTANCE {escape_saif(key[1])}\n")
                emit(handle, child, indent + " ")
                handle.write(f"{indent})\n")

    with open(path, "w") as handle:
        handle.write('(SAIFILE\n(SAIFVERSION "2.0")\n(DIRECTION "backward")\n(DIVIDER / )\n')
        handle.write(f"(TIMESCALE {timescale})\n(DURATION {duration})\n")
        handle.write(f"(INSTANCE {root}\n (INSTANCE {escape_saif(instance)}\n")
        emit(handle, tree, "  ")
        handle.write(" )\n)\n)\n")


# ===========================================================================
# OPENSTA
# ===========================================================================
def power_total(text, section, log):
    for line in text.split(section, 1)[1].splitlines():
        if line.startswith("Total"):
            return [float(v) for v in line.split()[1:5]]
    sys.exit(f"power_units: no Total line after '{section}' in {log}")


def run_sta(args, libs, top, netlist, sdc, scope, saif, clock_share, log):
    env = dict(os.environ, CZ_SYN_LIBS=libs, CZ_SYN_NETLIST=netlist, CZ_SYN_TOP=top,
               CZ_SYN_SDC=sdc, CZ_POWER_SCOPE=scope, CZ_POWER_SAIF=saif,
               CZ_POWER_CLOCK_SHARE=f"{clock_share:.6f}")
    with open(log, "w") as handle:
        code = subprocess.run([args.sta, "-no_init", "-no_splash", "-exit", "syn/power.tcl"],
                              env=env, stdout=handle, stderr=subprocess.STDOUT).returncode
    text = open(log, errors="replace").read()
    if code != 0:
        sys.exit(f"power_units: sta exited with {code}, see {log}")
    if re.search(r"^(Error|\[ERROR)", text, re.M):
        sys.exit(f"power_units: sta reported an error, see {log}")
    for section in ("== ANNOTATION", "== ANNOTATED PINS", "== POWER\n",
                    "== POWER WITH THE GATED CLOCK"):
        if section not in text:
            sys.exit(f"power_units: sta report lacks '{section}', see {log}")
    annotated = set()
    listing = text.split("== ANNOTATED PINS", 1)[1].split("== POWER", 1)[0]
    for line in listing.splitlines():
        found = re.match(r"^\s*saif\s+(\S+)\s*$", line)
        if found:
            annotated.add(found.group(1))
    free = power_total(text.split("== POWER WITH THE GATED CLOCK", 1)[0], "== POWER\n", log)
    gated = power_total(text, "== POWER WITH THE GATED CLOCK", log)
    return annotated, free, gated


def main():
    args = parse_args()
    os.makedirs(args.work, exist_ok=True)
    libs = open(args.libs).read().split()
    if not libs:
        sys.exit(f"power_units: {args.libs} names no liberty file")
    design = args.design_scope.strip("/")
    units = []
    for spec in args.units:
        fields = spec.split(":")
        if len(fields) != 4:
            sys.exit(f"power_units: '{spec}' is not unit:top:instance:folder")
        units.append(fields)

    sequential = read_liberty(libs)
    nets, duration, timescale = read_simulation(
        args.saif, design, [f"{design}/{instance}" for _, _, instance, _ in units])

    jobs = []
    for unit, top, instance, work in units:
        netlist = os.path.join(work, "results", "asap7", top, "base", "1_2_yosys.v")
        sdc = os.path.join(work, f"{top}.sdc")
        for path in (netlist, sdc):
            if not os.path.isfile(path) or os.path.getsize(path) == 0:
                sys.exit(f"power_units: {unit}: {path} missing (make synth UNIT={unit})")
        scope = f"{design}/{instance}"
        if scope not in nets:
            sys.exit(f"power_units: {unit}: scope {scope} not in {args.saif}")
        modules, ports = read_netlist(netlist, top, sequential)
        entries, seq_pins, missing, port_missing = build_activity(unit, top, modules, ports,
                                                                  sequential, nets, scope)
        saif = os.path.join(args.work, f"{unit}.saif")
        write_saif(saif, "power", instance, entries, duration, timescale)
        with open(os.path.join(args.work, f"{unit}_unmapped.txt"), "w") as handle:
            handle.write("".join(f"{pin}\n" for pin in missing + port_missing))
        # OpenSTA takes clock pins from the SDC clock, so the gated clock's share is printed
        free = nets.get(design, {}).get("clk_i")
        gated = nets.get(scope, {}).get("clk_i")
        if free is None or gated is None or free[2] == 0:
            sys.exit(f"power_units: {unit}: no clk_i toggle count in the SAIF")
        clock_share = gated[2] / free[2]
        jobs.append((unit, top, instance, netlist, sdc, saif, seq_pins, ports, work, clock_share))

    def measure(job):
        unit, top, instance, netlist, sdc, saif, seq_pins, ports, work, clock_share = job
        log = os.path.join(args.work, f"{unit}_sta.log")
        annotated, free, total = run_sta(args, " ".join(libs), top, netlist, sdc,
                                         f"power/{instance}", saif, clock_share, log)
        seq_annotated = sum(1 for pin in seq_pins if pin in annotated)
        port_annotated = sum(1 for port in ports if port in annotated)
        return (unit, instance, work, len(seq_pins), seq_annotated, len(ports), port_annotated,
                total, clock_share, free)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        rows = list(pool.map(measure, jobs))

    print(f"{'unit':7} {'instance':14} {'internal':>10} {'switching':>10} {'leakage':>10} "
          f"{'total':>10}  sequential outputs annotated     ports annotated  clock on"
          f"  total, clock always on")
    sums = [0.0] * 4
    free_sum = 0.0
    short = []
    for unit, instance, work, seq, seq_ok, port_count, port_ok, total, clock_share, free in rows:
        sums = [a + b for a, b in zip(sums, total)]
        free_sum += free[3]
        share = 100.0 * seq_ok / seq if seq else 0.0
        if share < args.min_share:
            short.append(f"{unit} {share:.1f} %")
        print(f"{unit:7} {instance:14} " + " ".join(f"{v * 1e3:10.3f}" for v in total)
              + f"  {seq_ok:7} of {seq:7} ({share:5.1f} %)  {port_ok:5} of {port_count:5}"
              + f"  {100.0 * clock_share:5.1f} %  {free[3] * 1e3:10.3f}")
    print(f"{'total':7} {'':14} " + " ".join(f"{v * 1e3:10.3f}" for v in sums)
          + f"  (mW, WC){'':49}{free_sum * 1e3:10.3f}")
    for unit, instance, work, *_ in rows:
        print(f"netlist: {unit}: {os.path.join(work, 'results', 'asap7')}")
    for unit, instance, work, seq, seq_ok, port_count, port_ok, total, clock_share, free in rows:
        print(f"METRIC power_{unit}_mw {total[3] * 1e3:.3f}")
        print(f"METRIC power_{unit}_clock_always_on_mw {free[3] * 1e3:.3f}")
        print(f"METRIC power_{unit}_sequential_annotated_share "
              f"{(seq_ok / seq if seq else 0.0):.4f}")
    print(f"METRIC power_units_mw {sums[3] * 1e3:.3f}")
    print(f"METRIC power_units_clock_always_on_mw {free_sum * 1e3:.3f}")
    if short:
        print(f"power_units: sequential outputs annotated below {args.min_share:.0f} %: "
              + ", ".join(short))
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
