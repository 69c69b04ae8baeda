#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test, which must fail, and the
proof of each row that the table calls equivalent."""
import argparse
import concurrent.futures
import csv
import os
import shlex
import shutil
import subprocess
import sys
import threading
import time

HERE = os.path.dirname(__file__)
sys.path.insert(0, os.path.join(HERE, "..", "scripts"))
from jobslots import JobSlots  # noqa: E402
from run_top import BUILDS, load_tests  # noqa: E402
TABLE = os.path.join(HERE, "mutants.tsv")
MAX_WAIVED = 2
TIME_LIMIT = 3600
ERROR_LIMIT = 50
PROOF_BUILD = "build/eqy"  # the proof files read the mutated copy from here


def run(command, log, time_limit=TIME_LIMIT):
    """Run a command into a log and give its exit code, or None when it ran past its time limit.
    A test that has reported ERROR_LIMIT errors has failed, so it is stopped there: a mutant can
    make a checker fire every cycle and the log grow without end."""
    errors = 0
    expired = threading.Event()
    with open(log, "w") as handle:
        process = subprocess.Popen(command, shell=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace", start_new_session=True)

        def expire():
            expired.set()
            stop(process)

        timer = threading.Timer(time_limit, expire)
        timer.daemon = True
        timer.start()
        try:
            for line in process.stdout:
                handle.write(line)
                if line.startswith(("ERROR", "FATAL", "%Error")):
                    errors += 1
                    if errors >= ERROR_LIMIT:
                        handle.write("mutant run stopped after %d errors\n" % errors)
                        stop(process)
                        break
            process.wait()
        finally:
            timer.cancel()
        if expired.is_set():
            handle.write("mutant run stopped after %d s\n" % time_limit)
            return None
    return 1 if errors >= ERROR_LIMIT else process.returncode


def stop(process):
    """Kill every process of the run's session. eqy puts its yosys runs in process groups of their
    own, which a kill of the run's group alone would leave running."""
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open("/proc/%s/stat" % entry) as handle:
                session = int(handle.read().rsplit(")", 1)[1].split()[3])
            if session == process.pid:
                os.kill(int(entry), 9)
        except (OSError, ValueError, IndexError):
            pass


def apply(row, work):
    """Copy the RTL into work and change the row's line there; False when the line is gone."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", os.path.join(work, "rtl"))
    target = os.path.join(work, row["file"])
    lines = open(target).read().split("\n")
    drawn = int(row["line"]) - 1
    # Edits above a drawn line move it: the nearest line with the same text is the one drawn
    places = [index for index, text in enumerate(lines) if text.strip() == row["old"]]
    if not places:
        return False
    number = min(places, key=lambda index: abs(index - drawn))
    lines[number] = lines[number].replace(row["old"], row["new"])
    open(target, "w").write("\n".join(lines))
    return True


def gone(row):
    return ("GONE", "GONE %s %s:%s" % (row["id"], row["file"], row["line"]))


def survived(row):
    return ("SURVIVED", "SURVIVED %s %s:%s  %s  ->  %s" % (row["id"], row["file"], row["line"], row["old"],
                                                          row["new"]))


def judge(row, build, sims):
    work = os.path.join(build, row["id"])
    if not apply(row, work):
        return gone(row)
    test = row["test"]
    if not is_unit_test(test):
        return judge_top(row, work, test, sims["top"])
    flist = os.path.join(work, "test.f")
    copy_list(os.path.join("dv/unit", test, "test.f"), flist, work)
    base = "%s -f %s --top tb_%s --seed 1 +seed=1" % (sims["unit"], flist, test)
    code = run(base + " --lint-only", os.path.join(work, "build.log"))
    if code != 0:
        return timed_out(row, "build") if code is None else ("NOBUILD", "NOBUILD %s" % row["id"])
    log = os.path.join(work, "test.log")
    code = run(base, log)
    if code is None:
        return timed_out(row, test)
    if code == 0 and ("PASS tb_%s" % test) in open(log).read():
        return survived(row)
    return ("KILLED", "KILLED %s by %s" % (row["id"], test))


def timed_out(row, what):
    return ("TIMEOUT", "TIMEOUT %s, its %s ran out of time" % (row["id"], what))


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
               "--build-dir %s" % (shlex.quote(template), sys.executable, test, flist, TIME_LIMIT,
                                    os.path.join(work, "top")))
    log = os.path.join(work, "test.log")
    # The simulation has its own limit in run_top.py, and the build comes on top of it
    code = run(command, log, 2 * TIME_LIMIT)
    if code is None or (code == 2 and "simulation ran past" in open(log).read()):
        return timed_out(row, test)
    if code == 0 and any(line.startswith("PASS %s (" % test) for line in open(log)):
        return survived(row)
    if code == 2:
        return ("NOBUILD", "NOBUILD %s" % row["id"])
    return ("KILLED", "KILLED %s by %s" % (row["id"], test))


def prove(row, proof):
    """Prove the row's mutant equivalent to the RTL with its eqy file."""
    work = os.path.join(PROOF_BUILD, row["id"])
    if not apply(row, work):
        return gone(row)
    name = os.path.relpath(proof)
    problem = misfit(row, proof, work)
    if problem is not None:
        return ("NOT PROVED", "NOT PROVED %s: %s %s" % (row["id"], name, problem))
    if shutil.which("eqy") is None:
        return ("NOT PROVED", "NOT PROVED %s: eqy not found" % row["id"])
    log = os.path.join(work, "eqy.log")
    start = time.time()
    code = run("eqy -f -j 1 -d %s %s" % (shlex.quote(os.path.join(work, "proof")), shlex.quote(proof)), log)
    took = time.time() - start
    if code == 0 and os.path.isfile(os.path.join(work, "proof", "PASS")):
        return ("PROVED", "proved by %s in %.0f s" % (name, took))
    if code is None:
        return ("TIMEOUT", "TIMEOUT %s: %s ran past %d s, log in %s" % (row["id"], name, TIME_LIMIT, log))
    return ("NOT PROVED", "NOT PROVED %s: %s failed with exit %d, log in %s" % (row["id"], name, code, log))


def misfit(row, proof, work):
    """A proof that reads the row's file only as a black box, or not at all, says nothing of the
    mutant, so both sides must read that file in full: gold the original, gate the mutated copy."""
    reads = {}
    section = None
    for line in open(proof):
        words = line.split()
        if words and words[0].startswith("["):
            section = line.strip()
        elif words and words[0] == "read_verilog" and "-lib" not in words:
            reads.setdefault(section, set()).update(words[1:])
    if row["file"] not in reads.get("[gold]", ()):
        return "does not read %s on its gold side" % row["file"]
    if os.path.join(work, row["file"]) not in reads.get("[gate]", ()):
        return "does not read %s on its gate side" % os.path.join(work, row["file"])
    return None


def proof_file(row, table):
    """The eqy file of an equivalent verdict, named from the table's folder."""
    return os.path.join(os.path.dirname(table), row["verdict"][len("equivalent "):])


def verdict_problem(row, table):
    verdict = row.get("verdict")
    if not verdict or verdict == "test":
        return None
    if verdict.startswith("equivalent "):
        proof = proof_file(row, table)
        return None if os.path.isfile(proof) else "proof %s missing" % proof
    if verdict.startswith("waived: ") and verdict[len("waived: "):].strip():
        return None
    return "unknown verdict '%s'" % verdict


def settle(row, outcome, proof):
    """Weigh an outcome and the row's proof against its verdict. Gives the row's state, its line
    and whether the run fails."""
    kind, line = outcome
    verdict = row.get("verdict") or ""
    equivalent = verdict.startswith("equivalent")
    if proof is not None and proof[0] in ("TIMEOUT", "ERROR"):
        return proof[0], proof[1], True
    if kind == "KILLED":
        if equivalent:
            return kind, "%s, but its verdict is %s" % (line, verdict), True
        return kind, line, False
    if kind == "NOBUILD" and proof is not None:
        return kind, "%s, %s" % (line, proof[1]), False
    if kind in ("GONE", "NOBUILD"):
        return kind, line, False
    if kind != "SURVIVED":
        return kind, line, True
    if equivalent:
        if proof[0] == "PROVED":
            return "EQUIVALENT", "EQUIVALENT %s, %s" % (row["id"], proof[1]), False
        return kind, "%s, %s" % (line, proof[1]), True
    if verdict.startswith("waived"):
        return "WAIVED", "WAIVED %s, %s" % (row["id"], verdict[len("waived: "):]), False
    return kind, line, True


def guarded(slots, task, row):
    with slots.slot():
        try:
            return task(row)
        except Exception as error:
            return ("ERROR", "ERROR %s: %s" % (row["id"], error))


def names(ids):
    return " ".join(ids) if ids else "none"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--table", default=TABLE, help="mutant table; proof files are named from its folder")
    parser.add_argument("--units", default="", help="units whose own tests pass; others are not run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count(), help="mutants and proofs run side by side")
    args = parser.parse_args()
    # SIM_RUN runs a unit testbench, SIM_TOP_RUN is the template of a top-level test
    sims = {"unit": os.environ["SIM_RUN"], "top": os.environ.get("SIM_TOP_RUN")}
    units = set(args.units.split())

    # TABLE CHECKS
    with open(args.table) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    bad = [(row["id"], verdict_problem(row, args.table)) for row in rows if verdict_problem(row, args.table)]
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

    # RUNS AND PROOFS
    # Every equivalent row is proved whatever its test gives. The proofs are the longest jobs, so
    # they start first.
    equivalent = [row for row in selected if row["verdict"].startswith("equivalent")]
    tasks = [(lambda row: prove(row, proof_file(row, args.table)), row) for row in equivalent]
    tasks += [(lambda row: judge(row, args.build, sims), row) for row in selected]
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(lambda task: guarded(slots, *task), tasks))
    proofs = {row["id"]: result for row, result in zip(equivalent, results)}
    outcomes = results[len(equivalent):]

    # OUTCOMES
    states = {}
    failing = []
    for row, outcome in zip(selected, outcomes):
        state, line, fails = settle(row, outcome, proofs.get(row["id"]))
        states.setdefault(state, []).append(row["id"])
        if fails:
            failing.append(row["id"])
        print(line)

    # SUMMARY, its count line last so that it ends the log
    count = {state: len(states.get(state, [])) for state in ("KILLED", "EQUIVALENT", "WAIVED", "GONE", "SURVIVED")}
    print("proved: %s, waived: %s, gone: %s, not built: %s, timed out: %s"
          % (names(states.get("EQUIVALENT")), names(states.get("WAIVED")), names(states.get("GONE")),
             names(states.get("NOBUILD")), names(states.get("TIMEOUT"))))
    if failing:
        print("mutants failed: %s" % " ".join(failing))
    print("mutants: %d killed, %d proved, %d waived, %d gone, %d surviving, %d not built, timed out or not run, "
          "of %d rows" % (count["KILLED"], count["EQUIVALENT"], count["WAIVED"], count["GONE"], count["SURVIVED"],
                          len(selected) - sum(count.values()), len(selected)))
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
