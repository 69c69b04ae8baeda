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
NETS_LINE = re.compile(r"^nets signal (\d+) unrouted (\d+)$")
ROUTED_LINE = re.compile(r"^routed ([01])$")
STAGES_LINE = re.compile(r"^reset stages (\d+)$")
RESET_LINE = re.compile(r"^reset (\w+) (setup|hold) worst (-?[\d.]+(?:e[-+]?\d+)?)$")
PORT_LINE = re.compile(r"^port (inputs|outputs) (\w+) (setup|hold) worst (-?[\d.]+(?:e[-+]?\d+)?)$")
SIDES = ("inputs", "outputs")
EQ_LINE = re.compile(r"^equivalence exit (\d+)$")
FINAL_LINES = {
    "obstructions": re.compile(r"^obstructions deleted (\d+)$"),
    "drc": re.compile(r"^final drc violations (\d+)$"),
    "wiring": re.compile(r"^final wiring faults (\d+)$"),
    "antennas": re.compile(r"^final antenna violations (\d+)$"),
}
SETUP_LINES = {
    "aim": re.compile(r"^aim ([\d.]+)$"),
    "constraints": re.compile(r"^constraints ([0-9a-f]{64})$"),
    "configuration": re.compile(r"^configuration ([0-9a-f]{64})$"),
    "rtl": re.compile(r"^rtl ([0-9a-f]{64})$"),
    "utilization": re.compile(r"^utilization (\d+)$"),
    "parameters": re.compile(r"^parameters (.+)$"),
}
METRICS = ("finish__design__instance__count__stdcell",
           "finish__design__instance__count__macros",
           "finish__design__instance__area",
           "finish__design__instance__utilization")


class ReportError(Exception):
    pass


def read_lines(path, patterns):
    """Every line must match one pattern, and every pattern one line."""
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    values = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for key, pattern in patterns.items():
            match = pattern.match(line)
            if match:
                if key in values:
                    raise ReportError(f"{path.name}:{number}: second {key} line")
                values[key] = match.group(1)
                break
        else:
            raise ReportError(f"{path.name}:{number}: unparsed line: {line}")
    missing = [key for key in patterns if key not in values]
    if missing:
        raise ReportError(f"{path.name}: no {', '.join(missing)} line")
    return values


def read_corners(path):
    if not path.is_file():
        raise ReportError(f"missing {path.name}")
    slacks = {}
    resets = {}
    ports = {}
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
        match = PORT_LINE.match(line)
        if match:
            side, corner, check, worst = match.groups()
            ports[(side, corner, check)] = float(worst)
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
            for side in SIDES:
                if (side, corner, check) not in ports:
                    raise ReportError(f"{path.name}: no timed path of the {side} for {check} at corner {corner}")
    if stages is None:
        raise ReportError(f"{path.name}: no reset section")
    if nets is None or routed is None:
        raise ReportError(f"{path.name}: no routing section")
    return slacks, resets, ports, nets, routed


def count_drc(path):
    # One entry per violation, each opened by its type. An empty file means none.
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
        setup = read_lines(flow.parent / "setup.txt", SETUP_LINES)
        slacks, resets, ports, (signal_nets, unrouted), routed = read_corners(reports / "corners.rpt")
        router_drc = count_drc(reports / "5_route_drc.rpt")
        route = read_metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
        final = {key: int(value) for key, value in
                 read_lines(reports / "6_final_drc.txt", FINAL_LINES).items()}
        final_listed = count_drc(reports / "6_final_drc.rpt")
        finish = read_metrics(logs / "6_report.json", METRICS)
        eq_status = read_equivalence(Path(args.equivalence))
    except (ReportError, json.JSONDecodeError) as error:
        print(f"FAIL {args.unit}: {error}")
        return 1

    router_count = route["detailedroute__route__drc_errors"]
    if signal_nets == 0:
        faults.append("no signal nets found")
    if unrouted or not routed:
        faults.append(f"{unrouted} unrouted nets")
    if router_drc or router_count:
        faults.append(f"{router_drc} violations in the router's report, {router_count} by its count")
    if final_listed != final["drc"]:
        faults.append(f"the final check counts {final['drc']} violations and lists {final_listed}")
    if final["drc"]:
        faults.append(f"{final['drc']} violations in the final database")
    if final["wiring"]:
        faults.append(f"{final['wiring']} wiring faults in the final database")
    if final["antennas"]:
        faults.append(f"{final['antennas']} antenna violations in the final database")
    for (corner, check), (worst, total) in sorted(slacks.items()):
        if worst < 0 or total < 0:
            faults.append(f"{check} at {corner}: worst {worst:.1f} ps, total {total:.1f} ps")
    for (corner, check), worst in sorted(resets.items()):
        if worst < 0:
            faults.append(f"reset {check} at {corner}: worst {worst:.1f} ps")
    for (side, corner, check), worst in sorted(ports.items()):
        if worst < 0:
            faults.append(f"{side} {check} at {corner}: worst {worst:.1f} ps")
    if eq_status != 0:
        faults.append(f"equivalence exit {eq_status}")

    summary = {
        "unit": args.unit,
        "cells": finish["finish__design__instance__count__stdcell"],
        "macros": finish["finish__design__instance__count__macros"],
        "area": finish["finish__design__instance__area"],
        "utilization_set": int(setup["utilization"]),
        "utilization": 100.0 * finish["finish__design__instance__utilization"],
        "slack": {f"{check} {corner}": slacks[(corner, check)][0]
                  for corner in CORNERS for check in CHECKS},
        "reset": {f"{check} {corner}": worst for (corner, check), worst in resets.items()},
        "ports": {f"{side} {check} {corner}": worst for (side, corner, check), worst in ports.items()},
        "router_violations": max(router_drc, router_count),
        "final_drc": final["drc"],
        "final_wiring": final["wiring"],
        "final_antennas": final["antennas"],
        "unrouted": unrouted,
        "equivalence": eq_status,
        "aim": setup["aim"],
        "constraints": setup["constraints"],
        "configuration": setup["configuration"],
        "rtl": setup["rtl"],
        "parameters": setup["parameters"],
        "faults": faults,
    }
    line = (f"{args.unit}: {summary['cells']} cells, {summary['macros']} macros, "
            f"area {summary['area']:.0f} um2, utilization {summary['utilization']:.1f}% "
            f"(set {summary['utilization_set']}%), "
            + ", ".join(f"{name} {value:.1f} ps" for name, value in summary["slack"].items())
            + (", reset " + ", ".join(f"{name} {value:.1f} ps" for name, value in summary["reset"].items())
               if resets else ", no reset stage")
            + ", ports " + ", ".join(f"{name} {value:.1f} ps" for name, value in summary["ports"].items())
            + f", router DRC {summary['router_violations']}, final DRC {final['drc']}, "
            f"wiring {final['wiring']}, antennas {final['antennas']}, unrouted {unrouted}, "
            f"equivalence exit {eq_status}, aim {setup['aim']}, constraints {setup['constraints'][:12]}")
    summary_path = Path(args.summary)
    summary_path.write_text(line + "\n")
    summary_path.with_suffix(".json").write_text(json.dumps(summary, indent=1) + "\n")
    print(line)
    for fault in faults:
        print(f"FAIL {args.unit}: {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
