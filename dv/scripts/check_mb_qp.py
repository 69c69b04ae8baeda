#!/usr/bin/env python3

import argparse
import pathlib
import re
import subprocess
import sys

from check_headers import nal_units, parse_slice, parse_sps, rbsp, read_lines

ROW = re.compile(r"^\[h264 @ 0x[0-9a-f]+\]\s+(\d+) (.*)$")
FRAME = re.compile(r"^\[h264 @ 0x[0-9a-f]+\] New frame, type: (.)$")


# The decoder's debug print gives each macroblock as its QP in two columns and
# three type columns, P in the first of them for I_PCM.
def decoded_tables(path, width_mbs, height_mbs):
    command = ["ffmpeg", "-hide_banner", "-nostdin", "-loglevel", "debug", "-threads", "1",
               "-debug", "qp+mb_type", "-i", str(path), "-f", "null", "-"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise ValueError(f"ffmpeg exit {result.returncode} on {path}")
    tables = []
    current = None
    for line in result.stderr.splitlines():
        if FRAME.match(line):
            current = []
            tables.append(current)
            continue
        match = ROW.match(line)
        if current is None or not match or len(current) >= height_mbs:
            continue
        cells = match.group(2)
        if len(cells.rstrip()) < 5 * width_mbs - 2:
            continue
        row = []
        for x in range(width_mbs):
            cell = cells[5 * x:5 * x + 5]
            row.append((int(cell[0:2]), cell[2]))
        current.append(row)
    return [table for table in tables if len(table) == height_mbs]


def slice_starts(data, state):
    starts = {}
    for unit in nal_units(data):
        kind = unit[0] & 31
        if kind == 7:
            state["sps"] = parse_sps(rbsp(unit))
        elif kind in (1, 5):
            if "sps" not in state:
                raise ValueError("slice before any SPS")
            header = parse_slice(rbsp(unit), kind == 5, state["sps"])
            starts[header["first_mb"]] = header["qp"]
    return starts


def check_frame(where, table, starts, cfg, avg_qp, dqp_max, stats):
    (_, _, _, _, _, _, cbr, qp, qp_min, qp_max, i_offset, _, _, _, _, idr, p_frame, mb_rc) = cfg
    intra = idr or not p_frame
    if cbr:
        low, high = qp_min, qp_max
    else:
        low = high = min(max(qp + (i_offset if intra else 0), 0), 51)
    failures = []
    if 0 not in starts:
        return [f"{where}: no slice starts at MB 0"]
    for first, slice_qp in sorted(starts.items()):
        if not low <= slice_qp <= high:
            failures.append(f"{where}: slice at MB {first} QP {slice_qp} outside {low}..{high}")
    width = len(table[0])
    total = 0
    previous = None
    for index in range(width * len(table)):
        value, kind = table[index // width][index % width]
        predictor = starts[index] if index in starts else previous
        # I_PCM carries no mb_qp_delta, so its QP is the predictor
        if kind == "P":
            value = predictor
            stats["pcm"] += 1
        step = value - predictor
        if not low <= value <= high:
            failures.append(f"{where}: MB {index} QP {value} outside {low}..{high}")
        if mb_rc and abs(step) > dqp_max:
            failures.append(f"{where}: MB {index} QP {value} is {step} from its predictor "
                            f"{predictor}, DQP_MAX {dqp_max}")
        if not mb_rc and step != 0:
            failures.append(f"{where}: MB {index} QP {value} differs from its predictor "
                            f"{predictor} without macroblock rate control")
        if value != starts[max(first for first in starts if first <= index)]:
            stats["moved"] += 1
        stats["largest_step"] = max(stats["largest_step"], abs(step))
        stats["low"] = min(stats["low"], value)
        stats["high"] = max(stats["high"], value)
        stats["mbs"] += 1
        total += value
        previous = value
    if total // (width * len(table)) != avg_qp:
        failures.append(f"{where}: AVG_QP {avg_qp} in the record, the decoded MB QPs give "
                        f"{total // (width * len(table))}")
    return failures


def main():
    parser = argparse.ArgumentParser(
        description="Decodes every DONE frame of the streams a test lists in mb_qp.txt and "
                    "holds each macroblock QP to the job's QP range and DQP_MAX.")
    parser.add_argument("outdir", type=pathlib.Path)
    args = parser.parse_args()

    limits_path = args.outdir / "mb_qp.txt"
    frames_path = args.outdir / "frames.txt"
    configs_path = args.outdir / "configs.txt"
    for path in (limits_path, frames_path, configs_path):
        if not path.exists():
            print(f"FAIL: {path} missing")
            return 1
    limits = read_lines(limits_path, 3)
    frames = read_lines(frames_path, 12)
    configs = read_lines(configs_path, 18)
    failures = []
    checked = 0
    for stream, ((_, dqp_max, must_move),) in sorted(limits.items()):
        rows = frames.get(stream, [])
        if not rows or len(configs.get(stream, [])) != len(rows):
            failures.append(f"stream {stream}: {len(rows)} DONE frames and "
                            f"{len(configs.get(stream, []))} configuration lines")
            continue
        width_mbs = (rows[0][3] + 15) // 16
        height_mbs = (rows[0][4] + 15) // 16
        if any((row[3] + 15) // 16 != width_mbs or (row[4] + 15) // 16 != height_mbs for row in rows):
            failures.append(f"stream {stream}: the frame size changes, which this check does not follow")
            continue
        path = args.outdir / f"stream{stream}.264"
        data = path.read_bytes()
        try:
            tables = decoded_tables(path, width_mbs, height_mbs)
        except ValueError as error:
            failures.append(f"stream {stream}: {error}")
            continue
        # the decoder's stream probe prints the first frames once more ahead of the decode
        if len(tables) < len(rows):
            failures.append(f"stream {stream}: {len(tables)} decoded QP tables for {len(rows)} frames")
            continue
        tables = tables[len(tables) - len(rows):]
        stats = {"pcm": 0, "moved": 0, "largest_step": 0, "low": 99, "high": -1, "mbs": 0}
        offset = 0
        state = {}
        for index, (row, cfg) in enumerate(zip(rows, configs[stream])):
            where = f"stream {stream} frame {index} tag {row[1]}"
            size = row[7]
            try:
                starts = slice_starts(data[offset:offset + size], state)
                failures += check_frame(where, tables[index], starts, cfg, row[8], dqp_max, stats)
            except (ValueError, IndexError) as error:
                failures.append(f"{where}: cannot parse: {error}")
            offset += size
            checked += 1
        print(f"stream {stream}: {len(rows)} frames, {stats['mbs']} MBs, QP {stats['low']}..{stats['high']}, "
              f"{stats['moved']} MBs off their slice QP, largest step {stats['largest_step']} "
              f"(DQP_MAX {dqp_max}), {stats['pcm']} I_PCM")
        if must_move and stats["moved"] == 0:
            failures.append(f"stream {stream}: no macroblock QP moved off its slice QP")
    for line in failures:
        print(f"FAIL: {line}")
    print(f"macroblock QP check: {checked} frames, {len(failures)} faults")
    return 1 if failures or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
