#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test, which must fail."""
import argparse
import concurrent.futures
import csv
import os
import shutil
import subprocess
import sys

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
from jobslots import JobSlots  # noqa: E402
TABLE = os.path.join(HERE, "mutants.tsv")
MAX_WAIVED = 2


ERROR_LIMIT = 50


def run(command, log):
    """Run a command into a log. A test that has reported ERROR_LIMIT errors has failed, so it is
    stopped there: a mutant can make a checker fire every cycle and the log grow without end."""
    errors = 0
    with open(log, "w") as handle:
        process = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace", start_new_session=True)
        for line in process.stdout:
            handle.write(line)
            if line.startswith(("ERROR", "FATAL", "%Error")):
                errors += 1
                if errors >= ERROR_LIMIT:
                    handle.write("mutant run stopped after %d errors\n" % errors)
                    os.killpg(process.pid, 9)
                    break
        process.wait()
    return 1 if errors >= ERROR_LIMIT else process.returncode


def judge(row, build, sim):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    drawn = int(row["line"]) - 1
    # Edits above a drawn line move it: the nearest line with the same text is the one drawn
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return "GONE %s %s:%s" % (row["id"], row["file"], row["line"])
    number = min(places, key=lambda index: abs(index - drawn))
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


def judged(slots, row, build, sim):
    with slots.slot():
        return judge(row, build, sim)


def verdict_problem(row):
    verdict = row.get("verdict")
    if not verdict or verdict == "test":
        return None
    if verdict.startswith("equivalent "):
        proof = os.path.join(HERE, verdict[len("equivalent "):])
        return None if os.path.isfile(proof) else "proof %s missing" % proof
    if verdict.startswith("waived: ") and verdict[len("waived: "):].strip():
        return None
    return "unknown verdict '%s'" % verdict


def settle(row, outcome):
    """Weigh an outcome against the row's verdict; the second value says whether the run fails."""
    verdict = row.get("verdict") or ""
    problem = verdict_problem(row)
    if outcome.startswith("KILLED"):
        if verdict.startswith("equivalent"):
            return outcome + ", but its verdict is " + verdict, True
        return outcome, False
    if not outcome.startswith("SURVIVED"):
        return outcome, False
    if problem is not None:
        return "%s (%s)" % (outcome, problem), True
    if verdict.startswith("equivalent"):
        return "EQUIVALENT %s, proof %s" % (row["id"], verdict[len("equivalent "):]), False
    if verdict.startswith("waived"):
        return "WAIVED %s, %s" % (row["id"], verdict[len("waived: "):]), False
    return outcome, True


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--units", default="", help="units whose own tests pass; others are not run")
    args = parser.parse_args()
    sim = os.environ["SIM_RUN"]
    units = set(args.units.split())

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    bad = [(row["id"], verdict_problem(row)) for row in rows if verdict_problem(row)]
    waived = [row["id"] for row in rows if (row.get("verdict") or "").startswith("waived")]
    if bad or len(waived) > MAX_WAIVED:
        for ident, problem in bad:
            print("TABLE %s: %s" % (ident, problem))
        if len(waived) > MAX_WAIVED:
            print("TABLE: %d waivers (%s), at most %d allowed" % (len(waived), " ".join(waived), MAX_WAIVED))
        sys.exit(1)
    selected = [row for row in rows if row["unit"] in units]
    slots = JobSlots(os.cpu_count())
    with concurrent.futures.ThreadPoolExecutor(max_workers=os.cpu_count()) as pool:
        outcomes = list(pool.map(lambda row: judged(slots, row, args.build, sim), selected))
    failed = False
    settled = []
    for row, outcome in zip(selected, outcomes):
        line, fails = settle(row, outcome)
        failed = failed or fails
        settled.append(line)
        print(line)
    killed = sum(line.startswith("KILLED") for line in outcomes)
    survived = sum(line.startswith("SURVIVED") for line in outcomes)
    unbuilt = len(outcomes) - killed - survived
    equivalent = sum(line.startswith("EQUIVALENT") for line in settled)
    waived = sum(line.startswith("WAIVED") for line in settled)
    print("mutants: %d killed, %d survived (%d equivalent, %d waived), %d not built or gone"
          % (killed, survived, equivalent, waived, unbuilt))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
