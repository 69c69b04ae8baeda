#!/usr/bin/env python3

import argparse
import pathlib
import sys


class Bits:
    def __init__(self, payload):
        self.data = payload
        self.position = 0

    def u(self, count):
        value = 0
        for _ in range(count):
            byte = self.data[self.position >> 3]
            value = (value << 1) | ((byte >> (7 - (self.position & 7))) & 1)
            self.position += 1
        return value

    def ue(self):
        zeros = 0
        while self.u(1) == 0:
            zeros += 1
            if zeros > 31:
                raise ValueError("Exp-Golomb code longer than 32 bits")
        return (1 << zeros) - 1 + self.u(zeros)

    def se(self):
        value = self.ue()
        return (value + 1) // 2 if value & 1 else -(value // 2)


def nal_units(data):
    starts = []
    index = data.find(b"\x00\x00\x01")
    while index >= 0:
        starts.append(index + 3)
        index = data.find(b"\x00\x00\x01", index + 3)
    units = []
    for number, start in enumerate(starts):
        end = starts[number + 1] - 3 if number + 1 < len(starts) else len(data)
        while number + 1 < len(starts) and end > start and data[end - 1] == 0:
            end -= 1
        units.append(data[start:end])
    return units


# Payload without the header byte and without emulation prevention bytes.
def rbsp(unit):
    out = bytearray()
    zeros = 0
    for byte in unit[1:]:
        if zeros >= 2 and byte == 3:
            zeros = 0
            continue
        out.append(byte)
        zeros = zeros + 1 if byte == 0 else 0
    return bytes(out)


def parse_sps(payload):
    bits = Bits(payload)
    sps = {"profile": bits.u(8), "constraints": bits.u(8), "level": bits.u(8), "id": bits.ue(),
           "log2_max_frame_num_minus4": bits.ue(), "poc_type": bits.ue()}
    if sps["poc_type"] != 2:
        raise ValueError(f"pic_order_cnt_type {sps['poc_type']}, expected 2")
    sps["ref_frames"] = bits.ue()
    sps["gaps"] = bits.u(1)
    sps["width_mbs"] = bits.ue() + 1
    sps["height_mbs"] = bits.ue() + 1
    sps["frame_mbs_only"] = bits.u(1)
    sps["direct_8x8"] = bits.u(1)
    crop = bits.u(1)
    sps["crop"] = (bits.ue(), bits.ue(), bits.ue(), bits.ue()) if crop else (0, 0, 0, 0)
    sps["vui"] = bits.u(1)
    return sps


def parse_pps(payload):
    bits = Bits(payload)
    pps = {"id": bits.ue(), "sps_id": bits.ue(), "cabac": bits.u(1), "bottom_field": bits.u(1),
           "slice_groups": bits.ue() + 1, "ref_l0": bits.ue(), "ref_l1": bits.ue(),
           "weighted": bits.u(1), "bipred": bits.u(2), "init_qp": 26 + bits.se(),
           "init_qs": 26 + bits.se(), "cqp_offset": bits.se(), "dbf_control": bits.u(1),
           "constrained_intra": bits.u(1), "redundant": bits.u(1)}
    return pps


def parse_slice(payload, idr, sps):
    bits = Bits(payload)
    header = {"first_mb": bits.ue(), "type": bits.ue(), "pps_id": bits.ue()}
    header["frame_num"] = bits.u(sps["log2_max_frame_num_minus4"] + 4)
    header["idr_pic_id"] = bits.ue() if idr else None
    if header["type"] % 5 == 0:
        if bits.u(1):
            raise ValueError("num_ref_idx_active_override_flag set")
        if bits.u(1):
            raise ValueError("ref_pic_list_modification_flag_l0 set")
    if idr:
        header["marking"] = (bits.u(1), bits.u(1))
    elif bits.u(1):
        raise ValueError("adaptive_ref_pic_marking_mode_flag set")
    header["qp"] = 26 + bits.se()
    idc = bits.ue()
    header["dbf"] = (idc, bits.se(), bits.se()) if idc != 1 else (idc, 0, 0)
    return header


def read_lines(path, count):
    rows = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != count:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        values = list(map(int, fields))
        rows.setdefault(values[0], []).append(values)
    return rows


def check_frame(stream, index, tag, data, cfg, state):
    (_, _, width, height, level, cqp, cbr, qp, qp_min, qp_max, i_offset, dbf_idc, alpha, beta,
     avg_qp, idr, p_frame, mb_rc) = cfg
    where = f"stream {stream} frame {index} (tag {tag})"
    failures = []
    slices = []
    for unit in nal_units(data):
        kind = unit[0] & 0x1F
        payload = rbsp(unit)
        if kind == 7:
            state["sps"] = parse_sps(payload)
            if not idr:
                failures.append(f"{where}: SPS in a frame that is not an IDR")
        elif kind == 8:
            state["pps"] = parse_pps(payload)
        elif kind in (1, 5):
            if (kind == 5) != bool(idr):
                failures.append(f"{where}: slice NAL type {kind} in a frame recorded "
                                f"{'IDR' if idr else 'non-IDR'}")
            if "sps" not in state or "pps" not in state:
                return failures + [f"{where}: slice before any SPS and PPS"]
            slices.append(parse_slice(payload, kind == 5, state["sps"]))
        else:
            failures.append(f"{where}: NAL unit type {kind}")
    if not slices:
        return failures + [f"{where}: no slice"]

    # sequence and picture parameters in force for this frame
    sps, pps = state["sps"], state["pps"]
    wmb, hmb = (width + 15) // 16, (height + 15) // 16
    crop = (0, (16 * wmb - width) // 2, 0, (16 * hmb - height) // 2)
    expected_sps = {"profile": 66, "level": level, "log2_max_frame_num_minus4": 12,
                    "ref_frames": 1, "gaps": 0, "width_mbs": wmb, "height_mbs": hmb,
                    "frame_mbs_only": 1, "direct_8x8": 1, "crop": crop, "vui": 0}
    for name, value in expected_sps.items():
        if sps[name] != value:
            failures.append(f"{where}: SPS {name} {sps[name]}, the job's generation gives {value}")
    if sps["constraints"] & 0xC0 != 0xC0:
        failures.append(f"{where}: SPS constraint flags {sps['constraints']:02x}")
    expected_pps = {"cabac": 0, "slice_groups": 1, "init_qp": 26, "cqp_offset": cqp,
                    "dbf_control": 1, "constrained_intra": 0, "redundant": 0}
    for name, value in expected_pps.items():
        if pps[name] != value:
            failures.append(f"{where}: PPS {name} {pps[name]}, the job's generation gives {value}")

    # slices: one set of values for the whole frame
    intra = not p_frame
    if cbr:
        low, high = qp_min, qp_max
    else:
        low = high = min(max(qp + (i_offset if intra else 0), 0), 51)
    frame_num = 0 if idr else (state.get("frame_num", -1) + 1) % 65536
    if slices[0]["first_mb"] != 0:
        failures.append(f"{where}: first slice starts at MB {slices[0]['first_mb']}")
    for number, header in enumerate(slices):
        if number > 0 and header["first_mb"] <= slices[number - 1]["first_mb"]:
            failures.append(f"{where}: slice {number} starts at MB {header['first_mb']}")
        if header["first_mb"] >= wmb * hmb:
            failures.append(f"{where}: slice {number} starts past the picture")
        if header["type"] != (5 if p_frame else 7):
            failures.append(f"{where}: slice {number} type {header['type']}")
        if header["frame_num"] != frame_num:
            failures.append(f"{where}: slice {number} frame_num {header['frame_num']}, "
                            f"expected {frame_num}")
        # With macroblock rate control the slice QP is the frame QP and the MBs move around it
        if not mb_rc and header["qp"] != avg_qp:
            failures.append(f"{where}: slice {number} QP {header['qp']}, the record's AVG_QP "
                            f"is {avg_qp}")
        if not low <= header["qp"] <= high:
            failures.append(f"{where}: slice {number} QP {header['qp']} outside {low}..{high} "
                            f"of the job's generation")
        if header["dbf"] != (dbf_idc, alpha if dbf_idc != 1 else 0, beta if dbf_idc != 1 else 0):
            failures.append(f"{where}: slice {number} deblocking {header['dbf']}, the job's "
                            f"generation gives {(dbf_idc, alpha, beta)}")
        for name in ("type", "frame_num", "idr_pic_id", "qp", "dbf"):
            if header[name] != slices[0][name]:
                failures.append(f"{where}: slice {number} {name} {header[name]} differs from "
                                f"slice 0 ({slices[0][name]})")
    if mb_rc and not low <= avg_qp <= high:
        failures.append(f"{where}: AVG_QP {avg_qp} outside {low}..{high} of the job's generation")
    # A block reset starts idr_pic_id again at 0, which the frame list does not show, so 0 is
    # always accepted
    if idr:
        following = (state["idr_pic_id"] + 1) % 65536 if "idr_pic_id" in state else 0
        if slices[0]["idr_pic_id"] not in (0, following):
            failures.append(f"{where}: idr_pic_id {slices[0]['idr_pic_id']}, expected 0 or "
                            f"{following}")
        state["idr_pic_id"] = slices[0]["idr_pic_id"]
    state["frame_num"] = slices[0]["frame_num"]
    return failures


def main():
    parser = argparse.ArgumentParser(
        description="Parses the parameter sets and slice headers of every DONE frame of a "
                    "top-level run and compares them with the configuration of its job.")
    parser.add_argument("outdir", type=pathlib.Path)
    args = parser.parse_args()

    frames_path = args.outdir / "frames.txt"
    configs_path = args.outdir / "configs.txt"
    if not frames_path.exists() or not configs_path.exists():
        print(f"FAIL: {frames_path} or {configs_path} missing")
        return 1
    frames = read_lines(frames_path, 12)
    configs = read_lines(configs_path, 18)
    failures = []
    checked = 0
    for stream, rows in sorted(frames.items()):
        if len(configs.get(stream, [])) != len(rows):
            failures.append(f"stream {stream}: {len(rows)} DONE frames, "
                            f"{len(configs.get(stream, []))} configuration lines")
            continue
        data = (args.outdir / f"stream{stream}.264").read_bytes()
        offset = 0
        state = {}
        for index, (row, cfg) in enumerate(zip(rows, configs[stream])):
            size = row[7]
            if cfg[1] != row[1]:
                failures.append(f"stream {stream} frame {index}: tag {row[1]} has the "
                                f"configuration line of tag {cfg[1]}")
                break
            try:
                failures += check_frame(stream, index, row[1], data[offset:offset + size], cfg,
                                        state)
            except (ValueError, IndexError) as error:
                failures.append(f"stream {stream} frame {index}: cannot parse: {error}")
            offset += size
            checked += 1
    for line in failures:
        print(f"FAIL: {line}")
    print(f"header check: {checked} frames, {len(failures)} faults")
    return 1 if failures or checked == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
