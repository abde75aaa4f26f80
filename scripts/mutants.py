#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run each against its test."""

import argparse
import concurrent.futures
import csv
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PROOF_LIMIT = 600  # seconds of wall clock for one eqy run
FIELDS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "waiver"]

# Fixed operator list: name, pattern, replacement. The first operator that
# matches a drawn line, in the order given by the draw, is applied once.
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("invert_if", r"if \(", "if (!"),
    ("add_to_sub", r" \+ ", " - "),
    ("sub_to_add", r" - ", " + "),
    ("lt_to_le", r" < ", " <= "),
    ("gt_to_ge", r" > ", " >= "),
    ("fill_to_ones", r"= '0;", "= '1;"),
]

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|ptr|pending|busy|idle|done|stall|pin|dirty|hit|miss|grant|"
    r"credit|full|empty|if \(|case")
# Loop headers are left out: an index pushed past its range is dropped by the
# simulator, which makes an equivalent fault rather than a test of the logic.
SKIP = re.compile(
    r"^\s*(//|`|localparam|parameter|import|module|endmodule|input|output|typedef|for \()")


def unit_files(unit):
    listing = os.path.join(ROOT, "rtl", unit_dir(unit), f"{unit_module(unit)}.f")
    files = []
    with open(listing) as handle:
        for line in handle:
            line = line.strip()
            if line and not line.startswith(("-", "+", "#", "//")):
                files.append(line)
    return files


def unit_dir(unit):
    return {"common": "common"}.get(unit, unit)


def unit_module(unit):
    return {"cmd": "cz_cmd", "meta": "cz_meta_cache", "hiz": "cz_hiz", "tile": "cz_tile_cache",
            "ds": "cz_ds", "axi": "cz_axi_mst", "clear": "cz_clear", "common": "common",
            "sb": "cz_sb", "codec": "cz_ddpcm", "pwr": "cz_pwr"}[unit]


def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, newline="") as handle:
        rows = [r for r in csv.DictReader(
            (line for line in handle if not line.startswith("#")), delimiter="\t")]
    return rows


def write_table(path, rows):
    header = ("# Deliberate test bugs: each row is a one-line fault planted in a copy of the RTL\n"
              "# and run against the named test, which must fail on it.\n")
    with open(path, "w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        for row in rows:
            writer.writerow(row)


def candidates(files):
    found = []
    for path in files:
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                body = text.split("//", 1)[0]
                if SKIP.match(text) or "CZ_ASSERT" in text or "CZ_COVER" in text:
                    continue
                if not body.strip():
                    continue
                if any(re.search(pattern, body) for _, pattern, _ in OPERATORS):
                    kind = "control" if CONTROL_WORDS.search(body) else "data"
                    found.append((path, number, kind))
    return found


def shuf(items, seed, count):
    """Pick count items with shuf, fed by a byte stream made from the seed."""
    if not items:
        return []
    with tempfile.NamedTemporaryFile(delete=False) as source:
        generator = random.Random(seed)
        source.write(bytes(generator.getrandbits(8) for _ in range(1 << 16)))
        source_name = source.name
    try:
        lines = "\n".join(str(i) for i in range(len(items))) + "\n"
        out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source_name}"],
                             input=lines, capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source_name)
    return [items[int(i)] for i in out.split()]


def draw(args):
    rows = read_table(args.table)
    taken = {(r["file"], r["line"]) for r in rows}
    next_id = max([int(r["id"][1:]) for r in rows] + [0]) + 1
    pool = [c for c in candidates(unit_files(args.unit)) if (c[0], str(c[1])) not in taken]
    control = [c for c in pool if c[2] == "control"]
    data = [c for c in pool if c[2] == "data"]
    want_control = (args.count + 1) // 2
    picks = shuf(control, args.seed, want_control)
    picks += shuf(data, args.seed + 1, args.count - len(picks))
    if len(picks) < args.count:
        picks += shuf([c for c in control if c not in picks], args.seed + 2, args.count - len(picks))
    order = random.Random(args.seed)
    for path, number, kind in picks:
        test = args.test
        if args.unit == "ds" and path.endswith("cz_pkt_join.sv"):
            test = "unit/ds_join"
        text = open(os.path.join(ROOT, path)).read().splitlines()[number - 1]
        body = text.split("//", 1)[0]
        operators = list(OPERATORS)
        order.shuffle(operators)
        for name, pattern, replacement in operators:
            if re.search(pattern, body):
                new_body = re.sub(pattern, replacement, body, count=1)
                new_text = new_body + text[len(body):]
                break
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": str(number),
                     "class": kind, "operator": name, "old": text.strip(), "new": new_text.strip(),
                     "test": test, "waiver": ""})
        next_id += 1
    write_table(args.table, rows)
    print(f"drew {len(picks)} mutants for {args.unit}")
    return 0


def apply_mutant(row, dest):
    path = os.path.join(dest, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # The line moved with later edits: take the nearest line with the same text.
        matches = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if not matches:
            return False
        index = min(matches, key=lambda i: abs(i - index))
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    return True


def run_one(row, build, seed):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    tracked = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split("\n")
    for name in filter(None, tracked):
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)
    if not apply_mutant(row, work):
        return row, "line-gone", ""
    log = os.path.join(work, "mutant.log")
    cmd = [sys.executable, "scripts/regress.py", "--jobs", "1", "--build", "build",
           "--only", row["test"], "--known", "/dev/null", "dv/regress.list"]
    if seed:
        # Same flags as make test, so only the files the fault changes are compiled
        cmd[2:2] = ["--coverage", "--seed-build", seed]
    with open(log, "w") as handle:
        proc = subprocess.run(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT)
    text = open(log).read()
    if re.search(r"^build \S+: FAILED", text, re.M):
        return row, "no-build", log
    if "wall-clock limit" in text:
        return row, "timeout", log
    if re.search(r"^0 passed, 0 failed", text, re.M) or "no test ran" in text:
        return row, "no-test", log
    if proc.returncode != 0:
        return row, "killed", log
    if proof_config(row):
        return prove(row, work)
    return row, "survived", log


def proof_config(row):
    waiver = row["waiver"].strip()
    return waiver[len("eqy:"):] if waiver.startswith("eqy:") else ""


def prove(row, work):
    # The config reads gold/ (the repository) and gate/ (this mutant copy).
    for name, target in (("gold", ROOT), ("gate", ".")):
        link = os.path.join(work, name)
        if os.path.lexists(link):
            os.unlink(link)
        os.symlink(target, link)
    log = os.path.join(work, "eqy.log")
    cmd = ["eqy", "-f", os.path.join(ROOT, proof_config(row)), "-d", "eqy_out"]
    with open(log, "w") as handle:
        proc = subprocess.Popen(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            proc.wait(timeout=PROOF_LIMIT)
        except subprocess.TimeoutExpired:
            # eqy leaves make and sby children behind, so the whole group is stopped.
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            handle.write(f"proof stopped at the {PROOF_LIMIT} s wall-clock limit\n")
            return row, "proof-failed", log
    passed = proc.returncode == 0 and os.path.exists(os.path.join(work, "eqy_out", "PASS"))
    return row, ("equivalent" if passed else "proof-failed"), log


def run(args):
    rows = read_table(args.table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    os.makedirs(args.build, exist_ok=True)
    build = os.path.abspath(args.build)
    outcome = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        seed = os.path.abspath(args.seed_build) if args.seed_build else None
        for row, status, log in pool.map(lambda r: run_one(r, build, seed), rows):
            waiver = row["waiver"].strip()
            known = waiver.startswith("known:")
            waived = bool(waiver) and not proof_config(row) and not known
            mark = "(waived) " if waived else ("(known) " if known else "")
            print(f"{row['id']} {row['unit']:6} {status:12} {mark}"
                  f"{row['file']}:{row['line']}  {row['operator']}  test {row['test']}", flush=True)
            outcome.append((row, status, waived))
    passed = sum(1 for _, s, _ in outcome if s in ("killed", "equivalent"))
    waived = [r for r, s, w in outcome if s == "survived" and w]
    # A survivor listed in the known-issues list is reported but does not fail
    # the run, like a known test failure.
    known = [r for r, s, _ in outcome if s == "survived" and r["waiver"].startswith("known:")]
    bad = [(r, s) for r, s, w in outcome
           if s not in ("killed", "equivalent") and not (s == "survived" and w)
           and r not in known]
    for row in known:
        print(f"known survivor {row['id']}: {row['waiver'][len('known:'):].strip()}")
    for row, status in bad:
        print(f"mutant {row['id']} {status}: {row['old']}  ->  {row['new']}")
    if len(waived) > 2:
        print("more than two waived survivors")
        bad.append((None, "waivers"))
    print(f"{passed} passed, {len(bad)} failed")
    return 1 if bad or not outcome else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, default=4)
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("table")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--only")
    run_parser.add_argument("--seed-build", help="build folder of make test to start each "
                            "mutant build from")
    run_parser.add_argument("table")
    args = parser.parse_args()
    os.chdir(ROOT)
    return draw(args) if args.command == "draw" else run(args)


if __name__ == "__main__":
    sys.exit(main())
