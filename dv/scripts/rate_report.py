#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import math
import pathlib
import subprocess
import sys

LIMIT = 10.0
SKIP = 10
CASES = pathlib.Path(__file__).resolve().parent.parent / "tests" / "cases"

# RATE RUNS
# name, clip recipe, TARGET, retarget (TARGET, first frame), frame of a FORCE_IDR, and group: seen
# (the law's constants were chosen on it), unseen (added later, at 64 bits a macroblock) or new
# (TARGET set by the rule below)
RUNS = (
    ("rate_180k", "testsrc2_qcif_60", 6000, None, None, "seen"),
    ("rate_240k", "testsrc2_qcif_60", 8000, None, None, "seen"),
    ("rate_retarget", "testsrc2_qcif_60", 6000, (8000, 30), None, "seen"),
    ("rate_cut_noise", "mandelbrot_cut_noise_qvga", 16000, None, None, "seen"),
    ("rate_bars_retarget", "bars_cellauto_qvga_60", 19200, (14400, 30), None, "unseen"),
    ("rate_zoneplate_idr", "zoneplate_480x272_60", 32640, None, 30, "unseen"),
    ("rate_life", "life_nhd_60", 58880, None, None, "unseen"),
    ("rate_sierpinski_720p", "sierpinski_720p_60", 230400, None, None, "unseen"),
    ("rate_perlin_retarget", "perlin_nhd_60", 10368, (26048, 30), None, "new"),
    ("rate_hald_idr", "hald_rotate_qvga_60", 45632, None, 30, "new"),
    ("rate_checker_cut", "checker_cut_gradients_800x448_60", 19392, None, None, "new"),
    ("rate_spectrum_720p", "spectrum_zoom_720p_60", 10368, None, None, "new"),
)

# TARGET RULE OF THE NEW RUNS (verification note, section Rate runs)
RULE_QP = 30
RULE_RETARGET_QP = 26
RULE_ROUND = 64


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


def run_model(model, clip_dir, clip, options):
    recipe = json.loads((CASES / f"{clip}.json").read_text())
    command = [str(model), "-i", str(clip_dir / f"{clip}.nv12"), "-W", str(recipe["width"]),
               "-H", str(recipe["height"]), "-n", "60", "-f", "nv12"] + options
    result = subprocess.run(command, capture_output=True, text=True, check=True)
    return [line.split() for line in result.stdout.splitlines() if line.startswith("frame ")]


def from_model(model, clip_dir, clip, target, retarget, idr):
    options = ["-q", "30", "-B", str(target), "-K", str(10 * target), "-F", str(5 * target), "-L", "10",
               "-U", "48", "-m", "-Q", "4"]
    if retarget:
        options += ["-T", f"{retarget[0]}:{retarget[1]}"]
    if idr is not None:
        options += ["-J", str(idr)]
    lines = run_model(model, clip_dir, clip, options)
    frames = [int(fields[8]) for fields in lines]
    labels = [f"{fields[2]} QP {fields[4]}" for fields in lines]
    targets = [retarget[0] if retarget and index >= retarget[1] else target for index in range(len(frames))]
    return frames, targets, labels


def rule_target(model, clip_dir, clip, qp, first, last, idr):
    options = ["-q", str(qp)] + (["-J", str(idr)] if idr is not None else [])
    lines = run_model(model, clip_dir, clip, options)
    if len(lines) != 60:
        raise RuntimeError(f"{clip}: the model coded {len(lines)} of 60 frames at constant QP {qp}")
    sizes = [int(fields[8]) for fields in lines[first:last]]
    mean = math.exp(sum(math.log(size) for size in sizes) / len(sizes))
    return int(mean) // RULE_ROUND * RULE_ROUND


# The rule again on the current model, against the TARGETs of the table
def check_targets(model, clip_dir, pool):
    checks = []
    for name, clip, target, retarget, idr, group in RUNS:
        if group != "new":
            continue
        end = retarget[1] if retarget else 60
        checks.append((name, target, pool.submit(rule_target, model, clip_dir, clip, RULE_QP, SKIP, end, idr)))
        if retarget:
            checks.append((name, retarget[0],
                           pool.submit(rule_target, model, clip_dir, clip, RULE_RETARGET_QP, end, 60, idr)))
    passed = True
    for name, given, future in checks:
        rule = future.result()
        passed &= given == rule
        print(f"{'PASS' if given == rule else 'FAIL'} {name}: TARGET {given}, rule {rule}")
    return passed


# Frames whose TARGET lies out of reach at constant QP: costlier than 110% of it at QP_MAX, or cheaper
# than 90% of it at QP_MIN. A first-order sign of a miss that the configuration forces.
def reach(model, clip_dir, name, clip, target, retarget, idr, pool):
    options = ["-J", str(idr)] if idr is not None else []
    low, high = (pool.submit(run_model, model, clip_dir, clip, ["-q", str(qp)] + options) for qp in (10, 48))
    low, high = low.result(), high.result()
    if len(low) != 60 or len(high) != 60:
        raise RuntimeError(f"{name}: the model coded {len(low)} and {len(high)} of 60 frames at constant QP")
    found = 0
    for index in range(SKIP, 60):
        frame_target = retarget[0] if retarget and index >= retarget[1] else target
        at_min, at_max = int(low[index][8]), int(high[index][8])
        if at_min < frame_target * (100 - LIMIT) / 100:
            print(f"  {name} frame {index}: {at_min} bits at QP_MIN against {frame_target}")
            found += 1
        elif at_max > frame_target * (100 + LIMIT) / 100:
            print(f"  {name} frame {index}: {at_max} bits at QP_MAX against {frame_target}")
            found += 1
    print(f"{name}: {found} of 50 frames out of reach at constant QP")


def main():
    parser = argparse.ArgumentParser(description="Frame sizes of the rate runs against their targets.")
    parser.add_argument("--run", action="append", default=[], help="NAME=BUILD_DIR of a simulated run")
    parser.add_argument("--model", type=pathlib.Path, help="reference model binary, for a model-only check")
    parser.add_argument("--clip-dir", type=pathlib.Path, help="folder of the NV12 clips of the model-only check")
    parser.add_argument("--runs", choices=["seen", "unseen", "new"], default="seen",
                        help="the runs the law's constants were chosen on, the unseen or the new runs")
    parser.add_argument("--jobs", type=int, default=1, help="model runs side by side")
    parser.add_argument("--reach", action="store_true",
                        help="list the frames of the runs whose TARGET is out of reach at constant QP")
    parser.add_argument("--targets", action="store_true",
                        help="apply the TARGET rule at constant QP and compare it with the new runs' TARGETs")
    args = parser.parse_args()
    passed = True
    pool = concurrent.futures.ThreadPoolExecutor(max(1, args.jobs))
    try:
        if args.targets:
            if not (args.model and args.clip_dir):
                raise RuntimeError("the TARGET rule needs --model and --clip-dir")
            return 0 if check_targets(args.model, args.clip_dir, pool) else 1
        if args.reach:
            if not (args.model and args.clip_dir):
                raise RuntimeError("the reach check needs --model and --clip-dir")
            for name, clip, target, retarget, idr, group in RUNS:
                if group == args.runs:
                    reach(args.model, args.clip_dir, name, clip, target, retarget, idr, pool)
            return 0
        for run in args.run:
            name, path = run.split("=", 1)
            frames, targets, labels = from_simulation(pathlib.Path(path))
            passed &= report(name, frames, targets, labels)
        if args.model:
            if not args.clip_dir:
                raise RuntimeError("the model-only check needs --clip-dir")
            runs = [(name, pool.submit(from_model, args.model, args.clip_dir, clip, target, retarget, idr))
                    for name, clip, target, retarget, idr, group in RUNS if group == args.runs]
            for name, future in runs:
                frames, targets, labels = future.result()
                if len(frames) != 60:
                    raise RuntimeError(f"{name}: the model coded {len(frames)} of 60 frames")
                passed &= report(f"model {name}", frames, targets, labels)
    except (OSError, RuntimeError, subprocess.CalledProcessError) as error:
        print(f"FAIL rate report: {error}")
        return 1
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
