#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test, which must fail."""
import argparse
import concurrent.futures
import csv
import os
import shlex
import shutil
import subprocess
import sys

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
from jobslots import JobSlots  # noqa: E402
from run_top import BUILDS, load_tests  # noqa: E402
TABLE = os.path.join(HERE, "mutants.tsv")
MAX_WAIVED = 2
TOP_TIMEOUT = 3600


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


def judge(row, build, sims):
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
    if not is_unit_test(test):
        return judge_top(row, work, test, sims["top"])
    flist = os.path.join(work, "test.f")
    copy_list(os.path.join("dv/unit", test, "test.f"), flist, work)
    base = "%s -f %s --top tb_%s --seed 1 +seed=1" % (sims["unit"], flist, test)
    if run(base + " --lint-only", os.path.join(work, "build.log")) != 0:
        return "NOBUILD %s" % row["id"]
    log = os.path.join(work, "test.log")
    code = run(base, log)
    if code == 0 and ("PASS tb_%s" % test) in open(log).read():
        return "SURVIVED %s %s:%s  %s  ->  %s" % (row["id"], row["file"], row["line"], row["old"], row["new"])
    return "KILLED %s by %s" % (row["id"], test)


def is_unit_test(test):
    return os.path.isdir(os.path.join("dv/unit", test))


def copy_list(source, target, work):
    """A file list with its RTL entries moved into the mutant's copy."""
    with open(target, "w") as out:
        for entry in open(source):
            entry = entry.strip()
            if entry.startswith("+incdir+rtl"):
                entry = "+incdir+" + os.path.join(work, entry[len("+incdir+"):])
            elif entry.startswith("rtl/"):
                entry = os.path.join(work, entry)
            out.write(entry + "\n")


def judge_top(row, work, test, template):
    """A top-level test runs through run_top.py on the mutant's copy, with the bound checkers of the
    design on. run_top.py answers 2 when the run did not build or start, or ran out of time."""
    flist = os.path.join(work, "rtl.f")
    copy_list(BUILDS[load_tests()[test].get("build", "default")][0], flist, work)
    command = ("SIM_RUN=%s %s dv/scripts/run_top.py --test %s --seed 1 --rtl-list %s --timeout %d "
               "--build-dir %s" % (shlex.quote(template), sys.executable, test, flist, TOP_TIMEOUT,
                                    os.path.join(work, "top")))
    log = os.path.join(work, "test.log")
    code = run(command, log)
    if code == 0 and any(line.startswith("PASS %s (" % test) for line in open(log)):
        return "SURVIVED %s %s:%s  %s  ->  %s" % (row["id"], row["file"], row["line"], row["old"], row["new"])
    if code == 2:
        return "NOBUILD %s" % row["id"]
    return "KILLED %s by %s" % (row["id"], test)


def judged(slots, row, build, sims):
    with slots.slot():
        return judge(row, build, sims)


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
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="mutants run side by side")
    args = parser.parse_args()
    # SIM_RUN runs a unit testbench, SIM_TOP_RUN is the template of a top-level test
    sims = {"unit": os.environ["SIM_RUN"], "top": os.environ.get("SIM_TOP_RUN")}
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
    top_tests = load_tests()
    unknown = [row["id"] for row in selected if not is_unit_test(row["test"]) and row["test"] not in top_tests]
    if unknown:
        print("TABLE: %s name no unit test and no top-level test" % " ".join(unknown))
        sys.exit(1)
    if sims["top"] is None and any(not is_unit_test(row["test"]) for row in selected):
        print("TABLE: rows name top-level tests, and SIM_TOP_RUN gives no simulator template for them")
        sys.exit(1)
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        outcomes = list(pool.map(lambda row: judged(slots, row, args.build, sims), selected))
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
