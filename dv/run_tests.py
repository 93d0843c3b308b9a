#!/usr/bin/env python3
"""Run the tests of a list with one simulator command and summarize them."""

import argparse
import hashlib
import json
import os
import re
import shlex
import subprocess
import sys
import time


def read_list(path):
    tests = []
    with open(path) as handle:
        for raw in handle:
            line = raw.split("#", 1)[0].strip()
            if line:
                words = line.split()
                tests.append((words[0], words[1:]))
    return tests


def setw_of(args, default):
    """SET_W build of a test: its @N word, else the default."""
    for word in args:
        if word.startswith("@"):
            return word[1:]
    return default


def in_builds(tests, builds, default):
    """Tests of the SET_W builds named in a space- or comma-separated list."""
    wanted = set(re.split(r"[\s,]+", builds.strip()))
    return [t for t in tests if setw_of(t[1], default) in wanted]


def read_known(path):
    """Test entries of the known-issues list: lines of the form
    ``* ``name``: reason``; other entries are not tests."""
    known = {}
    if path and os.path.exists(path):
        with open(path) as handle:
            for raw in handle:
                match = re.match(r"^\* ``([\w.]+)``:?\s*(.*)$", raw.strip())
                if match:
                    known[match.group(1)] = match.group(2)
    return known


def digest(path):
    sha = hashlib.sha256()
    with open(path, "rb") as handle:
        for block in iter(lambda: handle.read(1 << 20), b""):
            sha.update(block)
    return sha.hexdigest()


def parse_build_commands(items):
    """SETW=COMMAND pairs, for builds that run with their own command."""
    commands = {}
    for item in items:
        setw, sep, command = item.partition("=")
        if not sep or not setw or not command.strip():
            raise ValueError(f"--build-command needs SETW=COMMAND, not {item!r}")
        for one in re.split(r"[\s,]+", setw.strip()):
            commands[one] = command.strip()
    return commands


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--known", default="")
    parser.add_argument("--logdir", required=True)
    parser.add_argument("--label", default="sim")
    parser.add_argument("--only", default="")
    parser.add_argument("--builds", default="",
                        help="SET_W builds to run; tests of other builds are skipped")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--default-setw", default="7",
                        help="SET_W build of a test without @N")
    parser.add_argument("--build-command", action="append", default=[],
                        help="SETW=COMMAND: tests of these builds run with COMMAND")
    parser.add_argument("--data-dir", default="",
                        help="folder of the files that {data} names, one per test")
    parser.add_argument("--record", default="",
                        help="JSON file of what each test ran and wrote, for a later step")
    parser.add_argument("command", nargs=argparse.REMAINDER,
                        help="command; {test} {args} {seed} {setw} {log} {data} are replaced")
    opts = parser.parse_args()
    template = " ".join(opts.command).lstrip("- ")
    try:
        build_commands = parse_build_commands(opts.build_command)
    except ValueError as error:
        print(f"{opts.label}: FAILED: {error}")
        return 1
    if not opts.data_dir and any("{data}" in t for t in [template, *build_commands.values()]):
        print(f"{opts.label}: FAILED: a command writes {{data}} but no --data-dir is given")
        return 1
    # A record left by an earlier run must not outlive this one
    if opts.record and os.path.exists(opts.record):
        os.remove(opts.record)
    if not os.path.isfile(opts.list):
        print(f"{opts.label}: FAILED: test list {opts.list} not found")
        return 1
    tests = read_list(opts.list)
    if opts.only:
        wanted = set(opts.only.split(","))
        tests = [t for t in tests if t[0] in wanted]
    skipped = []
    if opts.builds:
        kept = in_builds(tests, opts.builds, opts.default_setw)
        skipped = [t for t in tests if t not in kept]
        tests = kept
    known = read_known(opts.known)
    os.makedirs(opts.logdir, exist_ok=True)
    if opts.data_dir:
        os.makedirs(opts.data_dir, exist_ok=True)
    if not tests:
        print(f"{opts.label}: FAILED: no tests selected from {opts.list}")
        return 1

    running = []
    results = {}
    records = {}
    programs = {}
    pending = list(tests)
    began = time.time()

    def launch(name, args):
        seed = "1"
        setw = opts.default_setw
        plusargs = []
        for word in args:
            if word.startswith("@"):
                setw = word[1:]
                continue
            if word.startswith("+SEED="):
                seed = word.split("=", 1)[1]
            plusargs.append(word)
        log = os.path.join(opts.logdir, f"{name}.log")
        chosen = build_commands.get(setw, template)
        data = os.path.join(opts.data_dir, f"{name}.dat") if "{data}" in chosen else ""
        if data and os.path.exists(data):
            os.remove(data)
        command = chosen.format(test=name, args=" ".join(plusargs), seed=seed,
                                setw=setw, log=log, data=data)

        # The program is the first word, fingerprinted once per run
        program = shlex.split(command)[0]
        if program not in programs:
            programs[program] = digest(program) if os.path.isfile(program) else None
        records[name] = {"name": name, "args": list(args), "setw": setw, "template": chosen,
                         "command": command, "program": program,
                         "program_sha256": programs[program], "data": data, "log": log}

        handle = open(log, "w")
        handle.write(f"# {command}\n")
        handle.flush()
        proc = subprocess.Popen(command, shell=True, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        return (name, proc, handle, log, time.time())

    while pending or running:
        while pending and len(running) < opts.jobs:
            name, args = pending.pop(0)
            running.append(launch(name, args))
        still = []
        for name, proc, handle, log, start in running:
            code = proc.poll()
            if code is None and time.time() - start > opts.timeout:
                os.killpg(proc.pid, 9)
                proc.wait()
                code = "timeout"
            if code is None:
                still.append((name, proc, handle, log, start))
                continue
            handle.close()
            text = open(log, errors="replace").read()
            passed = (code == 0 and f"TEST {name} PASSED" in text
                      and "ERROR" not in text.replace("ERRORS: 0", ""))
            results[name] = (passed, code, time.time() - start, log)
            entry = records[name]
            entry.update(exit=code, passed=passed, seconds=round(time.time() - start, 1))
            if entry["data"]:
                entry["data_sha256"] = (digest(entry["data"]) if os.path.isfile(entry["data"])
                                        else None)
        running = still
        time.sleep(0.2)

    if opts.record:
        os.makedirs(os.path.dirname(opts.record) or ".", exist_ok=True)
        with open(opts.record + ".tmp", "w") as handle:
            json.dump({"list": opts.list, "default_setw": opts.default_setw,
                       "tests": [records[name] for name, _ in tests]}, handle, indent=1)
        os.replace(opts.record + ".tmp", opts.record)

    n_pass = n_fail = n_known = 0
    for name, _ in tests:
        passed, code, seconds, log = results[name]
        if passed:
            state = "PASS"
            n_pass += 1
            if name in known:
                state = "PASS (listed as a known issue: remove it from the list)"
        elif name in known:
            state = f"KNOWN FAIL ({known[name]})"
            n_known += 1
        else:
            state = f"FAIL (exit {code}, see {log})"
            n_fail += 1
        print(f"{opts.label}: {name:28s} {state} [{seconds:.1f} s]")
    for name, args in skipped:
        print(f"{opts.label}: {name:28s} SKIPPED (SET_W {setw_of(args, opts.default_setw)} "
              f"is not among the builds {opts.builds})")
    print(f"{opts.label}: {n_known} known failures listed in the known-issues list")
    print(f"{opts.label}: {n_pass} passed, {n_fail} failed in {time.time() - began:.0f} s "
          f"with {opts.jobs} jobs")
    return 0 if n_fail == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
