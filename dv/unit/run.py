#!/usr/bin/env python3
"""Build and run the unit testbenches of dv/unit and dv/hn/unit with Verilator."""

import argparse
import concurrent.futures
import glob
import os
import re
import shlex
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
HN_HERE = os.path.join(ROOT, "dv", "hn", "unit")
MARK = "// Run from the repository root:"
TESTS_MARK = "// Tests:"
PASS_LINE = re.compile(r"^PASS(:|$)")
FAIL_LINE = re.compile(r"^(FAIL|ERROR)\b|%Error|%Fatal")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_command(path):
    """Split the command on the bench's first line into build words and run words,
    and read the tests that a second line names."""
    with open(path) as handle:
        first = handle.readline().strip()
        second = handle.readline().strip()
    if not first.startswith(MARK):
        raise ValueError("first line does not give the command")
    words = shlex.split(first[len(MARK):])
    if words.count("&&") != 1:
        raise ValueError("expected one build command and one run command")
    split = words.index("&&")
    build, run = words[:split], words[split + 1:]
    if not build or build[0] != "verilator" or "-Mdir" not in build or "-o" not in build:
        raise ValueError("build command without verilator, -Mdir or -o")
    tests = [None]
    if second.startswith(TESTS_MARK):
        tests = second[len(TESTS_MARK):].split()
        if not tests:
            raise ValueError("test line names no test")
    return build, run, tests


def bench_list(names):
    """Slice benches are named by their folder, home node benches by their file
    (tb_hn_snoop.sv is hn_snoop), because one folder can hold several."""
    benches = {}
    for path in sorted(glob.glob(os.path.join(HERE, "*", "tb_*.sv"))):
        benches[os.path.basename(os.path.dirname(path))] = path
    for path in sorted(glob.glob(os.path.join(HN_HERE, "*", "tb_*.sv"))):
        benches[os.path.basename(path)[len("tb_"):-len(".sv")]] = path
    if names:
        missing = [name for name in names if name not in benches]
        if missing:
            sys.exit("unit: no bench named %s" % ", ".join(missing))
        benches = {name: benches[name] for name in names}
    return benches


def run_once(run, log, opts):
    """Return (result, note, run seconds) of one run of a built bench."""
    start = time.time()
    with open(log, "w") as handle:
        try:
            status = subprocess.call(run, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                     timeout=opts.timeout)
        except subprocess.TimeoutExpired:
            return "FAIL", "timed out after %d s, see %s" % (opts.timeout, log), \
                time.time() - start
    run_time = time.time() - start

    with open(log, errors="replace") as handle:
        lines = [line.rstrip("\n") for line in handle]
    passes = [line for line in lines if PASS_LINE.match(line)]
    fails = [line for line in lines if FAIL_LINE.search(line)]
    # A failing bench must also exit non-zero, so a failure line with exit 0
    # is named as such
    if status != 0:
        note = fails[0] if fails else "exit %d with no failure line" % status
        return "FAIL", "%s, see %s" % (note, log), run_time
    if fails:
        return "FAIL", "%s, but exit 0, see %s" % (fails[0], log), run_time
    if len(passes) != 1:
        return "FAIL", "no pass line, see %s" % log, run_time
    return "PASS", passes[0], run_time


def run_bench(name, path, opts):
    """Return a list of (label, result, note, build seconds, run seconds), one
    for each test of the bench."""
    try:
        build, run, tests = read_command(path)
    except ValueError as error:
        return [(name, "FAIL", "%s: %s" % (os.path.relpath(path, ROOT), error), 0.0, 0.0)]

    # Same command with the model in our own build folder
    folder = os.path.join(opts.build, name)
    os.makedirs(folder, exist_ok=True)
    old_dir = build[build.index("-Mdir") + 1]
    binary = build[build.index("-o") + 1]
    build[build.index("-Mdir") + 1] = folder
    build[0] = opts.verilator
    build[1:1] = ["--build-jobs", str(opts.build_jobs)]
    if not run or os.path.normpath(run[0]) != os.path.normpath(os.path.join(old_dir, binary)):
        return [(name, "FAIL", "run command does not start with %s/%s" % (old_dir, binary),
                 0.0, 0.0)]
    run = [os.path.join(folder, binary)] + run[1:]

    build_log = os.path.join(folder, "build.log")
    start = time.time()
    with open(build_log, "w") as handle:
        try:
            status = subprocess.call(build, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                     timeout=opts.build_timeout)
        except subprocess.TimeoutExpired:
            return [(name, "FAIL", "build timed out after %d s" % opts.build_timeout,
                     time.time() - start, 0.0)]
    build_time = time.time() - start
    if status != 0:
        return [(name, "FAIL", "build failed (exit %d), see %s" % (status, build_log),
                 build_time, 0.0)]

    rows = []
    for test in tests:
        if test is None:
            result, note, run_time = run_once(run, os.path.join(folder, "run.log"), opts)
            rows.append((name, result, note, build_time, run_time))
        else:
            log = os.path.join(folder, "run_%s.log" % test)
            result, note, run_time = run_once(run + ["+TEST=" + test], log, opts)
            rows.append(("%s:%s" % (name, test), result, note, build_time, run_time))
        build_time = 0.0
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("names", nargs="*", help="bench folders (all when none)")
    parser.add_argument("--build", default="build/unit", help="build folder")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs in all")
    parser.add_argument("--timeout", type=int, default=300, help="run time-out in seconds")
    parser.add_argument("--build-timeout", type=int, default=1800)
    parser.add_argument("--verilator", default="verilator")
    opts = parser.parse_args()
    opts.build = os.path.abspath(opts.build)

    # Benches go two compile jobs each, so a large one is not left to build
    # alone on one core at the end
    lanes = max(1, opts.jobs // 2)
    opts.build_jobs = max(1, opts.jobs // lanes)

    benches = bench_list(opts.names)
    start = time.time()
    results = {}

    def one(name):
        for label, result, note, build_time, run_time in run_bench(name, benches[name], opts):
            if note == "PASS":
                note = ""
            say(("unit %-20s %s  build %4.0f s  run %4.0f s  %s" % (
                label, result, build_time, run_time, note)).rstrip())
            results[label] = result

    # Largest first
    order = sorted(benches, key=lambda name: -os.path.getsize(benches[name]))
    with concurrent.futures.ThreadPoolExecutor(max_workers=lanes) as pool:
        list(pool.map(one, order))

    failed = sorted(name for name, result in results.items() if result != "PASS")
    total = time.time() - start
    if failed:
        say("unit: %d of %d failed (%s) in %.0f s" % (len(failed), len(results),
                                                      ", ".join(failed), total))
        return 1
    say("unit: all %d passed in %.0f s" % (len(results), total))
    return 0


if __name__ == "__main__":
    sys.exit(main())
