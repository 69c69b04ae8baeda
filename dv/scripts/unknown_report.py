#!/usr/bin/env python3

import argparse
import collections
import re
import sys

# Late signals are those with an unknown or floating bit at the falling edge
# of a cycle after a one-cycle pulse and known in the same cycle after a pulse
# of the minimum width. Cycle 1 is the first cycle with rst_n high, as in the
# interface note.


def parse(path):
    names = collections.defaultdict(list)    # id -> [(kind, hierarchical name)]
    changes = collections.defaultdict(list)  # id -> [(time, value)]
    scope = []
    time = 0
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var":
                if words[1] in ("reg", "wire", "integer"):
                    names[words[3]].append((words[1], ".".join(scope + [words[4]])))
            elif words[0] == "$enddefinitions":
                break
        for line in vcd:
            words = line.split()
            if not words:
                continue
            token = words[0]
            if token[0] == "#":
                time = int(token[1:])
            elif token == "$dumpoff":
                break
            elif token[0] in "bBrR" and len(words) > 1:
                if words[1] in names:
                    changes[words[1]].append((time, token[1:]))
            elif token[0] in "01xXzZ" and token[1:] in names:
                changes[token[1:]].append((time, token[0]))
    if not changes:
        sys.exit(f"FAIL unknown report: no values in {path}")
    return names, changes, time


def value_at(history, when):
    value = None
    for time, text in history:
        if time > when:
            break
        value = text
    return value


# Registers and wires of the design unknown at each cycle
def unknown_by_cycle(path, top, cycles):
    names, changes, end_time = parse(path)
    by_name = {name: ident for ident, entries in names.items() for _, name in entries}
    clock = by_name.get(top + ".clk")
    reset = by_name.get(top + ".rst_n")
    if clock is None or reset is None:
        sys.exit(f"FAIL unknown report: {top}.clk or {top}.rst_n not in {path}")

    rise = next((t for t, v in changes[reset] if v == "1"), None)
    edges = [t for t, v in changes[clock] if v == "1"]
    if rise is None or len(edges) < 3:
        sys.exit(f"FAIL unknown report: no rise of rst_n or no clock in {path}")
    period = edges[-1] - edges[-2]
    last_edge = max(t for t in edges if t <= rise)

    result = {}
    for cycle in cycles:
        when = last_edge + (cycle - 1) * period + period // 2
        if when > end_time:
            sys.exit(f"FAIL unknown report: cycle {cycle} lies past the end of {path}")
        registers, wires = set(), set()
        for ident, entries in names.items():
            value = value_at(changes[ident], when)
            if value is not None and not any(bit in "xXzZ" for bit in value):
                continue
            for kind, name in entries:
                if name.startswith(top + "."):
                    (registers if kind == "reg" else wires).add(name[len(top) + 1:])
        result[cycle] = (registers, wires)
    return result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("short", help="dump after the one-cycle pulse")
    parser.add_argument("reference", help="dump after the pulse of the minimum width")
    parser.add_argument("--top", default="tb_gls_reset.u_dut")
    parser.add_argument("--first", type=int, default=3, help="first cycle after the units' reset edge")
    parser.add_argument("--last", type=int, default=60, help="last cycle of the dumps")
    parser.add_argument("--settle", type=int, default=20, help="cycle from which no late signal may remain")
    parser.add_argument("--list", default="3,5", help="cycles whose late registers are listed by name")
    args = parser.parse_args()

    cycles = list(range(args.first, args.last + 1))
    short = unknown_by_cycle(args.short, args.top, cycles)
    reference = unknown_by_cycle(args.reference, args.top, cycles)

    print(f"Unknown signals of {args.top}, one-cycle pulse against the minimum one")
    print(f"{'cycle':>6} {'regs':>7} {'ref regs':>9} {'late regs':>10} {'late wires':>11} {'late total':>11}")
    late = {}
    spans = {}
    for cycle in cycles:
        registers, wires = short[cycle]
        ref_registers, ref_wires = reference[cycle]
        late_registers = sorted(registers - ref_registers)
        late_wires = sorted(wires - ref_wires)
        late[cycle] = late_registers
        for name in late_registers:
            spans.setdefault(name, [cycle, cycle])[1] = cycle
        if cycle <= args.settle or late_registers or late_wires:
            print(f"{cycle:>6} {len(registers):>7} {len(ref_registers):>9} {len(late_registers):>10} "
                  f"{len(late_wires):>11} {len(late_registers) + len(late_wires):>11}")

    for cycle in (int(c) for c in args.list.split(",")):
        print(f"\nLate registers in cycle {cycle}:")
        for name in late.get(cycle, []):
            print(f"  {name}")

    # one line per register, indices of arrays and generate loops folded
    groups = {}
    for name, (first, last) in spans.items():
        group = re.sub(r"\[\d+\]", "[*]", name)
        entry = groups.setdefault(group, [first, last, 0])
        entry[0] = min(entry[0], first)
        entry[1] = max(entry[1], last)
        entry[2] += 1
    print("\nLate registers by name, first and last late cycle, instances:")
    for group in sorted(groups):
        first, last, count = groups[group]
        print(f"  {first:>3} {last:>3} {count:>4}  {group}")

    remaining = [cycle for cycle in cycles if cycle >= args.settle
                 and (late[cycle] or short[cycle][1] - reference[cycle][1])]
    if remaining:
        print(f"FAIL unknown report: late signals remain in cycle {remaining[0]}, at or after cycle {args.settle}")
        sys.exit(1)
    print(f"PASS unknown report: {len(spans)} registers late from cycle {args.first}, none from cycle "
          f"{args.settle} to {args.last}")


if __name__ == "__main__":
    main()
