#!/usr/bin/env python3

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK_LINE = re.compile(r"^slack (\w+) (setup|hold) worst (-?[\d.]+(?:e[-+]?\d+)?) "
                        r"total (-?[\d.]+(?:e[-+]?\d+)?)$")
STAGES_LINE = re.compile(r"^reset stages (\d+)$")
RESET_LINE = re.compile(r"^reset (\w+) (setup|hold) worst (-?[\d.]+(?:e[-+]?\d+)?)$")
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
ROUTED_LINE = re.compile(r"^routed ([01])$")
EQ_LINE = re.compile(r"^equivalence exit (\d+)$")


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    slacks = {}
    resets = {}
    stages = None
    nets = None
    routed = None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        match = SLACK_LINE.match(line)
        if match:
            corner, check, worst, total = match.groups()
            slacks[(corner, check)] = (float(worst), float(total))
            continue
        match = STAGES_LINE.match(line)
        if match:
            stages = int(match.group(1))
            continue
        match = RESET_LINE.match(line)
        if match:
            corner, check, worst = match.groups()
            resets[(corner, check)] = float(worst)
            continue
        match = NETS_LINE.match(line)
        if match:
            nets = (int(match.group(1)), int(match.group(2)))
            continue
        match = ROUTED_LINE.match(line)
        if match:
            routed = match.group(1) == "1"
            continue
        raise ReportError(f"{path.name}:{number}: unparsed line: {line}")
    for corner in CORNERS:
        for check in CHECKS:
            if (corner, check) not in slacks:
                raise ReportError(f"{path.name}: no {check} slack at corner {corner}")
            if stages and (corner, check) not in resets:
                raise ReportError(f"{path.name}: no timed reset path for {check} at corner {corner}")
    if stages is None:
        raise ReportError(f"{path.name}: no reset section")
    if nets is None or routed is None:
        raise ReportError(f"{path.name}: no routing section")
    return slacks, resets, nets, routed


def count_drc(path):
    # The router writes one entry per violation, each opened by its type
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    count = 0
    for line in path.read_text().splitlines():
        if line.startswith("violation type:"):
            count += 1
    return count


def read_metrics(path, keys):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    metrics = json.loads(path.read_text())
    values = {}
    for key in keys:
        if key not in metrics:
            raise ReportError(f"{path.name}: no metric {key}")
        values[key] = metrics[key]
    return values


def read_equivalence(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    match = EQ_LINE.match(path.read_text().strip())
    if not match:
        raise ReportError(f"{path.name}: unparsed")
    return int(match.group(1))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--flow", required=True, help="the flow's work folder of the unit")
    parser.add_argument("--equivalence", required=True, help="status file of the equivalence check")
    parser.add_argument("--summary", required=True)
    args = parser.parse_args()

    flow = Path(args.flow)
    reports = flow / "reports" / "asap7" / args.unit / "base"
    logs = flow / "logs" / "asap7" / args.unit / "base"
    faults = []
    try:
        slacks, resets, (signal_nets, unrouted), routed = read_corners(reports / "corners.rpt")
        drc = count_drc(reports / "5_route_drc.rpt")
        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        finish = read_metrics(logs / "6_report.json",
                              ["finish__design__instance__count__stdcell",
                               "finish__design__instance__count__macros",
                               "finish__design__instance__area"])
        eq_status = read_equivalence(Path(args.equivalence))
    except (ReportError, json.JSONDecodeError) as error:
        print(f"FAIL {args.unit}: {error}")
        return 1

    if signal_nets == 0:
        faults.append("no signal nets found")
    if unrouted or not routed:
        faults.append(f"{unrouted} unrouted nets")
    if drc or route["detailedroute__route__drc_errors"]:
        faults.append(f"{drc} DRC violations in the report, "
                      f"{route['detailedroute__route__drc_errors']} by the router's count")
    for (corner, check), (worst, total) in sorted(slacks.items()):
        if worst < 0 or total < 0:
            faults.append(f"{check} at {corner}: worst {worst:.1f} ps, total {total:.1f} ps")
    for (corner, check), worst in sorted(resets.items()):
        if worst < 0:
            faults.append(f"reset {check} at {corner}: worst {worst:.1f} ps")
    if eq_status != 0:
        faults.append(f"equivalence exit {eq_status}")

    line = (f"{args.unit}: {finish['finish__design__instance__count__stdcell']} cells, "
            f"{finish['finish__design__instance__count__macros']} macros, "
            f"area {finish['finish__design__instance__area']:.0f} um2, "
            + ", ".join(f"{check} {corner} {slacks[(corner, check)][0]:.1f} ps"
                        for corner in CORNERS for check in CHECKS)
            + (", reset " + ", ".join(f"{check} {corner} {resets[(corner, check)]:.1f} ps"
                                      for corner in CORNERS for check in CHECKS) if resets else ", no reset stage")
            + f", DRC {drc}, unrouted {unrouted}, equivalence exit {eq_status}")
    Path(args.summary).write_text(line + "\n")
    print(line)
    for fault in faults:
        print(f"FAIL {args.unit}: {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
