#!/usr/bin/env python3

import argparse
import json
import pathlib
import subprocess
import sys

LIMIT = 10.0
SKIP = 10
CASES = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"

# RATE RUNS
# name, clip recipe, TARGET, retarget (TARGET, first frame), frame of a FORCE_IDR, and whether the
# law's constants were chosen on the run
RUNS = (
    ("rate_180k", "testsrc2_qcif_60", 6000, None, None, True),
    ("rate_240k", "testsrc2_qcif_60", 8000, None, None, True),
    ("rate_retarget", "testsrc2_qcif_60", 6000, (8000, 30), None, True),
    ("rate_cut_noise", "mandelbrot_cut_noise_qvga", 16000, None, None, True),
    ("rate_bars_retarget", "bars_cellauto_qvga_60", 19200, (14400, 30), None, False),
    ("rate_zoneplate_idr", "zoneplate_480x272_60", 32640, None, 30, False),
    ("rate_life", "life_nhd_60", 58880, None, None, False),
    ("rate_sierpinski_720p", "sierpinski_720p_60", 230400, None, None, False),
)


# Every frame from the eleventh on counts, also the frames right after a retarget or an IDR.
def report(name, frames, targets, labels):
    measured = list(zip(range(SKIP, len(frames)), frames[SKIP:], targets[SKIP:]))
    if not measured:
        print(f"FAIL {name}: no frame to measure")
        return False
    deviations = [(index, (bits - target) / target * 100.0) for index, bits, target in measured]
    worst = max(abs(deviation) for _, deviation in deviations)
    mean = sum(bits / target for _, bits, target in measured) / len(measured)
    mean_deviation = abs(mean - 1.0) * 100.0
    passed = worst <= LIMIT and mean_deviation <= LIMIT
    print(f"{'PASS' if passed else 'FAIL'} {name}: worst frame deviation {worst:.1f}%, mean deviation "
          f"{mean_deviation:.1f}% over {len(measured)} frames (limit {LIMIT:.0f}%)")
    for index, deviation in deviations:
        if abs(deviation) > LIMIT:
            print(f"  frame {index} ({labels[index]}): {frames[index]} bits against {targets[index]}, "
                  f"{deviation:+.1f}%")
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
    labels = [f"QP {fields[3]}" for fields in rate]
    return frames, [int(fields[1]) for fields in rate], labels


def from_model(model, clip_dir, clip, target, retarget, idr):
    recipe = json.loads((CASES / f"{clip}.json").read_text())
    command = [str(model), "-i", str(clip_dir / f"{clip}.nv12"), "-W", str(recipe["width"]),
               "-H", str(recipe["height"]), "-n", "60", "-f", "nv12", "-q", "30",
               "-B", str(target), "-K", str(10 * target), "-F", str(5 * target), "-L", "10", "-U", "48",
               "-m", "-Q", "4"]
    if retarget:
        command += ["-T", f"{retarget[0]}:{retarget[1]}"]
    if idr is not None:
        command += ["-J", str(idr)]
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    lines = [line.split() for line in result.stdout.splitlines() if line.startswith("frame ")]
    frames = [int(fields[8]) for fields in lines]
    labels = [f"{fields[2]} QP {fields[4]}" for fields in lines]
    targets = [retarget[0] if retarget and index >= retarget[1] else target for index in range(len(frames))]
    return frames, targets, labels


def main():
    parser = argparse.ArgumentParser(description="Frame sizes of the rate runs against their targets.")
    parser.add_argument("--run", action="append", default=[], help="NAME=BUILD_DIR of a simulated run")
    parser.add_argument("--model", type=pathlib.Path, help="reference model binary, for a model-only check")
    parser.add_argument("--clip-dir", type=pathlib.Path, help="folder of the NV12 clips of the model-only check")
    parser.add_argument("--runs", choices=["seen", "unseen"], default="seen",
                        help="the runs the law's constants were chosen on, or the others")
    args = parser.parse_args()
    passed = True
    try:
        for run in args.run:
            name, path = run.split("=", 1)
            frames, targets, labels = from_simulation(pathlib.Path(path))
            passed &= report(name, frames, targets, labels)
        if args.model:
            if not args.clip_dir:
                raise RuntimeError("the model-only check needs --clip-dir")
            for name, clip, target, retarget, idr, seen in RUNS:
                if seen != (args.runs == "seen"):
                    continue
                frames, targets, labels = from_model(args.model, args.clip_dir, clip, target, retarget, idr)
                if len(frames) != 60:
                    raise RuntimeError(f"{name}: the model coded {len(frames)} of 60 frames")
                passed &= report(f"model {name}", frames, targets, labels)
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        print(f"FAIL rate report: {error}")
        return 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
