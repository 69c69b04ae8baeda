#!/usr/bin/env python3

import argparse
import json
import pathlib
import subprocess
import sys

import numpy as np


def nv12_from_planes(y, u, v):
    uv = np.empty((u.shape[0], u.shape[1] * 2), dtype=np.uint8)
    uv[:, 0::2] = u
    uv[:, 1::2] = v
    return y.tobytes() + uv.tobytes()


def noise_frame(rng, width, height):
    y = rng.integers(0, 256, (height, width), dtype=np.uint8)
    u = rng.integers(0, 256, (height // 2, width // 2), dtype=np.uint8)
    v = rng.integers(0, 256, (height // 2, width // 2), dtype=np.uint8)
    return nv12_from_planes(y, u, v)


# Smooth diagonal ramp moving two pixels a frame, cheap to code.
def ramp_frame(index, width, height):
    rows = np.arange(height)[:, None]
    cols = np.arange(width)[None, :]
    y = ((rows + cols + 2 * index) * 2 % 256).astype(np.uint8)
    u = np.full((height // 2, width // 2), 110, dtype=np.uint8)
    v = np.full((height // 2, width // 2), 140, dtype=np.uint8)
    return nv12_from_planes(y, u, v)


def make(recipe, out):
    width, height, frames = recipe["width"], recipe["height"], recipe["frames"]
    if width % 2 or height % 2:
        raise ValueError("clip sizes must be even")
    source = recipe["source"]
    if source == "lavfi":
        subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-y", "-f", "lavfi", "-i",
                        recipe["graph"], "-frames:v", str(frames), "-pix_fmt", "nv12",
                        "-f", "rawvideo", str(out)], check=True)
    else:
        rng = np.random.default_rng(recipe.get("seed", 1))
        data = bytearray()
        for index in range(frames):
            if source == "noise" or (source == "noise_then_ramp" and index == 0) or \
                    (source == "ramp_with_noise" and index in recipe["noise_frames"]):
                data += noise_frame(rng, width, height)
            elif source in ("noise_then_ramp", "ramp_with_noise"):
                data += ramp_frame(index, width, height)
            else:
                raise ValueError(f"unknown source {source}")
        out.write_bytes(bytes(data))
    expected = width * height * 3 // 2 * frames
    if out.stat().st_size != expected:
        raise RuntimeError(f"{out}: {out.stat().st_size} bytes, expected {expected}")


def main():
    parser = argparse.ArgumentParser(
        description="Makes an NV12 clip from a recipe in dv/tests/cases.")
    parser.add_argument("recipe", type=pathlib.Path)
    parser.add_argument("out", type=pathlib.Path)
    args = parser.parse_args()
    make(json.loads(args.recipe.read_text()), args.out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
