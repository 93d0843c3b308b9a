#!/usr/bin/env python3
"""Run the test list with coverage on, merge the data and check the targets."""

import argparse
import collections
import glob
import os
import re
import subprocess
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
RUNNER = os.path.join(HERE, "..", "run_tests.py")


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
        return rules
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


def excluded_lines(rules, rtl_files):
    """Map of file to {line: reason}."""
    result = collections.defaultdict(dict)
    for name, where, reason in rules:
        if name not in rtl_files:
            raise ValueError(f"exclusion names {name}, which is not in the build")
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


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--rtl-f", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--sim", required=True, help="simulator binary, {setw} replaced")
    parser.add_argument("--builds", default="", help="SET_W builds to run, all when empty")
    parser.add_argument("--no-run", action="store_true", help="only merge existing data")
    opts = parser.parse_args()

    data_dir = os.path.join(opts.out, "data")
    os.makedirs(data_dir, exist_ok=True)
    problems = []

    # Tests
    if not opts.no_run:
        for old in glob.glob(os.path.join(data_dir, "*.dat")):
            os.remove(old)
        command = (f"{opts.sim} +TEST={{test}} {{args}} +verilator+seed+{{seed}} "
                   f"+verilator+rand+reset+2 +verilator+coverage+file+{data_dir}/{{test}}.dat")
        runner = [sys.executable, RUNNER, "--label", "coverage", "--list", opts.list,
                  "--known", opts.known, "--logdir", os.path.join(opts.out, "logs"),
                  "--jobs", str(opts.jobs), "--builds", opts.builds, "--", command]
        if subprocess.call(runner) != 0:
            problems.append("tests failed under coverage")

    # Merge
    data_files = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
    if not data_files:
        print("coverage: no coverage data written")
        return 1
    merged = os.path.join(opts.out, "merged.dat")
    subprocess.check_call(["verilator_coverage", "--write", merged] + data_files)

    rtl_files = [f for f in rtl_files_of(opts.rtl_f) if f.endswith(".v")]
    exclusions = excluded_lines(read_exclusions(opts.exclusions), set(rtl_files))

    # Per-file lines and branches
    lines_hit = collections.defaultdict(dict)
    branches = collections.defaultdict(dict)
    covers = {}
    for fields, count in read_points(merged):
        name = fields["f"]
        kind = fields["t"]
        if kind == "user" and name.endswith("atc_cover.sv"):
            label = fields.get("o", "")
            covers[label] = covers.get(label, 0) + count
            continue
        if name not in rtl_files:
            continue
        if kind == "line":
            for line in span_lines(fields):
                lines_hit[name][line] = lines_hit[name].get(line, 0) + count
        elif kind == "branch":
            key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
            branches[name][key] = branches[name].get(key, 0) + count

    print()
    print(f"{'file':28s} {'lines':>15s} {'branches':>15s}")
    total = collections.Counter()
    for name in rtl_files:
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
                print(f"{name:28s} {'no data':>15s}")
            else:
                print(f"{name:28s} {'no procedural code':>31s}")
            continue
        line_cov = sum(1 for v in line_points.values() if v)
        branch_cov = sum(1 for v in branch_points.values() if v)
        total["lines"] += len(line_points)
        total["lines_hit"] += line_cov
        total["branches"] += len(branch_points)
        total["branches_hit"] += branch_cov

        def pct(hit, count):
            return f"{hit}/{count} {100.0 * hit / count:5.1f}%" if count else "-"

        print(f"{name:28s} {pct(line_cov, len(line_points)):>15s} "
              f"{pct(branch_cov, len(branch_points)):>15s}")

    for name in sorted(glob.glob("rtl/*.v")):
        if name not in rtl_files:
            print(f"{name:28s} not in the build, not counted")

    if not total["lines"] or not total["branches"]:
        problems.append("no line or no branch points found")
        line_pct = branch_pct = 0.0
    else:
        line_pct = 100.0 * total["lines_hit"] / total["lines"]
        branch_pct = 100.0 * total["branches_hit"] / total["branches"]
    print(f"{'total':28s} {total['lines_hit']}/{total['lines']} {line_pct:5.1f}%"
          f"  {total['branches_hit']}/{total['branches']} {branch_pct:5.1f}%")
    excluded = sum(len(v) for v in exclusions.values())
    print(f"coverage: {excluded} lines excluded by {opts.exclusions}")

    # Cover points
    print()
    if not covers:
        problems.append("no cover points in the data")
    missed = [label for label, count in sorted(covers.items()) if count == 0]
    for label, count in sorted(covers.items()):
        print(f"cover {label:28s} {'hit ' + str(count) if count else 'MISSED'}")
    print(f"coverage: {len(covers) - len(missed)} of {len(covers)} cover points hit")
    if missed:
        problems.append(f"{len(missed)} cover points missed")

    for label, value in (("lines", line_pct), ("branches", branch_pct)):
        if value < opts.min:
            problems.append(f"{label} {value:.1f}% below {opts.min:.0f}%")

    for problem in problems:
        print(f"coverage: FAILED: {problem}")
    if not problems:
        print("coverage: passed")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
