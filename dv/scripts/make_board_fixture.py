#!/usr/bin/env python3

import argparse
import pathlib
import subprocess
import sys

import numpy as np


def split_frames(stream):
    # Start codes of the slices (NAL types 1 and 5) mark frame starts; the
    # parameter sets and SEI in front of a slice belong to its frame.
    starts = []
    index = 0
    pending = None
    while True:
        index = stream.find(b"\x00\x00\x01", index)
        if index < 0:
            break
        begin = index - 1 if index > 0 and stream[index - 1] == 0 else index
        nal_type = stream[index + 3] & 0x1F
        if pending is None:
            pending = begin
        if nal_type in (1, 5):
            starts.append(pending)
            pending = None
        index += 3
    starts.append(len(stream))
    starts[0] = 0
    return [starts[i + 1] - starts[i] for i in range(len(starts) - 1)]


def main():
    parser = argparse.ArgumentParser(
        description="Makes the scoreboard fixture of the testbench self-test: a stream from "
                    "ffmpeg's own encoder and its decoded frames as MB-aligned NV12.")
    parser.add_argument("clip", type=pathlib.Path)
    parser.add_argument("width", type=int)
    parser.add_argument("height", type=int)
    parser.add_argument("frames", type=int)
    parser.add_argument("out", type=pathlib.Path)
    args = parser.parse_args()
    args.out.mkdir(parents=True, exist_ok=True)
    width, height = args.width, args.height

    stream_path = args.out / "ring.bin"
    subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-y", "-f", "rawvideo", "-pix_fmt", "nv12",
                    "-s", f"{width}x{height}", "-i", str(args.clip), "-frames:v", str(args.frames),
                    "-c:v", "libx264", "-profile:v", "baseline", "-threads", "1",
                    "-x264-params", "slices=1", "-f", "h264", str(stream_path)], check=True)
    sizes = split_frames(stream_path.read_bytes())
    if len(sizes) != args.frames:
        print(f"{len(sizes)} frames found in the fixture stream, expected {args.frames}")
        return 1
    (args.out / "sizes.txt").write_text(" ".join(map(str, sizes)) + "\n")

    decoded = subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-i", str(stream_path), "-f",
                              "rawvideo", "-pix_fmt", "yuv420p", "-"], capture_output=True,
                             check=True).stdout
    aligned_w = (width + 15) // 16 * 16
    aligned_h = (height + 15) // 16 * 16
    frame_size = width * height * 3 // 2
    out = bytearray()
    for number in range(args.frames):
        data = np.frombuffer(decoded, np.uint8, frame_size, number * frame_size)
        y = data[:width * height].reshape(height, width)
        u = data[width * height:width * height * 5 // 4].reshape(height // 2, width // 2)
        v = data[width * height * 5 // 4:].reshape(height // 2, width // 2)
        y = np.pad(y, ((0, aligned_h - height), (0, aligned_w - width)), mode="edge")
        u = np.pad(u, ((0, (aligned_h - height) // 2), (0, (aligned_w - width) // 2)), mode="edge")
        v = np.pad(v, ((0, (aligned_h - height) // 2), (0, (aligned_w - width) // 2)), mode="edge")
        uv = np.empty((aligned_h // 2, aligned_w), np.uint8)
        uv[:, 0::2] = u
        uv[:, 1::2] = v
        out += y.tobytes() + uv.tobytes()
    (args.out / "recon.nv12").write_bytes(bytes(out))
    return 0


if __name__ == "__main__":
    sys.exit(main())
