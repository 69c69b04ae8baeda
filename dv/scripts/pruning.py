#!/usr/bin/env python3

import argparse
import concurrent.futures
import pathlib
import subprocess
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
LIMIT = 3.0
QPS = (22, 28, 34)
SIZES = ((176, 144, 3), (352, 288, 3), (640, 360, 2), (1280, 720, 2))
SOURCES = ("testsrc2", "smptebars", "mandelbrot")


def make_clips(out):
    clips = []
    for width, height, frames in SIZES:
        for source in SOURCES:
            path = out / f"{source}_{width}x{height}.yuv"
            if not path.exists():
                subprocess.run(["ffmpeg", "-nostdin", "-v", "error", "-y", "-f", "lavfi", "-i",
                                f"{source}=size={width}x{height}:rate=30", "-frames:v", str(frames),
                                "-pix_fmt", "yuv420p", "-f", "rawvideo", str(path)], check=True)
            clips.append((path, width, height, frames))
    # Noise: a random picture panning three pixels a frame, then fresh noise
    for width, height, frames in SIZES[:2]:
        path = out / f"noise_{width}x{height}.yuv"
        if not path.exists():
            rng = np.random.default_rng(7)
            base = rng.integers(0, 256, size=(height + 16, width + 16), dtype=np.uint8)
            data = bytearray()
            for k in range(frames):
                luma = base[k:k + height, 3 * k:3 * k + width] if k < 2 else \
                    rng.integers(0, 256, size=(height, width), dtype=np.uint8)
                data += np.ascontiguousarray(luma).tobytes()
                data += rng.integers(0, 256, size=width * height // 2, dtype=np.uint8).tobytes()
            path.write_bytes(bytes(data))
        clips.append((path, width, height, frames))
    return clips


def encode(model, clip, qp, exhaustive):
    path, width, height, frames = clip
    command = [str(model), "-i", str(path), "-W", str(width), "-H", str(height), "-n", str(frames),
               "-q", str(qp), "-l", "40"] + (["-e"] if exhaustive else [])
    result = subprocess.run(command, capture_output=True, text=True)
    totals = [line for line in result.stdout.splitlines() if line.startswith("frames ")]
    if result.returncode != 0 or not totals:
        raise RuntimeError(f"{' '.join(command)}: exit {result.returncode} {result.stderr.strip()[:200]}")
    coded, bits = int(totals[0].split()[1]), int(totals[0].split()[3])
    if coded != frames:
        raise RuntimeError(f"{path.name}: {coded} of {frames} frames coded")
    return bits


def main():
    parser = argparse.ArgumentParser(
        description="Bits of the pruned mode decision against exhaustive RDO at equal QP.")
    parser.add_argument("model", type=pathlib.Path)
    parser.add_argument("--build", type=pathlib.Path, default=ROOT / "build" / "pruning")
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    args.build.mkdir(parents=True, exist_ok=True)
    clips = make_clips(args.build)

    runs = [(clip, qp, exhaustive) for clip in clips for qp in QPS for exhaustive in (0, 1)]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {run: pool.submit(encode, args.model, *run) for run in runs}
        bits = {run: future.result() for run, future in futures.items()}

    worst = None
    failed = 0
    for clip in clips:
        for qp in QPS:
            pruned, full = bits[(clip, qp, 0)], bits[(clip, qp, 1)]
            increase = 100.0 * (pruned - full) / full
            verdict = "ok  " if increase <= LIMIT else "FAIL"
            failed += increase > LIMIT
            worst = increase if worst is None else max(worst, increase)
            print(f"{verdict} {clip[0].stem:22s} QP {qp:2d} pruned {pruned:9d} exhaustive {full:9d} "
                  f"increase {increase:+6.2f}%")
    print(f"{'FAIL' if failed else 'PASS'} pruning: worst increase {worst:+.2f}% over {len(clips) * len(QPS)} "
          f"clip and QP pairs, limit {LIMIT:.0f}%")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
