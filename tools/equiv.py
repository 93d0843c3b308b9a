#!/usr/bin/env python3
"""Prove a synthesized or routed netlist equal to its RTL with eqcheck."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

CELL_GROUPS = (
    "AO_RVT_SS_nldm_211120.lib.gz",
    "INVBUF_RVT_SS_nldm_220122.lib.gz",
    "OA_RVT_SS_nldm_211120.lib.gz",
    "SEQ_RVT_SS_nldm_220123.lib",
    "SIMPLE_RVT_SS_nldm_211120.lib.gz",
)
MACROS = (
    "fakeram7_2048x39", "fakeram7_256x256", "fakeram7_64x256",
    "fakeregfile_128x64", "fakeregfile_64x64", "fakeregfile_32x46",
)

# Findings of the reference that call for golden_x: dont_care
X_KINDS = {"x", "z", "undriven", "full_case", "parallel_case"}
# Findings that stop the check
STOP_KINDS = {"stop", "latch", "async", "init"}


def libraries():
    flow_home = os.environ.get("FLOW_HOME")
    if not flow_home:
        sys.exit("equiv: FLOW_HOME must name the OpenROAD-flow-scripts flow folder")
    lib_dir = Path(flow_home) / "platforms" / "asap7" / "lib" / "NLDM"
    cells = [lib_dir / f"asap7sc7p5t_{group}" for group in CELL_GROUPS]
    macros = [lib_dir / f"{macro}.lib" for macro in MACROS]
    for path in cells + macros:
        if not path.is_file():
            sys.exit(f"equiv: {path} is missing")
    return cells, macros


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", required=True)
    parser.add_argument("--netlist", required=True, help="netlist to prove")
    parser.add_argument("--stages", required=True, help="stages folder of its synthesis")
    parser.add_argument("--rtl-f", default="rtl/atc_slc.f")
    parser.add_argument("--set-w", required=True)
    parser.add_argument("--work", required=True, help="run folder, emptied first")
    parser.add_argument("--wall", type=int, default=1800, help="time budget in seconds")
    parser.add_argument("--threads", type=int, default=3)
    parser.add_argument("--ref-tool", default="gatesyn")
    parser.add_argument("--equiv-tool", default="eqcheck")
    args = parser.parse_args()

    cells, macros = libraries()
    work = Path(args.work).resolve()
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)

    # eqcheck refuses inputs in its working folder and paths through links,
    # so the inputs are copied one folder below the real run folder.
    shutil.copyfile(args.netlist, inputs / "net.v")
    shutil.copytree(args.stages, inputs / "stages")

    # Reference from the RTL
    ref_cmd = [args.ref_tool, "ref", "--top", args.top]
    for path in cells + macros:
        ref_cmd += ["--lib", str(path)]
    # A unit gets SET_W only when its module declares it, as in synthesis
    source = Path("rtl") / f"{args.top}.v"
    if source.is_file() and re.search(r"parameter\s+SET_W\b", source.read_text()):
        ref_cmd += ["-G", f"SET_W={args.set_w}"]
    ref_cmd += ["-D", "ATC_RAM_MACROS",
                "--language", "1364-2005", "-I", "rtl", "-f", args.rtl_f,
                "--findings", str(inputs / "findings.txt"),
                "-o", str(inputs / "ref.v")]
    with open(work / "ref.log", "w") as log:
        status = subprocess.call(ref_cmd, stdout=log, stderr=subprocess.STDOUT)
    if status != 0 or not (inputs / "ref.v").is_file():
        print(f"equiv: reference not written (exit {status}), see {work / 'ref.log'}")
        return 1

    # Findings
    golden_x = "free"
    for line in (inputs / "findings.txt").read_text().splitlines():
        words = line.split()
        if not words:
            continue
        if words[0] in STOP_KINDS:
            print(f"equiv: the reference has a finding that the check cannot take: {line}")
            return 1
        if words[0] in X_KINDS:
            print(f"equiv: finding {line}, so an x of the RTL may take any value")
            golden_x = "dont_care"

    # Job
    # The SET_W parameter is not in the top's name, because the reference
    # and the netlist are both built with it.
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/net.v', 'in/ref.v.boxes']",
        f"verilog_design1_top: '{args.top}'",
        f"verilog_design2_top: '{args.top}'",
        f"liberty_files: {quoted(cells + macros)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        "clock: ['clk']",
        "hints: ['in/stages']",
        f"threads: {args.threads}",
        f"budget_wall_s: {args.wall}",
        "report_json: 'report.json'",
        "log_file: 'equiv.log'",
    ]
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    with open(work / "run.log", "w") as log:
        status = subprocess.call([args.equiv_tool, "--config", "job.yaml"], cwd=work,
                                 stdout=log, stderr=subprocess.STDOUT)
    verdict = [line for line in (work / "run.log").read_text().splitlines()
               if "Verdict:" in line]
    print(f"equiv {args.top}: exit {status}")
    for line in verdict[-1:]:
        print(line[line.index("Verdict:"):])
    if status != 0:
        print(f"equiv {args.top}: FAIL, see {work / 'run.log'}")
        return 1
    print(f"equiv {args.top}: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
