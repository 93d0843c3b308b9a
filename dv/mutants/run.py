#!/usr/bin/env python3
"""Apply mutants of mutants.tsv to copies of the repository and run their tests."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv"))
from run_tests import read_known, read_list  # noqa: E402
from draw import block_of  # noqa: E402

TABLE = os.path.join(HERE, "mutants.tsv")

# Each block's test list, the SET_W of a test without @N, the Makefile target
# that runs a list in the event simulator with the variable naming the list
# and the folder of its logs, and the Verilator binary of a build
BLOCKS = {
    "slice": {"list": "dv/tests/list.txt", "setw": "7", "target": "test-event",
              "list_var": "EVENT_LIST", "logs": "logs_ev", "binary": "vl_%s/Vtb_slc"},
    "hn": {"list": "dv/hn/tests/list.txt", "setw": "2", "target": "test-hn-event",
           "list_var": "HN_TEST_LIST", "logs": "logs_hn_ev", "binary": "vl_hn_%s/Vtb_hn"},
}
KNOWN = os.path.join(ROOT, "doc", "known_issues.rst")
MAX_WAIVERS = 2
SETTLED = ("waived", "equivalent")
RETIRED = ("gone", "not built")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def read_table():
    with open(TABLE, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE)
        return reader.fieldnames, list(reader)


def write_table(columns, rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, columns, delimiter="\t", quoting=csv.QUOTE_NONE,
                                escapechar=None, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def snapshot(source, folder):
    """Export a commit, or the tracked files as they are in the work tree."""
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    if source != "worktree":
        archive = subprocess.run(["git", "-C", ROOT, "archive", source], check=True,
                                 capture_output=True).stdout
        subprocess.run(["tar", "-x", "-C", folder], input=archive, check=True)
    else:
        files = subprocess.run(["git", "-C", ROOT, "ls-files", "-z"], check=True,
                               capture_output=True, text=True).stdout.split("\0")
        for name in filter(None, files):
            if os.path.isfile(os.path.join(ROOT, name)):
                os.makedirs(os.path.join(folder, os.path.dirname(name)), exist_ok=True)
                shutil.copy2(os.path.join(ROOT, name), os.path.join(folder, name))

    # Date every file now, so a baseline left from an older snapshot is rebuilt
    now = time.time()
    for directory, _, names in os.walk(folder):
        for name in names:
            os.utime(os.path.join(directory, name), (now, now))


def apply_mutant(copy, row):
    """Put the new text on the drawn line. The line is found by its text if it moved."""
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    wanted = int(row["line"]) - 1
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return None
    index = min(places, key=lambda place: abs(place - wanted))
    text = lines[index]
    lines[index] = text[:len(text) - len(text.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return index + 1


def test_command(binary, name, args):
    seed = "1"
    plusargs = []
    for word in args:
        if word.startswith("+SEED="):
            seed = word.split("=", 1)[1]
        if not word.startswith("@"):
            plusargs.append(word)
    # Same command as the Makefile's Verilator test target
    return [binary, "+TEST=" + name] + plusargs + [
        "+verilator+seed+" + seed, "+verilator+rand+reset+2"]


def set_width(block, args):
    for word in args:
        if word.startswith("@"):
            return word[1:]
    return BLOCKS[block]["setw"]


def build(copy, objects, block, setw, jobs, log):
    binary = os.path.join(objects, BLOCKS[block]["binary"] % setw)
    with open(log, "w") as handle:
        code = subprocess.call(["make", "-C", copy, "BUILD=" + objects, "JOBS=%d" % jobs,
                                binary], stdout=handle, stderr=subprocess.STDOUT)
    return binary if code == 0 and os.path.exists(binary) else None


def run_test(binary, name, args, folder, log, timeout):
    """Return passed, timed out, seconds and the log text."""
    start = time.time()
    with open(log, "w") as handle:
        proc = subprocess.Popen(test_command(binary, name, args), cwd=folder, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, 9)
            proc.wait()
            code = None
            timed_out = True
    seconds = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    # Same pass rule as the test runner
    passed = (code == 0 and "TEST %s PASSED" % name in text
              and "ERROR" not in text.replace("ERRORS: 0", ""))
    return passed, timed_out, seconds, text


def kill_tree(pid):
    """Kill a process, its descendants and their process groups. The test
    runner starts each simulator in a session of its own, so killing the
    group of make alone would leave the simulator running."""
    parents = {}
    for entry in os.listdir("/proc"):
        if entry.isdigit():
            try:
                with open("/proc/%s/stat" % entry) as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
            except OSError:
                continue
            parents.setdefault(int(fields[1]), []).append(int(entry))
    tree = [pid]
    for member in tree:
        tree.extend(parents.get(member, []))
    for member in tree:
        for kill in (lambda: os.killpg(os.getpgid(member), 9), lambda: os.kill(member, 9)):
            try:
                kill()
            except OSError:
                pass


LOG_KEPT = 1 << 24


def read_log(path):
    """Read a test log, keeping only its head and tail when it is long. A
    mutant that makes a check fail in every cycle can write gigabytes before
    its time-out, so such a log is also cut down on disk."""
    size = os.path.getsize(path)
    with open(path, "rb") as handle:
        if size <= 2 * LOG_KEPT:
            data = handle.read()
        else:
            head = handle.read(LOG_KEPT)
            handle.seek(size - LOG_KEPT)
            data = head + b"\n[log cut]\n" + handle.read()
    if size > 2 * LOG_KEPT:
        with open(path, "wb") as handle:
            handle.write(data)
    return data.decode(errors="replace")


def run_event(copy, block, name, args, folder, timeout):
    """Run one test in the event simulator through the Makefile. Return passed,
    timed out, seconds and the log text."""
    setup = BLOCKS[block]
    listing = os.path.join(folder, "list.txt")
    with open(listing, "w") as handle:
        handle.write(" ".join([name] + args) + "\n")
    start = time.time()
    # No known-issues list here: a mutant's test must simply pass
    command = ["make", "-s", "-C", copy, "BUILD=" + folder, "JOBS=1",
               "%s=%s" % (setup["list_var"], listing), "KNOWN=/dev/null", setup["target"]]
    with open(os.path.join(folder, "make.log"), "w") as handle:
        proc = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            code = proc.wait(timeout=timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            kill_tree(proc.pid)
            proc.wait()
            code = None
            timed_out = True
    seconds = time.time() - start
    text = ""
    log = os.path.join(folder, setup["logs"], name + ".log")
    if os.path.exists(log):
        text = read_log(log)
    passed = (code == 0 and "TEST %s PASSED" % name in text
              and "ERROR" not in text.replace("ERRORS: 0", ""))
    return passed, timed_out, seconds, text


def kill_reason(text):
    for line in text.split("\n"):
        if "watchdog:" in line:
            return "watchdog"
    for line in text.split("\n"):
        if "Assertion failed in" in line and "atc_tb_pkg" not in line:
            return "assertion in " + line.split("%Error: ", 1)[-1].split(":")[0]
    for line in text.split("\n"):
        found = re.search(r"(dv/(?:hn/)?(?:checkers|formal)/\w+\.sv)", line)
        if found and "assert" in line.lower():
            return "assertion in " + os.path.basename(found.group(1))
    for line in text.split("\n"):
        if line.startswith("ERROR"):
            return "testbench error"
    for line in text.split("\n"):
        if line.startswith("%Error"):
            return "simulator stop"
    return "test failed"


def formal_task(name):
    """File and task of a test named formal.FILE.TASK, else None."""
    parts = name.split(".")
    return (parts[1], parts[2]) if len(parts) == 3 and parts[0] == "formal" else None


def run_formal(copy, name, folder, timeout):
    """Run one proof task in a copy. Return passed, timed out, seconds, note."""
    file, task = formal_task(name)
    start = time.time()
    log = os.path.join(folder, name + ".log")
    with open(log, "w") as handle:
        try:
            code = subprocess.call(["sby", "-f", "-d", os.path.join(folder, name),
                                    file + ".sby", task], cwd=os.path.join(copy, "dv", "formal"),
                                   stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            code = None
    seconds = time.time() - start
    with open(log, errors="replace") as handle:
        text = handle.read()
    if code is None or "DONE (TIMEOUT" in text:
        return False, True, seconds, "no answer"
    status = "proof failed"
    for line in text.split("\n"):
        if "Assert failed in" in line:
            status = "proof failed at " + line.rsplit(" ", 1)[-1]
            break
    if "DONE (ERROR" in text:
        status = "proof did not run"
    return code == 0, False, seconds, status


def run_baseline(opts, source, tests, work):
    """Build the unmutated copy and run every test that a mutant names. The
    tests are keyed by block and name."""
    say("baseline: building")
    os.makedirs(work, exist_ok=True)
    results = {}
    binaries = {}
    simulated = {key: args for key, args in tests.items() if not formal_task(key[1])}
    if opts.sim == "event":
        simulated = {}
    for block, setw in sorted({(key[0], set_width(key[0], args))
                               for key, args in simulated.items()}):
        # Nothing else runs yet, so the baseline build takes every job
        suffix = setw if block == "slice" else "%s_%s" % (block, setw)
        binaries[block, setw] = build(source, os.path.join(work, "obj"), block, setw,
                                      max(opts.jobs, opts.build_jobs),
                                      os.path.join(work, "build_%s.log" % suffix))

    def one(key):
        block, name = key
        if formal_task(name):
            passed, timed_out, seconds, status = run_formal(source, name, work, opts.timeout_max)
            return key, passed, seconds, not timed_out and status != "proof did not run"
        args = tests[key]
        if opts.sim == "event":
            folder = os.path.join(work, name)
            os.makedirs(folder, exist_ok=True)
            passed, _, seconds, text = run_event(source, block, name, args, folder,
                                                 opts.timeout_max)
            return key, passed, seconds, "test %s," % name in text
        binary = binaries[block, set_width(block, args)]
        if binary is None:
            return key, False, 0.0, False
        passed, _, seconds, text = run_test(binary, name, args, work,
                                            os.path.join(work, name + ".log"), opts.timeout_max)
        return key, passed, seconds, "test %s," % name in text

    # A test that gave no result at all (no build, a crash, a time-out) is
    # not a failing unit: the run cannot be judged
    with concurrent.futures.ThreadPoolExecutor(opts.jobs) as pool:
        for key, passed, seconds, ran in pool.map(one, sorted(tests)):
            name = key[1]
            results[key] = (passed, seconds, ran)
            say("baseline: %-26s %s [%.1f s]" % (
                name, "PASS" if passed else "FAIL" if ran else "NO RESULT", seconds))
    return results


def run_mutant(opts, row, source, baseline_seconds, tests):
    folder = os.path.join(opts.build, row["id"])
    copy = os.path.join(folder, "src")
    if os.path.exists(folder):
        shutil.rmtree(folder)
    shutil.copytree(source, copy, symlinks=True)
    line = apply_mutant(copy, row)
    if line is None:
        return "gone", "line no longer in %s" % row["file"]

    where = "" if line == int(row["line"]) else " (line moved to %d)" % line
    if formal_task(row["test"]):
        timeout = min(opts.timeout_max, max(300.0, 3 * baseline_seconds))
        passed, timed_out, seconds, status = run_formal(copy, row["test"], folder, timeout)
        if not opts.keep:
            shutil.rmtree(copy, ignore_errors=True)
        if timed_out:
            return "timeout", "no answer after %.0f s%s" % (timeout, where)
        if status == "proof did not run":
            return "not built", "the proof did not run, see %s.log" % row["test"]
        if passed:
            return "survived", "proof passed in %.0f s%s" % (seconds, where)
        return "killed", status + where

    block = block_of(row["file"])
    args = tests[block][row["test"]]
    if opts.sim == "event":
        timeout = min(opts.timeout_max, max(120.0, 10 * baseline_seconds))
        passed, timed_out, seconds, text = run_event(copy, block, row["test"], args, folder,
                                                     timeout)
        if not opts.keep:
            shutil.rmtree(copy, ignore_errors=True)
        if timed_out:
            return "timeout", "no result after %.0f s%s" % (timeout, where)
        if passed:
            return "survived", "test passed in %.0f s%s" % (seconds, where)
        # The testbench names the test when it starts; without that line the
        # copy did not compile
        if "test %s," % row["test"] not in text:
            return "not built", "the test did not start, see logs_ev"
        return "killed", kill_reason(text) + where

    objects = os.path.join(folder, "obj")
    # Start from the baseline objects with their times kept, so make compiles
    # only the C++ files whose text the mutant changes
    shutil.copytree(os.path.join(opts.build, "baseline", "obj"), objects, symlinks=True)
    binary = build(copy, objects, block, set_width(block, args), opts.build_jobs,
                   os.path.join(folder, "build.log"))
    if binary is None:
        return "not built", "see build.log"

    timeout = min(opts.timeout_max, max(120.0, 10 * baseline_seconds))
    passed, timed_out, seconds, text = run_test(binary, row["test"], args, folder,
                                                os.path.join(folder, "test.log"), timeout)
    if not opts.keep:
        shutil.rmtree(objects, ignore_errors=True)
        shutil.rmtree(copy, ignore_errors=True)
    if timed_out:
        return "timeout", "no result after %.0f s%s" % (timeout, where)
    if passed:
        return "survived", "test passed in %.0f s%s" % (seconds, where)
    return "killed", kill_reason(text) + where


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids (all when none)")
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--build-jobs", type=int, default=1)
    parser.add_argument("--sim", choices=("event", "verilator"), default="event",
                        help="simulator of the test runs")
    parser.add_argument("--timeout-max", type=float, default=1800.0)
    parser.add_argument("--source", default="HEAD",
                        help="commit to copy, or 'worktree' for the tracked files as they are")
    parser.add_argument("--record", action="store_true",
                        help="write the results into mutants.tsv")
    parser.add_argument("--keep", action="store_true", help="keep each mutant's build")
    parser.add_argument("--test", action="append", default=[],
                        help="NAME or ID=NAME: run against another test, without recording")
    opts = parser.parse_args()
    started = time.time()
    opts.build = os.path.abspath(opts.build)
    if opts.test and opts.record:
        parser.error("--test results are not recorded")

    # Rows whose line is gone or whose mutant did not build stay in the table
    # as a record and are not run again
    columns, rows = read_table()
    chosen = [row for row in rows if (not opts.ids or row["id"] in opts.ids) and
              row["state"] not in RETIRED]
    if opts.test:
        other = dict(entry.split("=", 1) if "=" in entry else ("*", entry) for entry in opts.test)
        chosen = [dict(row, test=other.get(row["id"], other.get("*", row["test"])))
                  for row in chosen]
    # A block whose test list does not exist yet has no test to pass, so its
    # rows wait like those of a failing test
    tests = {}
    for block, setup in BLOCKS.items():
        path = os.path.join(ROOT, setup["list"])
        if os.path.exists(path):
            tests[block] = {name: args for name, args in read_list(path)}
    known = read_known(KNOWN)
    listed = [row for row in chosen if block_of(row["file"]) in tests]
    missing = sorted({row["test"] for row in listed if row["test"] not in
                      tests[block_of(row["file"])] and not formal_task(row["test"])})
    if missing:
        say("tests missing from the list: " + ", ".join(missing))
        return 1
    waivers = [row for row in rows if row["state"] == "waived"]
    if len(waivers) > MAX_WAIVERS:
        say("%d waivers, at most %d are allowed" % (len(waivers), MAX_WAIVERS))
        return 1

    os.makedirs(opts.build, exist_ok=True)
    source = os.path.join(opts.build, "src")
    snapshot(opts.source, source)
    if opts.source == "worktree":
        label = "work tree"
    else:
        label = subprocess.run(["git", "-C", ROOT, "rev-parse", "--short", opts.source],
                               check=True, capture_output=True, text=True).stdout.strip()
    named = {(block_of(row["file"]), row["test"]):
             tests[block_of(row["file"])].get(row["test"], []) for row in listed}
    baseline = run_baseline(opts, source, named, os.path.join(opts.build, "baseline"))

    # A unit joins when its own test passes; until then its rows are skipped
    failed = False
    runnable = []
    results = {}
    for row in chosen:
        block = block_of(row["file"])
        if block not in tests:
            where = BLOCKS[block]["list"]
            results[row["id"]] = ("waiting", "%s does not exist" % where)
            say("%s: skipped, the test list %s does not exist" % (row["id"], where))
            continue
        passed, _, ran = baseline[block, row["test"]]
        if passed:
            runnable.append(row)
        elif not ran:
            results[row["id"]] = ("waiting", "%s gave no result unmutated" % row["test"])
            say("%s: cannot run, its test %s gave no result unmutated" % (row["id"], row["test"]))
            failed = True
        else:
            why = "a known failure" if row["test"] in known else "failing unmutated"
            results[row["id"]] = ("waiting", "%s is %s" % (row["test"], why))
            say("%s: skipped, its test %s is %s" % (row["id"], row["test"], why))

    # Expected cost, taking each mutant as long as its test's baseline run
    expected = sum(baseline[block_of(row["file"]), row["test"]][1] for row in runnable)
    say("mutants: %d to run, about %.0f s of runs, %.0f s at %d jobs" % (
        len(runnable), expected, expected / max(1, opts.jobs), max(1, opts.jobs)))

    def one(row):
        say("%s: running %s on %s:%s" % (row["id"], row["test"], row["file"], row["line"]))
        seconds = baseline[block_of(row["file"]), row["test"]][1]
        state, note = run_mutant(opts, row, source, seconds, tests)
        say("%s: %s (%s)" % (row["id"], state, note))
        return row["id"], state, note

    with concurrent.futures.ThreadPoolExecutor(max(1, opts.jobs)) as pool:
        for mutant, state, note in pool.map(one, runnable):
            results[mutant] = (state, note)

    with open(os.path.join(opts.build, "results.tsv"), "w") as handle:
        handle.write("id\tstate\tnote\n")
        for row in chosen:
            handle.write("%s\t%s\t%s\n" % ((row["id"],) + results[row["id"]]))

    kept = []
    for row in rows:
        state, note = results.get(row["id"], (None, None))
        if state in RETIRED:
            say("%s: leaves the runs (%s), record it in the table" % (row["id"], state))
            failed = True
        if state in ("survived", "timeout") and row["state"] not in SETTLED:
            say("%s: %s on %s:%s, not waived" % (row["id"], state, row["file"], row["line"]))
            failed = True
        if state == "killed" and row["state"] in SETTLED:
            say("%s: marked %s but killed, check the table" % (row["id"], row["state"]))
        if state and state != "waiting" and not (row["state"] in SETTLED and state != "killed"):
            row["state"] = state
            row["note"] = "%s, at %s" % (note, label)
        kept.append(row)
    if opts.record:
        write_table(columns, kept)

    counts = {}
    for state, _ in results.values():
        counts[state] = counts.get(state, 0) + 1
    say("mutants: " + ", ".join("%d %s" % (count, state) for state, count in sorted(counts.items())))
    settled = ["%s %s" % (row["id"], row["state"]) for row in rows
               if results.get(row["id"], (None, None))[0] == "survived" and row["state"] in SETTLED]
    if settled:
        say("mutants: survivors accepted by the table: " + ", ".join(settled))
    say("mutants: %s in %.0f s" % ("FAILED" if failed else "passed", time.time() - started))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
