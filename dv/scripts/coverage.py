#!/usr/bin/env python3

import argparse
import collections
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
FLOOR = 90.0
BRANCH_KINDS = {"if", "else", "elsif", "case"}

# Points left out of the figures, each with its reason in the verification note (Coverage,
# Exclusions): the default arms of constant tables whose selector is a QP or an index clipped to
# 0..51, so that 52..63 never occur.
EXCLUDED_DEFAULTS = ["rtl/dbf/gv_dbf_tab.v", "rtl/dbf/gv_dbf_cqp.v", "rtl/ime/gv_me_lambda.v",
                     "rtl/md/gv_md_qp.v"]


def excluded_lines(files):
    lines = set()
    for source in EXCLUDED_DEFAULTS:
        if source not in files:
            continue
        for number, text in enumerate((ROOT / source).read_text().splitlines(), start=1):
            if text.strip().startswith("default:"):
                lines.add((source, number))
    return lines


def parse_points(path):
    """Coverage points of one data file as (fields, count)."""
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        body, _, count = line[3:].rpartition("' ")
        fields = {}
        for item in body.split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(count)))
    if not points:
        sys.exit(f"coverage: no coverage points in {path}")
    return points


def source_lines(spec):
    lines = set()
    for part in spec.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return str(path.resolve().relative_to(ROOT))
        except ValueError:
            return name
    return name


def build_files(filelist):
    files = set()
    for word in (ROOT / filelist).read_text().split():
        if not word.startswith("+") and word.endswith((".v", ".sv")):
            files.add(word)
    return files


def merge(name, data, out_dir):
    merged = out_dir / f"{name}.dat"
    command = ["verilator_coverage", "--write", str(merged)] + [str(path) for path in data]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        sys.exit(f"coverage: merging the data of {name} failed\n{result.stdout}{result.stderr}")
    annotated = out_dir / f"{name}_annotated"
    result = subprocess.run(["verilator_coverage", "--annotate", str(annotated), "--annotate-min", "1",
                             str(merged)], capture_output=True, text=True, cwd=ROOT)
    if result.returncode != 0:
        sys.exit(f"coverage: annotating {name} failed\n{result.stdout}{result.stderr}")
    return merged


def rtl_figures(name, filelist, points):
    files = build_files(filelist)
    excluded = excluded_lines(files)
    dropped = 0
    lines = collections.defaultdict(lambda: collections.defaultdict(int))
    branches = collections.defaultdict(lambda: collections.defaultdict(int))
    for fields, count in points:
        kind = fields.get("t")
        if kind not in ("line", "branch"):
            continue
        source = relative(fields.get("f", ""))
        if source not in files:
            continue
        line = int(fields.get("l", 0))
        comment = fields.get("o", "")
        if (source, line) in excluded:
            dropped += 1
            continue
        if kind == "line":
            for number in source_lines(fields.get("S", str(line))):
                lines[source][number] += count
        if kind == "branch" or comment in BRANCH_KINDS:
            branches[source][(line, int(fields.get("n", 0)), comment)] += count
    # Continuous assignments and instances carry no points, so a file made only of those is named
    # but not counted. A file with a procedural block and no points was not in any run.
    quiet = sorted(path for path in files if path not in lines and path not in branches
                   and not re.search(r"\b(always|initial)\b", (ROOT / path).read_text()))
    missing = sorted(path for path in files if path not in lines and path not in branches
                     and path not in quiet)
    print(f"\nBuild {name} ({filelist})")
    print(f"{'file':44} {'lines':>15} {'branches':>15}")
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[source].values() if count > 0)
        branch_hit = sum(1 for count in branches[source].values() if count > 0)
        row = [line_hit, len(lines[source]), branch_hit, len(branches[source])]
        totals = [a + b for a, b in zip(totals, row)]
        print(f"{source:44} {row[0]:6}/{row[1]:<6} {percent(row[0], row[1]):>6} "
              f"{row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):>6}")
    for source in quiet:
        print(f"{source:44} assignments and instances only, no points")
    for source in missing:
        print(f"{source:44} no coverage points")
    line_figure = 100.0 * totals[0] / totals[1] if totals[1] else 0.0
    branch_figure = 100.0 * totals[2] / totals[3] if totals[3] else 0.0
    print(f"{len(excluded)} default arms of constant tables excluded ({dropped} points over all instances)")
    print(f"{'total':44} {totals[0]:6}/{totals[1]:<6} {line_figure:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_figure:5.1f}%")
    return line_figure, branch_figure, missing


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}%" if total else "  -  "


def cover_points(points):
    """Covergroup bins and cover properties, hit counts summed over every run."""
    bins = collections.defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        if kind == "covergroup":
            group = re.sub(r"^v_covergroup/(__vlAnonCG_)?", "", fields.get("page", ""))
            label = fields.get("h", "")
            label = re.sub(r"^__vlAnonCG_", "", label)
            where = relative(fields.get("f", ""))
            bins[(where, group, label)] += count
        elif kind == "user":
            where = relative(fields.get("f", ""))
            if where.startswith("rtl/chk/") or where.startswith("dv/"):
                label = fields.get("h", "").split(".")[-1] or fields.get("o", "")
                bins[(where, "cover property", f"line {fields.get('l')} {label}")] += count
    return bins


def main():
    parser = argparse.ArgumentParser(
        description="Line and branch coverage of the RTL per build, and the cover points, "
                    "from the data files of the Verilator runs.")
    parser.add_argument("--build", action="append", default=[], required=True,
                        help="NAME=FILELIST=DATA[,DATA...] for each build")
    parser.add_argument("--report-only", action="append", default=[],
                        help="a build whose figures are printed but do not fail the run")
    parser.add_argument("--cover-data", nargs="*", default=[],
                        help="data files whose covergroups and cover properties are reported")
    parser.add_argument("--out", default="build/coverage/report")
    args = parser.parse_args()

    out_dir = ROOT / args.out
    out_dir.mkdir(parents=True, exist_ok=True)
    failures = []
    for spec in args.build:
        name, filelist, data = spec.split("=", 2)
        paths = [ROOT / path for path in data.split(",") if path]
        absent = [str(path.relative_to(ROOT)) for path in paths if not path.exists()]
        if absent or not paths:
            failures.append(f"{name}: missing data {' '.join(absent) or '(none given)'}")
            continue
        merged = merge(name, paths, out_dir)
        line_figure, branch_figure, missing = rtl_figures(name, filelist, parse_points(merged))
        problems = []
        if missing:
            problems.append(f"{name}: no coverage points in {' '.join(missing)}")
        if line_figure < FLOOR:
            problems.append(f"{name}: line coverage {line_figure:.1f}% below {FLOOR:.0f}%")
        if branch_figure < FLOOR:
            problems.append(f"{name}: branch coverage {branch_figure:.1f}% below {FLOOR:.0f}%")
        if name in args.report_only:
            for problem in problems:
                print(f"NOT GATED {problem}")
        else:
            failures += problems

    cover_paths = [ROOT / path for path in args.cover_data]
    absent = [str(path) for path in cover_paths if not path.exists()]
    if absent:
        failures.append(f"cover points: missing data {' '.join(absent)}")
    elif cover_paths:
        merged = merge("cover", cover_paths, out_dir)
        bins = cover_points(parse_points(merged))
        if not any(group != "cover property" for _, group, _ in bins):
            failures.append("cover points: no covergroup in the data")
        print("\nCover points (hits over every run)")
        for (where, group, label), count in sorted(bins.items()):
            print(f"{count:10}  {group}.{label}  ({where})")
        unhit = sum(1 for count in bins.values() if count == 0)
        print(f"{len(bins) - unhit} of {len(bins)} cover points hit")

    for failure in failures:
        print(f"FAIL coverage: {failure}")
    if failures:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
