#!/usr/bin/env python3
"""Compare the cell models of cell_models.py with the platform's cell models in Icarus."""

import argparse
import os
import re
import subprocess
import sys

# the platform's model, our module, and our module's body written into a netlist
MODELS = {"reference": "", "lean": "_lean", "inline": "_inline"}
RESULT_RE = re.compile(r"^CELL (\S+) (PASSED|FAILED) (.*)$")


def fail(message):
    print(f"check_cells: {message}", file=sys.stderr)
    sys.exit(1)


def read_list(path):
    cells = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 5 or fields[1] not in ("combinational", "sequential"):
                fail(f"cannot read {line.strip()!r} in {path}")
            inputs = [] if fields[3] == "-" else fields[3].split(",")
            cells.append((fields[0], fields[1] == "sequential", inputs, fields[4].split(",")))
    if not cells:
        fail(f"no cells in {path}")
    return cells


def testbench(cells, steps, seed):
    lines = ["`timescale 1ns / 1ps", "", "module tb_cell_check;", "  integer index;",
             "  integer pick;", "  integer mismatches;", "  integer seen;", "  integer changes;",
             f"  integer seed = {seed};", ""]
    checks = []
    for number, (name, sequential, inputs, outputs) in enumerate(cells):
        width = max(len(inputs), 1)
        stimulus = f"stimulus_{number}"
        lines.append(f"  reg [{width - 1}:0] {stimulus};")
        for model in MODELS:
            lines.append(f"  wire [{len(outputs) - 1}:0] {model}_{number};")
        for model in MODELS:
            module = name + MODELS[model]
            pins = [f".{pin}({stimulus}[{bit}])" for bit, pin in enumerate(inputs)]
            pins += [f".{pin}({model}_{number}[{bit}])" for bit, pin in enumerate(outputs)]
            lines.append(f"  {module} u_{model}_{number} ({', '.join(pins)});")
        lines.append("")

        reference = f"reference_{number}"
        lean = f"lean_{number}"
        inline = f"inline_{number}"
        compare = (f"if ({reference} !== {lean} || {reference} !== {inline}) begin "
                   "mismatches = mismatches + 1; "
                   f"if (mismatches <= 4) $display(\"MISMATCH {name} at %0t inputs %b reference %b "
                   f"module %b inline %b\", $time, {stimulus}, {reference}, {lean}, {inline}); end")
        body = [f"    // {name}", "    mismatches = 0;"]
        if not sequential:
            vectors = 2 ** len(inputs)
            body += [f"    for (index = 0; index < {vectors}; index = index + 1) begin",
                     f"      {stimulus} = index;",
                     "      #1;",
                     f"      if (^{reference} === 1'bx) mismatches = mismatches + 1;",
                     f"      {compare}",
                     "    end",
                     f"    if (mismatches == 0) $display(\"CELL {name} PASSED {vectors} input "
                     "combinations\");",
                     f"    else $display(\"CELL {name} FAILED %0d of {vectors} input "
                     "combinations\", mismatches);"]
        else:
            # Every step flips one input and compares after the cell has settled.
            # The pairs of input values and flipped input are counted, and every
            # one of them must occur for the cell to pass.
            pairs = (2 ** len(inputs)) * len(inputs)
            body += [f"    {stimulus} = $random(seed);",
                     "    #1;",
                     f"    {compare}",
                     f"    begin : pairs_{number}",
                     f"      reg [{pairs - 1}:0] hit;",
                     f"      reg [{len(outputs) - 1}:0] last;",
                     "      hit = 0;",
                     "      changes = 0;",
                     f"      last = {reference};",
                     f"      for (index = 0; index < {steps}; index = index + 1) begin",
                     f"        pick = {{$random(seed)}} % {len(inputs)};",
                     f"        hit[{stimulus} * {len(inputs)} + pick] = 1'b1;",
                     f"        {stimulus}[pick] = ~{stimulus}[pick];",
                     "        #1;",
                     f"        if (^{reference} === 1'bx) mismatches = mismatches + 1;",
                     f"        {compare}",
                     f"        if ({reference} !== last) changes = changes + 1;",
                     f"        last = {reference};",
                     "      end",
                     "      seen = 0;",
                     f"      for (index = 0; index < {pairs}; index = index + 1) "
                     "seen = seen + hit[index];",
                     "    end",
                     f"    if (mismatches == 0 && seen == {pairs} && changes > 0)",
                     f"      $display(\"CELL {name} PASSED {steps} steps, %0d of {pairs} input "
                     "and flip pairs, %0d output changes\", seen, changes);",
                     f"    else $display(\"CELL {name} FAILED %0d mismatches, %0d of {pairs} input "
                     "and flip pairs, %0d output changes\", mismatches, seen, changes);"]
        checks += body + [""]
    lines += ["  initial begin"] + checks + ["    $display(\"CHECK DONE\");", "    $finish;",
                                              "  end", "endmodule", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", required=True, help="the cell list of cell_models.py")
    parser.add_argument("--models", required=True, help="the --check-out file of cell_models.py")
    parser.add_argument("--work", required=True)
    parser.add_argument("--steps", type=int, default=4000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("reference", nargs="+", help="the platform's cell models")
    args = parser.parse_args()

    cells = read_list(args.list)
    for name, sequential, inputs, _ in cells:
        if sequential and not inputs:
            fail(f"sequential cell {name} has no inputs")
    os.makedirs(args.work, exist_ok=True)
    bench = os.path.join(args.work, "tb_cell_check.v")
    with open(bench, "w", encoding="utf-8") as handle:
        handle.write(testbench(cells, args.steps, args.seed))

    image = os.path.join(args.work, "cell_check.vvp")
    build = subprocess.run(["iverilog", "-g2012", "-o", image, "-s", "tb_cell_check"]
                           + args.reference + [args.models, bench],
                           capture_output=True, text=True, check=False)
    if build.returncode != 0:
        print(build.stdout + build.stderr)
        fail("the comparison did not build")
    run = subprocess.run(["vvp", "-n", image], capture_output=True, text=True, check=False)
    with open(os.path.join(args.work, "cell_check.log"), "w", encoding="utf-8") as handle:
        handle.write(run.stdout + run.stderr)

    results = {}
    for line in run.stdout.splitlines():
        match = RESULT_RE.match(line)
        if match:
            results[match.group(1)] = (match.group(2), match.group(3))
        elif line.startswith("MISMATCH"):
            print(line)
    failed = 0
    for name, _, _, _ in cells:
        status, detail = results.get(name, ("FAILED", "not checked"))
        print(f"{name:28s} {status} {detail}")
        failed += status != "PASSED"
    if run.returncode != 0 or "CHECK DONE" not in run.stdout:
        fail(f"the comparison did not finish (exit {run.returncode})")
    if failed:
        fail(f"{failed} of {len(cells)} cell models do not match the platform's models")
    print(f"check_cells: {len(cells)} cell models match the platform's models")


if __name__ == "__main__":
    main()
