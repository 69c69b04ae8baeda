#!/usr/bin/env python3

import argparse
import concurrent.futures
import json
import pathlib
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
RULES = ["base", "r1", "r2", "r3", "r4", "none"]
STUDY_RULES = ["r1", "r2", "r3", "r4"]

# label, clip, width, height, frames, format, QPs, clean
CLIPS = [
    ("testsrc QCIF", "testsrc_176x144.yuv", 176, 144, 4, "i420", [14, 20, 26, 32, 38], True),
    ("testsrc2 QCIF", "testsrc2_qcif_60.nv12", 176, 144, 60, "nv12", [14, 20, 26, 32, 38], True),
    ("noise QCIF", "noise_176x144.yuv", 176, 144, 3, "i420", [24, 30, 36], False),
    ("mandelbrot QCIF", "mandelbrot_176x144.yuv", 176, 144, 3, "i420", [26], True),
    ("testsrc2 320x240", "testsrc2_320x240.yuv", 320, 240, 3, "i420", [26], True),
    ("testsrc2 1080p", "testsrc_1080p.nv12", 1920, 1080, 2, "nv12", [26, 20], True),
]


def make_clips(cases):
    cases.mkdir(parents=True, exist_ok=True)
    subprocess.run([str(ROOT / "dv/tests/cases/make_cases.sh"), str(cases)], check=True)
    for recipe in ("testsrc2_qcif_60", "testsrc_1080p"):
        subprocess.run([sys.executable, str(ROOT / "dv/scripts/make_clip.py"),
                        str(ROOT / "dv/tests/cases" / f"{recipe}.json"), str(cases / f"{recipe}.nv12")], check=True)


def parse(log):
    """Totals of one model run. Any line that is missing or unread raises."""
    result = {"frames": 0, "mbs": 0, "pcm": 0, "rejects": 0, "cycles": 0, "worst": 0, "bound_pcm": 0,
              "cabac_frames": 0, "bits": None}
    for line in log.splitlines():
        fields = line.split()
        if line.startswith("frame "):
            if "MISMATCH" in line:
                raise RuntimeError("bit mismatch: " + line)
            kinds = ["skip", "p16", "p16x8", "p8x16", "p8", "i4", "i16", "pcm"]
            result["frames"] += 1
            result["mbs"] += sum(int(fields[fields.index(k) + 1]) for k in kinds)
            result["pcm"] += int(fields[fields.index("pcm") + 1])
        elif line.startswith("cabac "):
            result["cabac_frames"] += 1
            result["rejects"] += int(fields[fields.index("bound_rejects") + 1])
            result["cycles"] += int(fields[fields.index("cycles_sum") + 1])
            result["worst"] = max(result["worst"], int(fields[fields.index("cycles_worst") + 1]))
            result["bound_pcm"] += int(fields[fields.index("bound_pcm") + 1])
        elif line.startswith("frames "):
            result["bits"] = int(fields[3])
        else:
            raise RuntimeError("unread line: " + line)
    if result["bits"] is None or result["frames"] == 0:
        raise RuntimeError("no closing line")
    return result


def run(model, cases, clip, qp, rule):
    label, name, width, height, frames, fmt, _, _ = clip
    command = [str(model), "-i", str(cases / name), "-W", str(width), "-H", str(height), "-n", str(frames),
               "-f", fmt, "-q", str(qp)]
    if rule == "default":
        command += ["-E"]
    elif rule:
        command += ["-E", "-w", rule]
    done = subprocess.run(command, capture_output=True, text=True)
    if done.returncode != 0:
        raise RuntimeError(f"{label} QP {qp} {rule or 'CAVLC'}: model exit {done.returncode} {done.stderr.strip()}")
    result = parse(done.stdout)
    if result["frames"] != frames or (rule and result["cabac_frames"] != frames):
        raise RuntimeError(f"{label} QP {qp} {rule or 'CAVLC'}: {result['frames']} frames of {frames}")
    return result


def table(header, rows):
    widths = [max(len(str(row[i])) for row in [header] + rows) for i in range(len(header))]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)), rule]
    lines += ["  ".join(str(c).ljust(w) for c, w in zip(row, widths)) for row in rows]
    lines.append(rule)
    return "\n".join(line.rstrip() for line in lines)


def main():
    parser = argparse.ArgumentParser(description="Codes the bin bound study clips with CAVLC and every CABAC rule.")
    parser.add_argument("model")
    parser.add_argument("out", type=pathlib.Path)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = args.out / "cases"
    make_clips(cases)
    settings = [(clip, qp) for clip in CLIPS for qp in clip[6]]
    jobs = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for clip, qp in settings:
            for rule in [None] + RULES + ["default"]:
                jobs[(clip[0], qp, rule)] = pool.submit(run, args.model, cases, clip, qp, rule)
        results = {key: job.result() for key, job in jobs.items()}

    # The model without -w must code every run as rule R4 does
    for clip, qp in settings:
        if results[(clip[0], qp, "default")] != results[(clip[0], qp, "r4")]:
            raise RuntimeError(f"{clip[0]} QP {qp}: the default rule codes differently from -w r4")
    (args.out / "results.json").write_text(json.dumps({f"{k[0]}|{k[1]}|{k[2] or 'cavlc'}": v
                                                       for k, v in results.items()}, indent=1))

    # TABLES
    names = ["base", "R1", "R2", "R3", "R4", "none"]
    ratio_rows, reject_rows, cycle_rows = [], [], []
    cavlc_pcm = 0
    for clip, qp in settings:
        cavlc = results[(clip[0], qp, None)]
        cavlc_pcm += cavlc["pcm"]
        row = [clip[0], qp]
        for rule in RULES:
            r = results[(clip[0], qp, rule)]
            cell = f"{r['bits'] / cavlc['bits']:.3f}"
            if r["pcm"]:
                cell += f" ({r['pcm']})" if r["pcm"] == r["bound_pcm"] else f" ({r['pcm']}, {r['bound_pcm']} forced)"
            row.append(cell)
        ratio_rows.append(row)
        reject_rows.append([clip[0], qp] + [results[(clip[0], qp, rule)]["rejects"] for rule in RULES[:-1]])
        cycle_rows.append([clip[0], qp] + [f"{results[(clip[0], qp, rule)]['cycles'] / results[(clip[0], qp, rule)]['mbs']:.0f}"
                                           f" / {results[(clip[0], qp, rule)]['worst']}" for rule in RULES])
    print("CABAC over CAVLC bits at equal QP, with the I_PCM macroblocks (and those the bound forced, where fewer)")
    print(table(["Clip", "QP"] + names, ratio_rows))
    print(f"CAVLC I_PCM macroblocks over all runs: {cavlc_pcm}")
    print("\nCandidates refused by the bin bound")
    print(table(["Clip", "QP"] + names[:-1], reject_rows))
    print("\nMean / worst W of the chosen macroblocks")
    print(table(["Clip", "QP"] + names, cycle_rows))
    print(f"\nThe model's default rule coded all {len(settings)} settings as -w r4 does")

    # CRITERION: clean clips at and above a QP, at or below the CAVLC bits and no I_PCM the bound forced
    def misses(rule, low_qp):
        found = []
        for clip, qp in settings:
            if not clip[7] or qp < low_qp:
                continue
            r, cavlc = results[(clip[0], qp, rule)], results[(clip[0], qp, None)]
            if r["bits"] > cavlc["bits"]:
                found.append(f"{clip[0]} QP {qp} at {r['bits'] / cavlc['bits']:.3f}")
            if r["bound_pcm"]:
                found.append(f"{clip[0]} QP {qp} with {r['bound_pcm']} I_PCM forced by the bound")
        return found

    for low_qp in (20, 26):
        print(f"\nClean clips at QP {low_qp} and above")
        passing = []
        for rule, name in zip(RULES, names):
            found = misses(rule, low_qp)
            if not found:
                passing.append(rule)
            print(f"rule {name:4s}: " + ("meets the criterion" if not found else "misses: " + "; ".join(found)))
        cheapest = next((name for rule, name in zip(RULES, names) if rule in STUDY_RULES and rule in passing), None)
        print(f"cheapest study rule that meets the criterion: {cheapest or 'none of R1 to R4'}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
