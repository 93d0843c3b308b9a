#!/usr/bin/env python3
"""Prove a mutant equivalent to the original unit with Yosys's equiv passes."""

import argparse
import os
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
from run import apply_mutant, read_table, snapshot  # noqa: E402

# Unit of each mutant that has an equivalence proof, the files it reads, and
# the signals that the mutant changes inside the unit. Those are left
# unmatched; every other signal of the same name, the outputs among them,
# must be proved equal.
PROOFS = {
    "m04": {
        "top": "atc_tagpipe",
        "files": ["atc_tagpipe.v", "atc_tag_decide.v", "atc_repl.v", "atc_ram_1r1w.v"],
        "differ": ["s2_inst_bypass_next", "s2_inst_bypass_reg",
                   "s3_inst_bypass_next", "s3_inst_bypass_reg"],
        "seq": 3,
    },
    "m84": {
        "top": "atc_hn_issue",
        "files": ["atc_hn_issue.v"],
        "differ": ["cls_any_idx", "cls_pick_idx"],
        "seq": 1,
    },
}

SCRIPT = """\
read_slang -I{gold} {gold_files} --top {top}
prep -top {top}
flatten
rename {top} gold
design -stash gold
read_slang -I{gate} {gate_files} --top {top}
prep -top {top}
flatten
rename {top} gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make -blacklist {blacklist} gold gate equiv
hierarchy -top equiv
equiv_simple -seq {seq}
equiv_status -assert
"""


def prove(row, source, folder, timeout):
    spec = PROOFS[row["id"]]
    gold = os.path.join(folder, "gold")
    gate = os.path.join(folder, "gate")
    for copy in (gold, gate):
        snapshot(source, copy)
    if apply_mutant(gate, row) is None:
        return "gone", "line no longer in %s" % row["file"]

    blacklist = os.path.join(folder, "differ.txt")
    with open(blacklist, "w") as handle:
        handle.write("\n".join(spec["differ"]) + "\n")
    script = os.path.join(folder, "equiv.ys")
    with open(script, "w") as handle:
        handle.write(SCRIPT.format(
            top=spec["top"], seq=spec["seq"], blacklist=blacklist,
            gold=os.path.join(gold, "rtl"), gate=os.path.join(gate, "rtl"),
            gold_files=" ".join(os.path.join(gold, "rtl", name) for name in spec["files"]),
            gate_files=" ".join(os.path.join(gate, "rtl", name) for name in spec["files"])))

    start = time.time()
    log = os.path.join(folder, "equiv.log")
    with open(log, "w") as handle:
        try:
            code = subprocess.call(["yosys", "-q", "-l", log + ".full", script], stdout=handle,
                                   stderr=subprocess.STDOUT, timeout=timeout,
                                   env=dict(os.environ, TMPDIR="/tmp"))
        except subprocess.TimeoutExpired:
            return "undecided", "no answer after %.0f s" % timeout
    seconds = time.time() - start
    if code != 0:
        return "not proved", "equiv_status found unproven signals, see %s (%.0f s)" % (log, seconds)
    return "equivalent", "equiv_simple -seq %d proved every matched signal of %s in %.0f s" % (
        spec["seq"], spec["top"], seconds)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="*", help="mutant ids (every one with a proof when none)")
    parser.add_argument("--build", default="build/mutants_equiv")
    parser.add_argument("--source", default="HEAD")
    parser.add_argument("--timeout", type=float, default=1200.0)
    opts = parser.parse_args()

    _, rows = read_table()
    ids = opts.ids or sorted(PROOFS)
    failed = False
    for row in rows:
        if row["id"] not in ids:
            continue
        if row["id"] not in PROOFS:
            print("%s: no equivalence proof is set up" % row["id"])
            failed = True
            continue
        folder = os.path.abspath(os.path.join(opts.build, row["id"]))
        os.makedirs(folder, exist_ok=True)
        state, note = prove(row, opts.source, folder, opts.timeout)
        print("%s: %s (%s)" % (row["id"], state, note), flush=True)
        failed |= state != "equivalent"
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
