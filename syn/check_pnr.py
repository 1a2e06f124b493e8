#!/usr/bin/env python3
"""Layout report check"""

import argparse
import json
import re
import sys
from pathlib import Path

SLACK = re.compile(r"slack (WC|BC) (max|min) wns (-?\d+\.\d) tns (-?\d+\.\d)$")
PATH = re.compile(r"path (WC|BC) (max|min) (-?\d+\.\d) (\S+) (\S+)$")
CELLS = re.compile(r"cells (\d+) macros (\d+) area (\d+\.\d)$")
NETS = re.compile(r"nets signal (\d+) unrouted (\d+)$")

# Lines of the router's violation report
DRC_LINE = re.compile(r"(violation type: .+|\s+srcs: .*|\s+comment: .*"
                      r"|\s+congestion information: .*|\s+bbox = .+)$")


class ReportError(Exception):
    pass


def read_corners(path):
    """Read the corner report that the flow's final step writes"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    slack = {}
    paths = []
    cells = nets = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if match := SLACK.match(line):
            corner, check, wns, tns = match.groups()
            slack[(corner, check)] = (float(wns), float(tns))
        elif match := PATH.match(line):
            corner, check, value, start, end = match.groups()
            paths.append((corner, check, float(value), start, end))
        elif match := CELLS.match(line):
            cells = tuple(float(value) for value in match.groups())
        elif match := NETS.match(line):
            nets = tuple(int(value) for value in match.groups())
        else:
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
    for corner in ("WC", "BC"):
        for check in ("max", "min"):
            if (corner, check) not in slack:
                raise ReportError(f"{path}: no {check} slack for corner {corner}")
    if cells is None:
        raise ReportError(f"{path}: no cell count")
    if nets is None:
        raise ReportError(f"{path}: no net count")
    return slack, paths, cells, nets


def read_drc(path):
    """Count the violations in the router's final violation report"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        if not DRC_LINE.match(line):
            raise ReportError(f"{path}:{number}: unparsed line: {line!r}")
        if line.startswith("violation type:"):
            count += 1
    return count


def read_metric(path, key):
    """Read one figure from a step's metrics"""
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    try:
        metrics = json.loads(path.read_text())
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON: {error}") from error
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="the flow's work folder")
    parser.add_argument("top", help="the block's top module")
    parser.add_argument("--name", default="", help="name printed in the summary")
    parser.add_argument("--seconds", type=int, default=-1, help="run time to print")
    args = parser.parse_args()

    base = Path("asap7") / args.top / "base"
    reports = args.work / "reports" / base
    logs = args.work / "logs" / base
    results = args.work / "results" / base
    name = args.name or args.top

    failures = []

    # Read every report, so that one missing report hides no other figure
    corners = drc = drc_metric = None
    try:
        corners = read_corners(reports / "6_corners.rpt")
    except ReportError as error:
        failures.append(str(error))
    try:
        drc = read_drc(reports / "5_route_drc.rpt")
        drc_metric = read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors")
    except ReportError as error:
        failures.append(str(error))
    if not (results / "6_final.gds").is_file():
        failures.append(f"missing layout {results / '6_final.gds'}")

    if drc is not None:
        print(f"check: {name}: router DRC violations: {drc} in the report, {drc_metric} in the metrics")
        if drc != 0 or drc_metric != 0:
            failures.append(f"{max(drc, drc_metric)} router DRC violations")
    if corners is not None:
        slack, paths, cells, nets = corners
        print(f"check: {name}: {int(cells[0])} cells, {int(cells[1])} macros, "
              f"{cells[2]:.1f} um2, {nets[0]} signal nets, {nets[1]} not routed")
        for corner in ("WC", "BC"):
            for check, kind in (("max", "setup"), ("min", "hold")):
                wns, tns = slack[(corner, check)]
                print(f"check: {name}: {kind} at {corner}: worst {wns:.1f} ps, total {tns:.1f} ps")
        for corner, check, value, start, end in paths:
            kind = "setup" if check == "max" else "hold"
            print(f"check: {name}: failing {kind} at {corner}: {value:.1f} ps from {start} to {end}")
        if nets[1] != 0:
            failures.append(f"{nets[1]} nets not routed")
        for corner in ("WC", "BC"):
            for check, kind in (("max", "setup"), ("min", "hold")):
                if slack[(corner, check)][0] < 0:
                    failures.append(f"negative {kind} slack at {corner}")
    if args.seconds >= 0:
        print(f"check: {name}: run time {args.seconds} s")

    if failures:
        for failure in failures:
            print(f"check: {name}: FAIL: {failure}")
        return 1
    print(f"check: {name}: PASS (every net routed, no DRC violation, "
          "setup and hold met at WC and BC)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
