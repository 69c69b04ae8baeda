#!/usr/bin/env python3

import argparse
import pathlib
import subprocess
import sys

LIMIT = 10.0
SKIP = 10


# Every frame from the eleventh on counts, also the frames right after a retarget.
def measured(frames, targets):
    return [list(zip(frames[SKIP:], targets[SKIP:]))]


def report(name, frames, targets):
    worst = 0.0
    worst_mean = 0.0
    count = 0
    for window in measured(frames, targets):
        if not window:
            continue
        for bits, target in window:
            worst = max(worst, abs(bits - target) / target * 100.0)
        mean = sum(bits / target for bits, target in window) / len(window)
        worst_mean = max(worst_mean, abs(mean - 1.0) * 100.0)
        count += len(window)
    if count == 0:
        print(f"FAIL {name}: no frame to measure")
        return False
    passed = worst <= LIMIT and worst_mean <= LIMIT
    print(f"{'PASS' if passed else 'FAIL'} {name}: worst frame deviation {worst:.1f}%, mean deviation "
          f"{worst_mean:.1f}% over {count} frames (limit {LIMIT:.0f}%)")
    return passed


def from_simulation(run_dir):
    rate = [line.split() for line in (run_dir / "out" / "rate.txt").read_text().splitlines() if line.strip()]
    manifest = [line.split() for line in (run_dir / "out" / "frames.txt").read_text().splitlines()
                if line.strip() and line.split()[0] == "0"]
    if len(rate) != len(manifest) or len(rate) != 60:
        raise RuntimeError(f"{run_dir}: {len(manifest)} DONE frames, {len(rate)} model frames, 60 expected")
    frames = [8 * int(fields[7]) for fields in manifest]
    model = [8 * int(fields[2]) for fields in rate]
    if frames != model:
        raise RuntimeError(f"{run_dir}: frame sizes differ from the model's")
    return frames, [int(fields[1]) for fields in rate]


def from_model(model, clip, size, target, retarget):
    command = [str(model), "-i", str(clip), "-W", str(size[0]), "-H", str(size[1]), "-n", "60", "-f", "nv12",
               "-q", "30",
               "-B", str(target), "-K", str(10 * target), "-F", str(5 * target), "-L", "10", "-U", "48",
               "-m", "-Q", "4"]
    if retarget:
        command += ["-T", f"{retarget[0]}:{retarget[1]}"]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    frames = [int(line.split()[8]) for line in result.stdout.splitlines() if line.startswith("frame ")]
    targets = [retarget[0] if retarget and index >= retarget[1] else target for index in range(len(frames))]
    return frames, targets


def main():
    parser = argparse.ArgumentParser(description="Frame sizes of the rate runs against their targets.")
    parser.add_argument("--run", action="append", default=[], help="NAME=BUILD_DIR of a simulated run")
    parser.add_argument("--model", type=pathlib.Path, help="reference model binary, for a model-only check")
    parser.add_argument("--clip", type=pathlib.Path, help="176x144 NV12 clip of the model-only check")
    parser.add_argument("--second-clip", type=pathlib.Path, help="320x240 NV12 clip of the model-only check")
    args = parser.parse_args()
    passed = True
    try:
        for run in args.run:
            name, path = run.split("=", 1)
            frames, targets = from_simulation(pathlib.Path(path))
            passed &= report(name, frames, targets)
        if args.model:
            if not args.clip or not args.second_clip:
                raise RuntimeError("the model-only check needs --clip and --second-clip")
            runs = (("model rate_180k", args.clip, (176, 144), 6000, None),
                    ("model rate_240k", args.clip, (176, 144), 8000, None),
                    ("model rate_retarget", args.clip, (176, 144), 6000, (8000, 30)),
                    ("model rate_cut_noise", args.second_clip, (320, 240), 16000, None))
            for name, clip, size, target, retarget in runs:
                frames, targets = from_model(args.model, clip, size, target, retarget)
                if len(frames) != 60:
                    raise RuntimeError(f"{name}: the model coded {len(frames)} of 60 frames")
                passed &= report(name, frames, targets)
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        print(f"FAIL rate report: {error}")
        return 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
