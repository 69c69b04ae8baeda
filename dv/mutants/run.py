#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test, which must fail."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")


def run(command, log):
    with open(log, "w") as handle:
        return subprocess.run(command, shell=True, stdout=handle, stderr=subprocess.STDOUT).returncode


def judge(row, build, sim):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    number = int(row["line"]) - 1
    if lines[number].strip() != row["old"]:
        return "GONE %s %s:%s" % (row["id"], row["file"], row["line"])
    lines[number] = lines[number].replace(row["old"], row["new"])
    open(target, "w").write("\n".join(lines))

    test = row["test"]
    flist = os.path.join(work, "test.f")
    with open(flist, "w") as out:
        for entry in open(os.path.join("dv/unit", test, "test.f")):
            entry = entry.strip()
            if entry.startswith("+incdir+rtl"):
                entry = "+incdir+" + os.path.join(work, entry[len("+incdir+"):])
            elif entry.startswith("rtl/"):
                entry = os.path.join(work, entry)
            out.write(entry + "\n")
    base = "%s -f %s --top tb_%s --seed 1 +seed=1" % (sim, flist, test)
    if run(base + " --lint-only", os.path.join(work, "build.log")) != 0:
        return "NOBUILD %s" % row["id"]
    log = os.path.join(work, "test.log")
    code = run(base, log)
    if code == 0 and ("PASS tb_%s" % test) in open(log).read():
        return "SURVIVED %s %s:%s  %s  ->  %s" % (row["id"], row["file"], row["line"], row["old"], row["new"])
    return "KILLED %s by %s" % (row["id"], test)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default="", help="units whose own tests pass; others are not run")
    args = parser.parse_args()
    sim = os.environ["SIM_RUN"]
    units = set(args.units.split())

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    selected = [row for row in rows if row["unit"] in units]
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        outcomes = list(pool.map(lambda row: judge(row, args.build, sim), selected))
    for line in outcomes:
        print(line)
    killed = sum(line.startswith("KILLED") for line in outcomes)
    survived = sum(line.startswith("SURVIVED") for line in outcomes)
    unbuilt = len(outcomes) - killed - survived
    print("mutants: %d killed, %d survived, %d not built" % (killed, survived, unbuilt))
    sys.exit(1 if survived else 0)


if __name__ == "__main__":
    main()
