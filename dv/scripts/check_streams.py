#!/usr/bin/env python3

import argparse
import pathlib
import subprocess
import sys

import numpy as np


def read_manifest(path):
    frames = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        fields = line.split()
        if len(fields) != 12:
            raise ValueError(f"{path}:{number}: cannot parse '{line}'")
        (stream, tag, frame, width, height, idr, p_frame, size, qp, gen, oversize,
         slice_max) = map(int, fields)
        frames.setdefault(stream, []).append(
            {"tag": tag, "frame": frame, "width": width, "height": height, "idr": idr,
             "bytes": size, "qp": qp, "oversize": oversize, "slice_max": slice_max})
    return frames


def probe_profiles(path):
    result = subprocess.run(["ffprobe", "-v", "error", "-select_streams", "v:0", "-show_entries",
                             "stream=codec_name,profile", "-of", "default=noprint_wrappers=1",
                             str(path)], capture_output=True, text=True, check=True)
    values = dict(line.split("=", 1) for line in result.stdout.splitlines() if "=" in line)
    return values.get("codec_name"), values.get("profile")


def decode(path):
    # -noautoscale keeps each frame at its own size across a resize
    result = subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-i", str(path),
                             "-noautoscale", "-f", "rawvideo", "-pix_fmt", "yuv420p", "-"],
                            capture_output=True, check=False)
    if result.returncode != 0:
        raise RuntimeError(f"ffmpeg failed on {path}: {result.stderr.decode(errors='replace')}")
    return result.stdout, result.stderr.decode(errors="replace")


# NAL units of an Annex B frame as (type, size from the header byte on).
def nal_units(data):
    starts = []
    index = data.find(b"\x00\x00\x01")
    while index >= 0:
        starts.append(index + 3)
        index = data.find(b"\x00\x00\x01", index + 3)
    units = []
    for number, start in enumerate(starts):
        end = starts[number + 1] - 3 if number + 1 < len(starts) else len(data)
        # the zero byte in front of a four-byte start code is not part of the unit
        while number + 1 < len(starts) and end > start and data[end - 1] == 0:
            end -= 1
        units.append((data[start] & 0x1F, end - start))
    return units


def check_slices(stream, index, info, data):
    failures = []
    units = nal_units(data)
    slices = [size for kind, size in units if kind in (1, 5)]
    if not slices:
        return [f"stream {stream} frame {index}: no slice NAL unit"]
    if info["slice_max"] > 0:
        oversize = sum(1 for size in slices if size > info["slice_max"])
        print(f"stream {stream} frame {index}: {len(slices)} slices, largest {max(slices)} bytes, "
              f"limit {info['slice_max']}, {oversize} over")
        if oversize != info["oversize"]:
            failures.append(f"stream {stream} frame {index}: {oversize} slices over "
                            f"{info['slice_max']} bytes, the record reports {info['oversize']}")
    elif len(slices) != 1:
        failures.append(f"stream {stream} frame {index}: {len(slices)} slices without a limit")
    return failures


def planes(data, offset, width, height):
    luma = width * height
    chroma = (width // 2) * (height // 2)
    y = np.frombuffer(data, np.uint8, luma, offset).reshape(height, width)
    u = np.frombuffer(data, np.uint8, chroma, offset + luma).reshape(height // 2, width // 2)
    v = np.frombuffer(data, np.uint8, chroma, offset + luma + chroma).reshape(height // 2,
                                                                               width // 2)
    return (y, u, v), luma + 2 * chroma


def source_planes(clip, frame, width, height):
    data = clip["data"]
    cw, ch = clip["width"], clip["height"]
    size = cw * ch * 3 // 2
    base = (frame % clip["frames"]) * size
    y = np.frombuffer(data, np.uint8, cw * ch, base).reshape(ch, cw)[:height, :width]
    uv = np.frombuffer(data, np.uint8, cw * ch // 2, base + cw * ch).reshape(ch // 2, cw)
    uv = uv[:height // 2, :width]
    return y, uv[:, 0::2], uv[:, 1::2]


def psnr(a, b):
    error = np.mean((a.astype(np.int64) - b.astype(np.int64)) ** 2)
    return 99.0 if error == 0 else 10 * np.log10(255 * 255 / error)


def check_stream(outdir, stream, frames, clip, psnr_floor):
    failures = []
    bitstream = outdir / f"stream{stream}.264"
    recon = outdir / f"recon{stream}.yuv"
    if not bitstream.exists() or not recon.exists():
        return [f"stream {stream}: {bitstream.name} or {recon.name} missing"]

    codec, profile = probe_profiles(bitstream)
    if codec != "h264" or profile != "Constrained Baseline":
        failures.append(f"stream {stream}: ffprobe reports {codec} {profile}")

    data = bitstream.read_bytes()
    if len(data) != sum(info["bytes"] for info in frames):
        failures.append(f"stream {stream}: {len(data)} bytes in the stream, the records give "
                        f"{sum(info['bytes'] for info in frames)}")
    else:
        offset = 0
        for index, info in enumerate(frames):
            failures += check_slices(stream, index, info, data[offset:offset + info["bytes"]])
            offset += info["bytes"]

    decoded, log = decode(bitstream)
    if log.strip():
        failures.append(f"stream {stream}: decoder messages: {log.strip()[:400]}")
    recon_data = recon.read_bytes()
    decoded_offset = 0
    recon_offset = 0
    for index, info in enumerate(frames):
        width, height = info["width"], info["height"]
        if decoded_offset >= len(decoded):
            failures.append(f"stream {stream}: decoder gave {index} frames, {len(frames)} DONE")
            break
        got, size = planes(decoded, decoded_offset, width, height)
        want, _ = planes(recon_data, recon_offset, width, height)
        decoded_offset += size
        recon_offset += size
        for name, a, b in zip("YUV", got, want):
            diff = np.argwhere(a != b)
            if len(diff):
                row, col = diff[0]
                failures.append(f"stream {stream} frame {index} (tag {info['tag']}): {name} differs "
                                f"at row {row} column {col}, decoded {a[row, col]} recon "
                                f"{b[row, col]}, {len(diff)} samples")
        source = source_planes(clip, info["frame"], width, height)
        values = [psnr(a, b) for a, b in zip(got, source)]
        kind = "IDR" if info["idr"] else "P"
        print(f"stream {stream} frame {index} tag {info['tag']} {kind} {width}x{height} "
              f"{info['bytes']} bytes QP {info['qp']} PSNR Y {values[0]:.2f} U {values[1]:.2f} "
              f"V {values[2]:.2f}")
        if psnr_floor is not None and values[0] < psnr_floor:
            failures.append(f"stream {stream} frame {index}: PSNR Y {values[0]:.2f} below the "
                            f"test's floor of {psnr_floor}")
    if decoded_offset < len(decoded):
        failures.append(f"stream {stream}: decoder gave more frames than the {len(frames)} DONE")
    if recon_offset != len(recon_data):
        failures.append(f"stream {stream}: reconstruction dump has {len(recon_data)} bytes, "
                        f"expected {recon_offset}")
    return failures


def main():
    parser = argparse.ArgumentParser(
        description="Decodes every stream of a top-level run and checks it frame by frame.")
    parser.add_argument("outdir", type=pathlib.Path)
    parser.add_argument("--clip", action="append", default=[],
                        help="STREAM=PATH:WIDTH:HEIGHT:FRAMES")
    parser.add_argument("--psnr-floor", type=float)
    args = parser.parse_args()

    clips = {}
    for text in args.clip:
        stream, rest = text.split("=", 1)
        path, width, height, count = rest.rsplit(":", 3)
        clips[int(stream)] = {"data": pathlib.Path(path).read_bytes(), "width": int(width),
                              "height": int(height), "frames": int(count)}

    manifest = args.outdir / "frames.txt"
    if not manifest.exists():
        print(f"FAIL: {manifest} missing")
        return 1
    streams = read_manifest(manifest)
    failures = []
    if not streams:
        failures.append("no DONE frame to check")
    for stream, frames in sorted(streams.items()):
        if stream not in clips:
            failures.append(f"stream {stream}: no clip given")
            continue
        try:
            failures += check_stream(args.outdir, stream, frames, clips[stream], args.psnr_floor)
        except (RuntimeError, ValueError, subprocess.CalledProcessError) as error:
            failures.append(f"stream {stream}: {error}")
    for line in failures:
        print(f"FAIL: {line}")
    print(f"checked {sum(len(f) for f in streams.values())} frames in {len(streams)} streams")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
