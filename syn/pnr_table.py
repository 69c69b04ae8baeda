#!/usr/bin/env python3

import argparse
import json
import sys
from pathlib import Path

from rtl_digest import digest

# Every unit must come from the same aim, constraints and configuration
SHARED = ("aim", "constraints", "configuration")

COLUMNS = ("Unit (top)", "Cells, macros", "Area (um2)", "Utilization set / final (%)",
           "Setup WC / BC (ps)", "Hold WC / BC (ps)", "Port hold in / out, WC / BC (ps)",
           "Reset setup / hold WC (ps)", "Router violations",
           "Final DRC, opens, antennas", "Equivalence", "Make target")


def number(value, places=0):
    return f"{value:,.{places}f}"


def row(label, summary):
    slack = summary["slack"]
    reset = summary["reset"]
    ports = summary["ports"]
    macros = number(summary["macros"]) if summary["macros"] else "none"
    return (label,
            f"{number(summary['cells'])}, {macros}",
            number(summary["area"]),
            f"{summary['utilization_set']} / {summary['utilization']:.1f}",
            f"{number(slack['setup WC'], 1)} / {number(slack['setup BC'], 1)}",
            f"{number(slack['hold WC'], 1)} / {number(slack['hold BC'], 1)}",
            (f"{number(ports['inputs hold WC'], 1)} / {number(ports['outputs hold WC'], 1)}, "
             f"{number(ports['inputs hold BC'], 1)} / {number(ports['outputs hold BC'], 1)}"),
            (f"{number(reset['setup WC'], 1)} / {number(reset['hold WC'], 1)}" if reset else "no reset stage"),
            str(summary["router_violations"]),
            f"{summary['final_drc']}, {summary['final_wiring']}, {summary['final_antennas']}",
            "pass" if summary["equivalence"] == 0 else f"exit {summary['equivalence']}",
            f"``make build/pnr/{summary['unit']}.ok``")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", action="append", default=[], metavar="NAME=TOP=LABEL",
                        help="a unit, its top module and its name in the table")
    parser.add_argument("--filelist", required=True, help="RTL file list of the units")
    parser.add_argument("--build", required=True, help="folder of the unit layouts")
    parser.add_argument("--out", required=True, help="file the list-table is written to")
    parser.add_argument("--markdown", help="file the same table is written to in Markdown")
    args = parser.parse_args()

    faults = []
    rows = []
    shared = {}
    for entry in args.unit:
        name, top, label = entry.split("=", 2)
        path = Path(args.build) / name / "summary.json"
        if not path.is_file():
            faults.append(f"{name}: no summary, the unit has not passed its report check")
            continue
        summary = json.loads(path.read_text())
        for fault in summary["faults"]:
            faults.append(f"{name}: {fault}")
        if summary["rtl"] != digest(args.filelist, top):
            faults.append(f"{name}: laid out from RTL that has changed since")
        for key in SHARED:
            shared.setdefault(key, {}).setdefault(summary[key], []).append(name)
        rows.append(row(label, summary))
    for key, values in shared.items():
        if len(values) > 1:
            groups = "; ".join(f"{', '.join(units)} {value[:12]}" for value, units in values.items())
            faults.append(f"the units differ in {key}: {groups}")

    lines = [".. list-table::", "   :header-rows: 1", ""]
    for cells in [COLUMNS] + rows:
        lines.append(f"   * - {cells[0]}")
        lines.extend(f"     - {cell}" for cell in cells[1:])
    Path(args.out).write_text("\n".join(lines) + "\n")
    if args.markdown:
        lines = []
        for cells in [COLUMNS, ("---",) * len(COLUMNS)] + rows:
            lines.append("| " + " | ".join(cell.replace("``", "`") for cell in cells) + " |")
        Path(args.markdown).write_text("\n".join(lines) + "\n")
    print(f"table of {len(rows)} units in {args.out}")
    for fault in faults:
        print(f"FAIL {fault}")
    return 1 if faults else 0


if __name__ == "__main__":
    sys.exit(main())
