#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table, and run each against its test."""

import argparse
import concurrent.futures
import csv
import importlib.util
import os
import random
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
PROOF_LIMIT = 600  # seconds of wall clock for one proof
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


def load_regress():
    spec = importlib.util.spec_from_file_location("regress", os.path.join(ROOT, "scripts", "regress.py"))
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def test_groups(row, work):
    """Regression lines the row's test selects, one group per build, the named test first."""
    regress = load_regress()
    groups = {}
    with open(os.path.join(work, "dv", "regress.list")) as handle:
        lines = [line for line in handle if line.split("#", 1)[0].strip()]
    for number, line in enumerate(lines):
        single = os.path.join(work, "mutant_entry.list")
        with open(single, "w") as handle:
            handle.write(line)
        entry = regress.read_list(single)[0]
        os.unlink(single)
        if row["test"] not in entry["id"]:
            continue
        key = regress.unit_key(entry) if entry["kind"] == "unit" else "top"
        named = entry["id"] == row["test"] or entry["id"].startswith(row["test"] + "/")
        group = groups.setdefault(key, {"first": number, "named": False, "lines": []})
        group["named"] = group["named"] or named
        group["lines"].append(line)
    return sorted(groups.values(), key=lambda g: (not g["named"], g["first"]))


def run_one(row, build, seed):
    start = time.time()
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    tracked = subprocess.run(["git", "ls-files", "-co", "--exclude-standard"], cwd=ROOT,
                             capture_output=True, text=True, check=True).stdout.split("\n")
    for name in filter(None, tracked):
        # Build trees left untracked in the worktree are not sources.
        if name.split("/", 1)[0].startswith("build"):
            continue
        source = os.path.join(ROOT, name)
        if not os.path.isfile(source):
            continue
        target = os.path.join(work, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(source, target)
    if not apply_mutant(row, work):
        return row, "line-gone", "", time.time() - start
    log = os.path.join(work, "mutant.log")
    groups = test_groups(row, work)
    if not groups:
        with open(log, "w") as handle:
            handle.write(f"no regression entry matches {row['test']}\n")
        return row, "no-test", log, time.time() - start

    # One build at a time, and the first failing test ends the row.
    open(log, "w").close()
    for index, group in enumerate(groups):
        listing = os.path.join(work, f"mutant_{index}.list")
        with open(listing, "w") as handle:
            handle.writelines(group["lines"])
        cmd = [sys.executable, "scripts/regress.py", "--jobs", "1", "--build", "build",
               "--only", row["test"], "--known", "/dev/null", listing]
        if seed:
            # Same flags as make test, so only the files the fault changes are compiled
            cmd[2:2] = ["--coverage", "--seed-build", seed]
        with open(log, "a") as handle:
            proc = subprocess.run(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT)
        text = open(log).read()
        if re.search(r"^build \S+: FAILED", text, re.M):
            return row, "no-build", log, time.time() - start
        if "wall-clock limit" in text:
            return row, "timeout", log, time.time() - start
        if re.search(r"^0 passed, 0 failed", text, re.M) or "no test ran" in text:
            return row, "no-test", log, time.time() - start
        if proc.returncode != 0:
            return row, "killed", log, time.time() - start
    if proof_config(row):
        row, status, log = prove(row, work)
        return row, status, log, time.time() - start
    return row, "survived", log, time.time() - start


PROOF_KINDS = ("eqy:", "sby:")


def proof_config(row):
    """The proof file a row names in its waiver column, eqy or sby."""
    waiver = row["waiver"].strip()
    for kind in PROOF_KINDS:
        if waiver.startswith(kind):
            return waiver[len(kind):].strip()
    return ""


def descendants(pid):
    found = []
    out = subprocess.run(["ps", "-e", "-o", "pid=,ppid="], capture_output=True, text=True).stdout
    children = {}
    for line in out.split("\n"):
        fields = line.split()
        if len(fields) == 2:
            children.setdefault(int(fields[1]), []).append(int(fields[0]))
    stack = [pid]
    while stack:
        for child in children.get(stack.pop(), []):
            found.append(child)
            stack.append(child)
    return found


def stop_tree(proc):
    # eqy and sby start their solvers in sessions of their own, so every
    # descendant is stopped by its id, not only the process group.
    for pid in [proc.pid] + descendants(proc.pid):
        try:
            os.kill(pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    proc.wait()


def prove(row, work):
    # The config reads gold/ (the repository) and gate/ (this mutant copy).
    for name, target in (("gold", ROOT), ("gate", ".")):
        link = os.path.join(work, name)
        if os.path.lexists(link):
            os.unlink(link)
        os.symlink(target, link)
    config = os.path.join(ROOT, proof_config(row))
    if row["waiver"].strip().startswith("sby:"):
        # A miter instantiates both copies, so the mutated module gets a name of its own.
        stem = os.path.splitext(os.path.basename(row["file"]))[0]
        text = open(os.path.join(work, row["file"])).read()
        renamed, count = re.subn(rf"^module {stem}\b", f"module {stem}_gate", text, flags=re.M)
        with open(os.path.join(work, f"{stem}_gate.sv"), "w") as handle:
            handle.write(renamed)
        shutil.copy2(config, os.path.join(work, os.path.basename(config)))
        log = os.path.join(work, "sby.log")
        cmd = ["sby", "-f", os.path.basename(config), "-d", "sby_out"]
        result = os.path.join(work, "sby_out", "PASS")
        if count != 1:
            with open(log, "w") as handle:
                handle.write(f"module {stem} not found in {row['file']}\n")
            return row, "proof-failed", log
    else:
        log = os.path.join(work, "eqy.log")
        cmd = ["eqy", "-f", config, "-d", "eqy_out"]
        result = os.path.join(work, "eqy_out", "PASS")
    with open(log, "w") as handle:
        try:
            proc = subprocess.Popen(cmd, cwd=work, stdout=handle, stderr=subprocess.STDOUT,
                                    start_new_session=True)
        except OSError as error:
            handle.write(f"{cmd[0]} cannot run: {error}\n")
            return row, "proof-failed", log
        try:
            proc.wait(timeout=PROOF_LIMIT)
        except subprocess.TimeoutExpired:
            stop_tree(proc)
            handle.write(f"proof stopped at the {PROOF_LIMIT} s wall-clock limit\n")
            return row, "proof-failed", log
    passed = proc.returncode == 0 and os.path.exists(result)
    return row, ("equivalent" if passed else "proof-failed"), log


def run(args):
    rows = read_table(args.table)
    if args.only:
        rows = [r for r in rows if r["id"] in args.only.split(",")]
    os.makedirs(args.build, exist_ok=True)
    build = os.path.abspath(args.build)
    outcome = []
    started = time.time()
    seed = os.path.abspath(args.seed_build) if args.seed_build else None
    # Each row builds with two compile jobs, so rows run in parallel within --jobs.
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        for row, status, log, seconds in pool.map(lambda r: run_one(r, build, seed), rows):
            waiver = row["waiver"].strip()
            known = waiver.startswith("known:")
            waived = bool(waiver) and not proof_config(row) and not known
            mark = "(waived) " if waived else ("(known) " if known else "")
            print(f"{row['id']} {row['unit']:6} {status:12} {mark}"
                  f"{row['file']}:{row['line']}  {row['operator']}  test {row['test']}"
                  f"  {seconds:.0f} s", flush=True)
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
    killed = sum(1 for _, s, _ in outcome if s == "killed")
    proved = sum(1 for _, s, _ in outcome if s == "equivalent")
    print(f"{len(outcome)} rows: {killed} killed, {proved} proved equivalent, "
          f"{len(waived)} waived, {len(known)} known survivors, {len(bad)} other")
    if len(waived) > 2:
        print("more than two waived survivors")
        bad.append((None, "waivers"))
    print(f"{passed} passed, {len(bad)} failed, {time.time() - started:.0f} s")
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
