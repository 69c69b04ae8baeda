#!/usr/bin/env python3
"""Apply each deliberate test bug of the rate law to a copy of the RTL and the model, and run the
gv_rc unit test on the copy. A bug passes only when the test fails on a landing bound."""
import argparse
import csv
import os
import shutil
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, os.path.join(ROOT, "dv", "mutants"))
from run import run  # noqa: E402

TABLE = os.path.join(HERE, "bugs.tsv")
BOUND_MISS = "miss the landing bound"


def apply(rows, work):
    for folder in ("rtl", os.path.join("dv", "model")):
        shutil.copytree(os.path.join(ROOT, folder), os.path.join(work, folder))
    for row in rows:
        target = os.path.join(work, row["file"])
        text = open(target).read()
        if text.count(row["old"]) != 1:
            return "%s: '%s' found %d times" % (row["file"], row["old"], text.count(row["old"]))
        open(target, "w").write(text.replace(row["old"], row["new"]))
    return None


def file_list(work):
    path = os.path.join(work, "test.f")
    with open(path, "w") as out:
        for entry in open(os.path.join(ROOT, "dv", "unit", "rc", "test.f")):
            entry = entry.strip()
            if entry.startswith("+incdir+rtl"):
                entry = "+incdir+" + os.path.join(work, entry[len("+incdir+"):])
            elif entry.startswith(("rtl/", "dv/model/")):
                entry = os.path.join(work, entry)
            elif entry:
                entry = os.path.join(ROOT, entry)
            out.write(entry + "\n")
    return path


def judge(bug, rows, build, sim):
    work = os.path.join(build, bug)
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    problem = apply(rows, work)
    if problem:
        return False, "GONE %s, %s" % (bug, problem)
    log = os.path.join(work, "test.log")
    code = run("%s -f %s --top tb_rc --seed 1 +seed=1" % (sim, file_list(work)), log)
    text = open(log, errors="replace").read()
    if code == 0 and "PASS tb_rc" in text:
        return False, "SURVIVED %s: the unit test passed" % bug
    misses = [line for line in text.splitlines() if BOUND_MISS in line]
    mismatches = [line for line in text.splitlines()
                  if line.startswith("ERROR") and BOUND_MISS not in line]
    if not misses:
        return False, "FAIL %s: the unit test failed, but on no landing bound (log %s)" % (bug, log)
    for line in misses:
        print("  " + line)
    return True, "CAUGHT %s: %d landing bounds missed, %d other errors" % (bug, len(misses), len(mismatches))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/rate_bugs")
    args = parser.parse_args()
    sim = os.environ["SIM_RUN"]
    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    bugs = {}
    for row in rows:
        bugs.setdefault(row["bug"], []).append(row)
    build = os.path.abspath(args.build)
    failed = 0
    for bug, bug_rows in bugs.items():
        caught, line = judge(bug, bug_rows, build, sim)
        print(line)
        failed += not caught
    print("deliberate test bugs: %d caught, %d not" % (len(bugs) - failed, failed))
    sys.exit(1 if failed or not bugs else 0)


if __name__ == "__main__":
    main()
