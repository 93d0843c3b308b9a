#!/usr/bin/env python3
"""Merge a block's coverage data over its test list and check the targets."""

import argparse
import collections
import fnmatch
import glob
import json
import os
import re
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
RUNNER = os.path.join(HERE, "..", "run_tests.py")
sys.path.insert(0, os.path.join(HERE, ".."))
from run_tests import digest, in_builds, read_known, read_list, setw_of  # noqa: E402


def read_points(path):
    """Coverage points of a Verilator data file as (fields, count)."""
    points = []
    with open(path, errors="replace") as handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, raw in enumerate(handle, 2):
            match = re.match(r"^C '(.*)' (\d+)$", raw.rstrip("\n"))
            if not match:
                raise ValueError(f"{path}:{number}: unparsed record")
            fields = {}
            for part in match.group(1).split("\x01")[1:]:
                name, _, value = part.partition("\x02")
                fields[name] = value
            for name in ("f", "l", "t"):
                if name not in fields:
                    raise ValueError(f"{path}:{number}: record without '{name}'")
            points.append((fields, int(match.group(2))))
    return points


def span_lines(fields):
    """Source lines of a block point, from its S field (e.g. 107-108,115)."""
    text = fields.get("S", fields["l"])
    lines = set()
    for piece in text.split(","):
        if "-" in piece:
            first, last = piece.split("-", 1)
            lines.update(range(int(first), int(last) + 1))
        elif piece:
            lines.add(int(piece))
    return lines


def read_exclusions(path):
    """Lines of the form 'file:line reason' or 'file:/regex/ reason'."""
    rules = []
    if not os.path.exists(path):
        raise ValueError(f"{path}: exclusion list not found")
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = re.match(r"^(\S+?):(\d+|/.+?/)\s+(\S.*)$", line)
            if not match:
                raise ValueError(f"{path}:{number}: needs 'file:line reason' or 'file:/regex/ reason'")
            where = match.group(2)
            if where.startswith("/"):
                rules.append((match.group(1), re.compile(where[1:-1]), match.group(3)))
            else:
                rules.append((match.group(1), int(where), match.group(3)))
    return rules


def excluded_lines(rules, counted):
    """Map of file to {line: reason}, for the files this block counts. A rule
    for a file of the other block is left to that block."""
    result = collections.defaultdict(dict)
    for name, where, reason in rules:
        if not os.path.isfile(name):
            raise ValueError(f"exclusion names {name}, which does not exist")
        if name not in counted:
            continue
        if isinstance(where, int):
            result[name][where] = reason
            continue
        with open(name) as handle:
            hits = 0
            for number, text in enumerate(handle, 1):
                if where.search(text):
                    result[name][number] = reason
                    hits += 1
        if hits == 0:
            raise ValueError(f"exclusion pattern {where.pattern} matches nothing in {name}")
    return result


def rtl_files_of(listing):
    files = []
    with open(listing) as handle:
        for raw in handle:
            line = raw.strip()
            if line and not line.startswith(("+", "-", "#")):
                files.append(line)
    return files


def line_ranges(lines):
    """Sorted line numbers as 'a-b,c'."""
    pieces = []
    for number in sorted(lines):
        if pieces and number == pieces[-1][1] + 1:
            pieces[-1][1] = number
        else:
            pieces.append([number, number])
    return ",".join(str(a) if a == b else f"{a}-{b}" for a, b in pieces)


def recorded_tests(record_path, tests, template, data_dir, default_setw):
    """Entries of a finished test run that match the list, the command and the
    binary as it is now, with data files unchanged since the run. Returns
    (entries, None), or (None, reason) when the run cannot be used."""
    if not os.path.isfile(record_path):
        return None, "no record of a test run"
    try:
        with open(record_path) as handle:
            entries = {entry["name"]: entry for entry in json.load(handle)["tests"]}
    except (ValueError, KeyError, TypeError) as error:
        return None, f"unreadable record ({error})"
    chosen = []
    programs = {}
    for name, words in tests:
        entry = entries.get(name)
        if entry is None:
            return None, f"{name} did not run"
        try:
            if entry["args"] != words or entry["setw"] != setw_of(words, default_setw):
                return None, f"{name} ran with other arguments"
            if entry["template"] != template:
                return None, f"{name} ran with another command"
            data = os.path.join(data_dir, f"{name}.dat")
            if os.path.abspath(entry["data"]) != os.path.abspath(data):
                return None, f"{name} wrote its data elsewhere"
            program = entry["program"]
            if program not in programs:
                programs[program] = digest(program) if os.path.isfile(program) else None
            if programs[program] is None or programs[program] != entry["program_sha256"]:
                return None, f"{program} is not the binary that ran {name}"
            now = digest(data) if os.path.isfile(data) else None
            if now != entry["data_sha256"]:
                return None, f"{data} changed after {name} ran"
            if not isinstance(entry["passed"], bool):
                return None, f"record of {name} has no result"
        except KeyError as error:
            return None, f"record of {name} has no {error}"
        chosen.append(entry)
    return chosen, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--block", required=True, help="name in the output")
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--rtl-f", required=True)
    parser.add_argument("--count", default="rtl/*.v",
                        help="files of the list that count, as a pattern")
    parser.add_argument("--skip", default="",
                        help="files of another block, as a pattern")
    parser.add_argument("--cover-source", required=True,
                        help="file name of the block's cover points")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--command", required=True,
                        help="test command of the coverage binary, as the test runner takes it")
    parser.add_argument("--data-dir", required=True, help="folder of the per-test data files")
    parser.add_argument("--record", required=True, help="record of the run that wrote the data")
    parser.add_argument("--builds", default="", help="SET_W builds to run, all when empty")
    parser.add_argument("--default-setw", default="7", help="SET_W build of a test without @N")
    parser.add_argument("--no-run", action="store_true",
                        help="only merge the data of an earlier run, and fail without one")
    opts = parser.parse_args()

    began = time.time()
    problems = []
    report = []

    def say(text=""):
        report.append(text)

    tests = read_list(opts.list)
    if opts.builds:
        tests = in_builds(tests, opts.builds, opts.default_setw)
    if not tests:
        print(f"coverage {opts.block}: FAILED: no tests of builds {opts.builds} in {opts.list}")
        return 1

    # Tests. The data of a run by the test target is taken when that run
    # covered the whole list on the binary as it is now, else the list runs here.
    entries, stale = recorded_tests(opts.record, tests, opts.command, opts.data_dir,
                                    opts.default_setw)
    if entries is not None:
        say(f"coverage {opts.block}: data of {len(entries)} tests from the run recorded in "
            f"{opts.record}, checked against the current list, binary and data files")
    elif opts.no_run:
        print(f"coverage {opts.block}: FAILED: no data to merge: {stale}")
        return 1
    else:
        say(f"coverage {opts.block}: running the tests, because the earlier data is not usable: "
            f"{stale}")
        for old in glob.glob(os.path.join(opts.data_dir, "*.dat")):
            os.remove(old)
        runner = [sys.executable, RUNNER, "--label", f"coverage {opts.block}", "--list", opts.list,
                  "--known", opts.known, "--logdir", os.path.join(opts.out, "logs"),
                  "--jobs", str(opts.jobs), "--builds", opts.builds,
                  "--default-setw", opts.default_setw, "--data-dir", opts.data_dir,
                  "--record", opts.record, "--", opts.command]
        # Captured, so that a parallel make prints each block in one piece
        result = subprocess.run(runner, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        say(result.stdout.rstrip("\n"))
        entries, stale = recorded_tests(opts.record, tests, opts.command, opts.data_dir,
                                        opts.default_setw)
        if entries is None:
            print("\n".join(report))
            print(f"coverage {opts.block}: FAILED: the run left no usable data: {stale}")
            return 1

    known = read_known(opts.known)
    for entry in entries:
        if not entry["passed"] and entry["name"] in known:
            say(f"coverage {opts.block}: {entry['name']} failed as listed "
                f"({known[entry['name']]})")
    failed = [e for e in entries if not e["passed"] and e["name"] not in known]
    for entry in failed:
        say(f"coverage {opts.block}: {entry['name']} failed (exit {entry['exit']}, "
            f"see {entry['log']})")
    if failed:
        problems.append(f"{len(failed)} tests failed under coverage")

    # Merge
    data_files = [e["data"] for e in entries if e["data_sha256"] is not None]
    if not data_files:
        print("\n".join(report))
        print(f"coverage {opts.block}: FAILED: no coverage data written")
        return 1
    merged = os.path.join(opts.out, "merged.dat")
    subprocess.check_call(["verilator_coverage", "--write", merged] + data_files)

    rtl_files = [f for f in rtl_files_of(opts.rtl_f) if f.endswith(".v")]
    def ours(name):
        return fnmatch.fnmatch(name, opts.count) and not (opts.skip and fnmatch.fnmatch(name, opts.skip))

    counted = [f for f in rtl_files if ours(f)]
    if not counted:
        print("\n".join(report))
        print(f"coverage {opts.block}: FAILED: no file of {opts.rtl_f} matches {opts.count}")
        return 1
    exclusions = excluded_lines(read_exclusions(opts.exclusions), set(counted))

    # Per-file lines and branches
    lines_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    for fields, count in read_points(merged):
        name = fields["f"]
        kind = fields["t"]
        if os.path.basename(name) == opts.cover_source and kind in ("user", "covergroup"):
            # Cover statements are named by their label, covergroup bins by
            # their path in the group
            label = fields.get("o", "") if kind == "user" else fields.get("h", "")
            covers[label] = covers.get(label, 0) + count
            continue
        if name not in counted:
            continue
        if kind == "line":
            for line in span_lines(fields):
                lines_hit[name][line] = lines_hit[name].get(line, 0) + count
        elif kind == "branch":
            key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + count

    say()
    say(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
    total = collections.Counter()
    uncovered = []
    for name in counted:
        skip = exclusions.get(name, {})
        line_points = {k: v for k, v in lines_hit[name].items() if k not in skip}
        branch_points = {k: v for k, v in branches[name].items() if int(k[0]) not in skip}
        if not line_points and not branch_points:
            # Verilator puts points only on procedural code, so a file of
            # instances and assigns has none
            with open(name) as handle:
                procedural = re.search(r"\balways\b", handle.read())
            if procedural:
                problems.append(f"{name}: no line or branch data")
                say(f"{name:28s} {'no data':>15s}")
            else:
                say(f"{name:28s} {'no procedural code':>31s}")
            continue
        line_cov = sum(1 for v in line_points.values() if v)
        branch_cov = sum(1 for v in branch_points.values() if v)
        total["lines"] += len(line_points)
        total["lines_hit"] += line_cov
        total["branches"] += len(branch_points)
        total["branches_hit"] += branch_cov
        missed_lines = [k for k, v in line_points.items() if not v]
        missed_branches = sorted({int(k[0]) for k, v in branch_points.items() if not v})
        if missed_lines:
            uncovered.append(f"{name} lines {line_ranges(missed_lines)}")
        if missed_branches:
            uncovered.append(f"{name} branches at lines {line_ranges(missed_branches)}")

        def pct(hit, count):
            return f"{hit}/{count} {100.0 * hit / count:5.1f}%" if count else "-"

        say(f"{name:28s} {pct(line_cov, len(line_points)):>15s} "
            f"{pct(branch_cov, len(branch_points)):>15s}")

    for name in sorted(glob.glob(opts.count)):
        if ours(name) and name not in rtl_files:
            say(f"{name:28s} not in the build, not counted")

    if not total["lines"] or not total["branches"]:
        problems.append("no line or no branch points found")
        line_pct = branch_pct = 0.0
    else:
        line_pct = 100.0 * total["lines_hit"] / total["lines"]
        branch_pct = 100.0 * total["branches_hit"] / total["branches"]
    say(f"{'total':28s} {total['lines_hit']}/{total['lines']} {line_pct:5.1f}%"
        f"  {total['branches_hit']}/{total['branches']} {branch_pct:5.1f}%")
    excluded = sum(len(v) for v in exclusions.values())
    say(f"coverage {opts.block}: {excluded} lines excluded by {opts.exclusions}")
    uncovered_file = os.path.join(opts.out, "uncovered.txt")
    with open(uncovered_file, "w") as handle:
        handle.write("".join(line + "\n" for line in uncovered))
    if uncovered:
        say(f"coverage {opts.block}: missed lines and branches are listed in {uncovered_file}")

    # Cover points
    say()
    if not covers:
        problems.append(f"no cover points of {opts.cover_source} in the data")
    missed = [label for label, count in sorted(covers.items()) if count == 0]
    for label, count in sorted(covers.items()):
        say(f"cover {label:44s} {'hit ' + str(count) if count else 'MISSED'}")
    say(f"coverage {opts.block}: {len(covers) - len(missed)} of {len(covers)} cover points hit")
    if missed:
        problems.append(f"{len(missed)} cover points missed")

    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        if value < opts.min:
            problems.append(f"{label} {value:.1f}% below {opts.min:.0f}%")

    for problem in problems:
        say(f"coverage {opts.block}: FAILED: {problem}")
    if not problems:
        say(f"coverage {opts.block}: passed")
    say(f"coverage {opts.block}: tests and report took {time.time() - began:.0f} s")
    text = "\n".join(report) + "\n"
    with open(os.path.join(opts.out, "report.txt"), "w") as handle:
        handle.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
