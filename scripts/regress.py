#!/usr/bin/env python3
"""Build and run the unit and top-level tests listed in a regression list."""

import argparse
import concurrent.futures
import hashlib
import os
import queue
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))

# The C++ is compiled by make after the generated files that did not change
# get their old times back (see build()), hence --main --exe without --build.
UNIT_BUILD_JOBS = 2
TOP_BUILD_JOBS = 4  # at most, and never more than --jobs
VERILATOR_FLAGS = [
    "--main", "--exe", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique",
    "-O2",
]

# Code that runs once (construction, initial values) is compiled without
# optimization, which halves the compile time of the top build.
MAKE_FLAGS = ["OPT_FAST=-O1", "OPT_SLOW=-O0"]

# Line coverage also counts each arm of an if, case and ?: as a branch point;
# user coverage counts the RTL's cover properties.
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", "dv/coverage.vlt"]

TIMES = "dv/regress.times"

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
                extra = [f for f in fields[3:] if f != "nocoverage"]
                entries.append({"kind": kind, "name": name, "seed": seed, "args": extra,
                                "id": f"top/{name}/{seed}",
                                "nocoverage": "nocoverage" in fields[3:]})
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


def run(cmd, log, cwd=ROOT, timeout=None, append=False):
    """Exit code, wall-clock seconds and processor seconds of one command."""
    start = time.time()
    with open(log, "a" if append else "w") as handle:
        proc = subprocess.Popen(cmd, cwd=cwd, stdout=handle, stderr=subprocess.STDOUT)
        expired = threading.Event()

        def stop():
            expired.set()
            proc.kill()

        timer = threading.Timer(timeout, stop) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        if timer:
            timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        code = proc.returncode
        if expired.is_set():
            handle.write(f"\nregress: wall-clock limit of {timeout} s reached\n")
            code = -1
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def unit_key(entry):
    return entry["top"] + ":" + entry["list"]


def generated(out):
    """Content hash and time of each generated source in a build folder."""
    files = {}
    for name in os.listdir(out):
        if name.endswith((".cpp", ".h", ".mk")):
            path = os.path.join(out, name)
            with open(path, "rb") as handle:
                digest = hashlib.sha1(handle.read()).hexdigest()
            files[name] = (digest, os.stat(path).st_mtime_ns)
    return files


def build(out, top, sources, flags, seed, jobs):
    """Verilate and compile one bench into out.

    Verilator rewrites every output file, so make would recompile all of
    them. Files whose content did not change get their old time back, and
    make recompiles only what the change touched. A changed makefile means
    changed flags, and then every object is dropped. With seed, a build
    folder of the same bench (the regression's own) is copied in first, so
    a mutant copy compiles only the files its fault changed."""
    log = os.path.join(out, "build.log")
    start = time.time()
    if seed and os.path.isdir(seed) and not os.path.exists(out):
        shutil.copytree(seed, out, symlinks=True,
                        ignore=shutil.ignore_patterns("*.log", "*.dat"))
    os.makedirs(out, exist_ok=True)
    before = generated(out)
    cmd = ["verilator", *flags, "-Mdir", out, "--top-module", top, *sources]
    code, _, cpu = run(cmd, log)
    if code == 0:
        after = generated(out)
        stamp = os.path.join(out, "make_flags.txt")
        old_make_flags = open(stamp).read() if os.path.exists(stamp) else ""
        with open(stamp, "w") as handle:
            handle.write(" ".join(MAKE_FLAGS))
        if old_make_flags != " ".join(MAKE_FLAGS) or any(
                before.get(name, (None,))[0] != after[name][0]
                for name in after if name.endswith(".mk")):
            for name in os.listdir(out):
                if name.endswith((".o", ".a", ".gch", ".d")) or name == "V" + top:
                    os.unlink(os.path.join(out, name))
        else:
            for name, (digest, mtime) in before.items():
                if name in after and after[name][0] == digest:
                    os.utime(os.path.join(out, name), ns=(mtime, mtime))
        code, _, make_cpu = run(["make", "-C", out, "-f", f"V{top}.mk", f"-j{jobs}",
                                 *MAKE_FLAGS], log, append=True)
        cpu += make_cpu
    return code == 0, os.path.join(out, "V" + top), time.time() - start, cpu


def build_unit(entry, build_dir, flags, seed):
    out = os.path.join(build_dir, "unit", entry["top"])
    sources = ["-f", "rtl/common.f", "-I" + os.path.dirname(entry["list"]), "-f", entry["list"]]
    return build(out, entry["top"], sources, flags,
                 seed and os.path.join(seed, "unit", entry["top"]), UNIT_BUILD_JOBS)


def build_top(build_dir, flags, seed, jobs, folder="tb"):
    out = os.path.join(build_dir, folder)
    sources = ["--timescale", "1ns/1ps", "-Idv/tb", "-Idv/tests", "-Idv/model",
               "-f", "rtl/cz_top.f", "-f", "dv/tb/tb.f"]
    return build(out, "tb_top", sources, flags, seed and os.path.join(seed, folder), jobs)


def judge(code, log):
    text = open(log, errors="replace").read()
    passed = code == 0 and "TEST PASSED" in text and not FAIL_PATTERNS.search(text)
    metrics = re.findall(r"^METRIC\s+(\S+)\s+(\S+)", text, re.M)
    return passed, metrics


def entry_file(entry):
    return entry["id"].replace("/", "__")


def run_entry(entry, binary, build, timeout, coverage):
    log_dir = os.path.join(build, "logs")
    os.makedirs(log_dir, exist_ok=True)
    log = os.path.join(log_dir, entry_file(entry) + ".log")
    if binary is None:
        with open(log, "w") as handle:
            handle.write("regress: build failed, test cannot run\n")
        entry["cpu"] = 0.0
        return entry, False, [], log, 0.0
    if entry["kind"] == "unit":
        cmd = [binary, "+verilator+seed+1"]
        if not any(a.startswith("+verilator+rand+reset") for a in entry["args"]):
            cmd.append("+verilator+rand+reset+2")
        cmd += entry["args"]
    else:
        cmd = [binary, f"+TEST={entry['name']}", f"+SEED={entry['seed']}",
               f"+verilator+seed+{entry['seed']}", "+verilator+rand+reset+2", *entry["args"]]
    if coverage and not entry.get("nocoverage"):
        data = os.path.join(build, "coverage", entry_file(entry) + ".dat")
        os.makedirs(os.path.dirname(data), exist_ok=True)
        if os.path.exists(data):
            os.unlink(data)
        cmd.append(f"+verilator+coverage+file+{data}")
    code, seconds, entry["cpu"] = run(cmd, log, timeout=timeout)
    passed, metrics = judge(code, log)
    return entry, passed, metrics, log, seconds


class Slots:
    """Processor slots shared by builds (two each, up to four for the top) and runs (one each).

    A waiting build goes ahead of runs, so the top build is not starved by
    short unit tests."""

    def __init__(self, count):
        self.count = count
        self.free = count
        self.builds_waiting = 0
        self.cond = threading.Condition()

    def take(self, wanted, build):
        wanted = min(wanted, self.count)
        with self.cond:
            if build:
                self.builds_waiting += 1
            while self.free < wanted or (not build and self.builds_waiting):
                self.cond.wait()
            if build:
                self.builds_waiting -= 1
            self.free -= wanted
        return wanted

    def give(self, taken):
        with self.cond:
            self.free += taken
            self.cond.notify_all()


def read_times(path):
    times = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                fields = line.split("#", 1)[0].split()
                if len(fields) == 2:
                    times[fields[0]] = float(fields[1])
    return times


def write_times(path, builds, results):
    with open(path, "w") as handle:
        handle.write("# Written by scripts/regress.py --save-times: processor seconds of\n"
                     "# each build and run of a full regression, used to start the longest\n"
                     "# work first.\n")
        for name, seconds in sorted(builds.items()):
            handle.write(f"{name} {seconds:.0f}\n")
        for entry, _, _, _, _ in sorted(results, key=lambda r: r[0]["id"]):
            handle.write(f"{entry['id']} {entry['cpu']:.0f}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("list")
    parser.add_argument("--jobs", type=int, default=4, help="processors used at once")
    parser.add_argument("--build", default="build")
    parser.add_argument("--kind", choices=["unit", "top"])
    parser.add_argument("--only", help="run entries whose id contains this text")
    parser.add_argument("--known", default="dv/known_failures.list")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--coverage", action="store_true",
                        help="build with line, branch and cover-property coverage and write one "
                        "coverage file per test under BUILD/coverage")
    parser.add_argument("--seed-build", metavar="DIR",
                        help="copy each bench's build folder from DIR before building, so "
                        "only the changed files are compiled")
    parser.add_argument("--save-times", metavar="FILE", help="write build and run times to FILE")
    args = parser.parse_args()

    os.chdir(ROOT)
    entries = read_list(args.list)
    if args.kind:
        entries = [e for e in entries if e["kind"] == args.kind]
    if args.only:
        entries = [e for e in entries if args.only in e["id"]]
    known = read_known(args.known)
    build = os.path.abspath(args.build)
    flags = VERILATOR_FLAGS + (COVERAGE_FLAGS if args.coverage else [])
    times = read_times(TIMES)
    seed = os.path.abspath(args.seed_build) if args.seed_build else None
    start = time.time()

    # SCHEDULE
    # Builds start longest first, and each test starts as soon as its own
    # build is done, longest first among the tests that are ready.
    slots = Slots(max(1, args.jobs))
    ready = queue.PriorityQueue()
    order = 0
    by_build = {}
    for e in entries:
        # A top test marked nocoverage runs on a build without coverage
        plain = args.coverage and e.get("nocoverage")
        key = ("unit", unit_key(e)) if e["kind"] == "unit" else ("top", "plain" if plain else None)
        by_build.setdefault(key, []).append(e)
    build_label = {}
    for kind, name in by_build:
        build_label[(kind, name)] = (f"unit/{name.split(':')[0]}" if kind == "unit" else
                                     "top" if name is None else "top_plain")
    build_order = sorted(by_build, key=lambda k: (-times.get("build/" + build_label[k], 0),
                                                   build_label[k]))
    build_times = {}
    print_lock = threading.Lock()

    def say(text):
        with print_lock:
            print(text, flush=True)

    # BUILDS
    def do_build(key):
        kind, name = key
        # The top build is the longest, so it may take more processors
        jobs = UNIT_BUILD_JOBS if kind == "unit" else max(UNIT_BUILD_JOBS,
                                                          min(TOP_BUILD_JOBS, args.jobs))
        taken = slots.take(jobs, build=True)
        try:
            if kind == "unit":
                ok, binary, seconds, cpu = build_unit(by_build[key][0], build, flags, seed)
            else:
                if name == "plain":
                    ok, binary, seconds, cpu = build_top(build, VERILATOR_FLAGS, seed, jobs,
                                                         "tb_plain")
                else:
                    ok, binary, seconds, cpu = build_top(build, flags, seed, jobs)
        except Exception as error:  # a broken build fails its tests, it does not stop the run
            say(f"build {build_label[key]}: {error!r}")
            ok, binary, seconds, cpu = False, None, 0.0, 0.0
        finally:
            slots.give(taken)
        build_times["build/" + build_label[key]] = cpu
        say(f"build {build_label[key]}: {'ok' if ok else 'FAILED'} {seconds:7.1f} s "
            f"({cpu:.0f} s processor)")
        for e in by_build[key]:
            ready.put((-times.get(e["id"], 0), next(counter), e, binary if ok else None))

    counter = iter(range(1 << 30))
    builders = concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs // 2))
    build_futures = [builders.submit(do_build, key) for key in build_order]

    # RUNS
    results = []
    results_lock = threading.Lock()

    def worker():
        while True:
            _, _, e, binary = ready.get()
            if e is None:
                return
            taken = slots.take(1, build=False)
            try:
                entry, passed, metrics, log, seconds = run_entry(e, binary, build, args.timeout,
                                                                 args.coverage)
            finally:
                slots.give(taken)
            with results_lock:
                results.append((entry, passed, metrics, log, seconds))
            tag = "PASS" if passed else ("XFAIL" if entry["id"] in known else "FAIL")
            if passed and entry["id"] in known:
                tag = "XPASS"
            say(f"{tag:5} {entry['id']:40} {seconds:7.1f} s {entry['cpu']:7.1f} s processor  "
                f"{os.path.relpath(log, ROOT)}")
            if not passed and "wall-clock limit" in open(log, errors="replace").read():
                say(f"      {entry['id']}: wall-clock limit reached")

    workers = [threading.Thread(target=worker, daemon=True) for _ in range(max(1, args.jobs))]
    for thread in workers:
        thread.start()
    for future in build_futures:
        future.result()
    builders.shutdown()
    for _ in workers:
        ready.put((float("inf"), next(counter), None, None))
    for thread in workers:
        thread.join()
    print(f"regression wall clock {time.time() - start:.0f} s, processor "
          f"{sum(build_times.values()) + sum(r[0]['cpu'] for r in results):.0f} s")
    if args.save_times:
        write_times(args.save_times, build_times, results)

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
