#!/usr/bin/env python3
"""Build and run the unit and top-level tests listed in a regression list."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2", "--build-jobs", "2",
    "-CFLAGS", "-O1",
]

FAIL_PATTERNS = re.compile(r"(%Error|%Fatal|Assertion failed|assertion .* failed|TEST FAILED)")


def read_list(path):
    entries = []
    with open(path) as handle:
        for line in handle:
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            kind, name = fields[0], fields[1]
            if kind == "unit":
                rest = fields[3:]
                listing = rest.pop(0) if rest and rest[0].endswith(".f") else f"dv/unit/{name}/tb.f"
                entries.append({"kind": kind, "name": name, "top": fields[2], "list": listing,
                                "args": rest, "id": f"unit/{name}"})
            elif kind == "top":
                seed = fields[2] if len(fields) > 2 else "1"
                extra = fields[3:]
                entries.append({"kind": kind, "name": name, "seed": seed, "args": extra,
                                "id": f"top/{name}/{seed}"})
            else:
                sys.exit(f"regress: unknown kind '{kind}' in {path}")
    return entries


def read_known(path):
    known = {}
    if not os.path.exists(path):
        return known
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            test_id, _, reason = line.partition("|")
            known[test_id.strip()] = reason.strip()
    return known


def run(cmd, log, cwd=ROOT, timeout=None):
    start = time.time()
    with open(log, "w") as handle:
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=timeout)
            code = proc.returncode
        except subprocess.TimeoutExpired:
            handle.write(f"\nregress: wall-clock limit of {timeout} s reached\n")
            code = -1
    return code, time.time() - start


def unit_key(entry):
    return entry["top"] + ":" + entry["list"]


def build_unit(entry, build):
    out = os.path.join(build, "unit", entry["top"])
    os.makedirs(out, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "-Mdir", out, "--top-module", entry["top"],
           "-f", "rtl/common.f", "-I" + os.path.dirname(entry["list"]), "-f", entry["list"]]
    code, _ = run(cmd, os.path.join(out, "build.log"))
    return code == 0, os.path.join(out, "V" + entry["top"])


def build_top(build):
    out = os.path.join(build, "tb")
    os.makedirs(out, exist_ok=True)
    cmd = ["verilator", *VERILATOR_FLAGS, "--timescale", "1ns/1ps", "-Mdir", out,
           "--top-module", "tb_top", "-Idv/tb", "-Idv/tests", "-Idv/model", "-f", "rtl/cz_top.f",
           "-f", "dv/tb/tb.f"]
    code, _ = run(cmd, os.path.join(out, "build.log"))
    return code == 0, os.path.join(out, "Vtb_top")


def judge(code, log):
    text = open(log, errors="replace").read()
    passed = code == 0 and "TEST PASSED" in text and not FAIL_PATTERNS.search(text)
    metrics = re.findall(r"^METRIC\s+(\S+)\s+(\S+)", text, re.M)
    return passed, metrics


def run_entry(entry, binary, build, timeout):
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, entry["id"].replace("/", "__") + ".log")
    if binary is None:
        with open(log, "w") as handle:
            handle.write("regress: build failed, test cannot run\n")
        return entry, False, [], log, 0.0
    if entry["kind"] == "unit":
        cmd = [binary, "+verilator+seed+1"]
        if not any(a.startswith("+verilator+rand+reset") for a in entry["args"]):
            cmd.append("+verilator+rand+reset+2")
        cmd += entry["args"]
    else:
        cmd = [binary, f"+TEST={entry['name']}", f"+SEED={entry['seed']}",
               f"+verilator+seed+{entry['seed']}", "+verilator+rand+reset+2", *entry["args"]]
    code, seconds = run(cmd, log, timeout=timeout)
    passed, metrics = judge(code, log)
    return entry, passed, metrics, log, seconds


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("list")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--build", default="build")
    parser.add_argument("--kind", choices=["unit", "top"])
    parser.add_argument("--only", help="run entries whose id contains this text")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()

    os.chdir(ROOT)
    entries = read_list(args.list)
    if args.kind:
        entries = [e for e in entries if e["kind"] == args.kind]
    if args.only:
        entries = [e for e in entries if args.only in e["id"]]
    known = read_known(args.known)
    build = os.path.abspath(args.build)

    # BUILDS
    binaries = {}
    units = sorted({unit_key(e): e for e in entries if e["kind"] == "unit"}.values(),
                   key=lambda e: e["name"])
    need_top = any(e["kind"] == "top" for e in entries)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2)) as pool:
        futures = {pool.submit(build_unit, e, build): ("unit", unit_key(e)) for e in units}
        if need_top:
            futures[pool.submit(build_top, build)] = ("top", None)
        for future in concurrent.futures.as_completed(futures):
            kind, name = futures[future]
            ok, binary = future.result()
            binaries[(kind, name)] = binary if ok else None
            label = f"unit/{name.split(':')[0]}" if kind == "unit" else "top"
            print(f"build {label}: {'ok' if ok else 'FAILED'}", flush=True)

    # RUNS
    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for e in entries:
            key = ("unit", unit_key(e)) if e["kind"] == "unit" else ("top", None)
            futures.append(pool.submit(run_entry, e, binaries.get(key), build, args.timeout))
        for future in concurrent.futures.as_completed(futures):
            entry, passed, metrics, log, seconds = future.result()
            results.append((entry, passed, metrics, log, seconds))
            tag = "PASS" if passed else ("XFAIL" if entry["id"] in known else "FAIL")
            if passed and entry["id"] in known:
                tag = "XPASS"
            print(f"{tag:5} {entry['id']:40} {seconds:7.1f} s  {os.path.relpath(log, ROOT)}",
                  flush=True)
            if not passed and "wall-clock limit" in open(log, errors="replace").read():
                print(f"      {entry['id']}: wall-clock limit reached", flush=True)

    # METRICS
    metric_lines = []
    for entry, passed, metrics, _, _ in sorted(results, key=lambda r: r[0]["id"]):
        for name, value in metrics:
            metric_lines.append(f"{entry['id']} {name} {value}")
    if metric_lines:
        os.makedirs(build, exist_ok=True)
        with open(os.path.join(build, "metrics.txt"), "w") as handle:
            handle.write("\n".join(metric_lines) + "\n")
        print("metrics:")
        for line in metric_lines:
            print("  " + line)

    # SUMMARY
    passed = sum(1 for r in results if r[1])
    xfail = [r for r in results if not r[1] and r[0]["id"] in known]
    failed = [r for r in results if not r[1] and r[0]["id"] not in known]
    for entry, _, _, _, _ in xfail:
        print(f"known failure: {entry['id']}: {known[entry['id']]}")
    for entry, _, _, log, _ in failed:
        print(f"failed: {entry['id']} (see {os.path.relpath(log, ROOT)})")
    print(f"{passed} passed, {len(failed)} failed")
    if not results:
        print("regress: no test ran")
        return 1
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
