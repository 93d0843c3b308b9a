#!/usr/bin/env python3
"""Sign-off figures of a layout run, and its pass or fail."""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"{path}: missing")
    figures = {"slack": {}, "failing_endpoints": {}, "failing": [], "unrouted": []}
    ended = False
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words:
            continue
        key = words[0]
        if key in ("cells", "macros", "physical_cells", "nets", "routed_nets") and len(words) == 2:
            figures[key] = int(words[1])
        elif key in ("cell_area", "macro_area", "die_area") and len(words) == 2:
            figures[key] = float(words[1])
        elif key == "slack" and len(words) == 4 and words[3] != "none":
            figures["slack"][(words[1], words[2])] = float(words[3])
        elif key == "failing_endpoints" and len(words) == 4:
            figures["failing_endpoints"][(words[1], words[2])] = int(words[3])
        elif key == "failing" and len(words) == 6:
            figures["failing"].append((words[1], words[2], float(words[3]), words[4], words[5]))
        elif key == "unrouted" and len(words) == 2:
            figures["unrouted"].append(words[1])
        elif key == "end" and len(words) == 1:
            ended = True
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    if not ended:
        raise ReportError(f"{path}: cut short (no end line)")
    for key in ("cells", "cell_area", "macros", "macro_area", "die_area", "nets", "routed_nets"):
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in figures["slack"]:
                raise ReportError(f"{path}: no {check} slack at {corner}")
            if (corner, check) not in figures["failing_endpoints"]:
                raise ReportError(f"{path}: no {check} endpoint count at {corner}")
    return figures


def read_route(log_dir, report_dir):
    # The router's own count, cross-checked against its marker report
    metrics = log_dir / "5_2_route.json"
    if not metrics.is_file():
        raise ReportError(f"{metrics}: missing")
    data = json.loads(metrics.read_text())
    key = "detailedroute__route__drc_errors"
    if key not in data:
        raise ReportError(f"{metrics}: no {key}")
    count = int(data[key])

    markers = report_dir / "5_route_drc.rpt"
    if not markers.is_file():
        raise ReportError(f"{markers}: missing")
    listed = sum(1 for line in markers.read_text().splitlines()
                 if re.match(r"\s*violation type:", line))
    if listed != count:
        raise ReportError(f"{markers}: lists {listed} violations, the router counted {count}")
    return count


def check(top, work):
    base = Path(work)
    report_dir = base / "reports" / "asap7" / top / "base"
    log_dir = base / "logs" / "asap7" / top / "base"
    figures = read_signoff(report_dir / "6_signoff.rpt")
    drc = read_route(log_dir, report_dir)

    faults = []
    if figures["routed_nets"] != figures["nets"] or figures["unrouted"]:
        faults.append(f"{figures['nets'] - figures['routed_nets']} nets not routed")
    if drc:
        faults.append(f"{drc} router DRC violations")
    for corner in CORNERS:
        for kind in CHECKS:
            if figures["slack"][(corner, kind)] < 0:
                faults.append(f"negative {kind} slack at {corner}")

    lines = [f"block {top}"]
    lines.append(f"cells {figures['cells']}  cell area {figures['cell_area']:.1f} um2  "
                 f"macros {figures['macros']}  macro area {figures['macro_area']:.1f} um2  "
                 f"die {figures['die_area']:.1f} um2")
    lines.append(f"nets routed {figures['routed_nets']} of {figures['nets']}  "
                 f"router DRC violations {drc}")
    for corner in CORNERS:
        setup = figures["slack"][(corner, "setup")]
        hold = figures["slack"][(corner, "hold")]
        lines.append(f"{corner} setup slack {setup:.1f} ps "
                     f"({figures['failing_endpoints'][(corner, 'setup')]} failing endpoints)  "
                     f"hold slack {hold:.1f} ps "
                     f"({figures['failing_endpoints'][(corner, 'hold')]} failing endpoints)")
    for name in figures["unrouted"]:
        lines.append(f"unrouted net {name}")
    for corner, kind, slack, start, end in figures["failing"]:
        lines.append(f"failing {corner} {kind} {slack:.1f} ps from {start} to {end}")
    lines.append(f"result {'FAIL: ' + ', '.join(faults) if faults else 'PASS'}")
    print("\n".join(lines))
    return not faults


def summary(paths):
    # One line per block from the files written by check()
    passed = True
    for path in map(Path, paths):
        text = path.read_text().splitlines() if path.is_file() else []
        result = [line for line in text if line.startswith("result ")]
        block = [line for line in text if line.startswith("block ")]
        if len(result) != 1 or len(block) != 1:
            print(f"{path}: no result")
            passed = False
            continue
        print(f"{block[0][6:]}: {result[0][7:]}")
        passed &= result[0] == "result PASS"
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--top", help="design name of the layout run")
    parser.add_argument("--work", help="WORK_HOME of the layout run")
    parser.add_argument("--summary", nargs="+", metavar="FILE",
                        help="result files of earlier runs")
    args = parser.parse_args()
    try:
        if args.summary:
            passed = summary(args.summary)
        elif args.top and args.work:
            passed = check(args.top, args.work)
        else:
            parser.error("give --top and --work, or --summary")
    except (ReportError, OSError, ValueError) as error:
        print(f"error: {error}")
        return 2
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
