#!/usr/bin/env python3

import argparse
import concurrent.futures
import io
import json
import os
import pathlib
import shlex
import subprocess
import sys
import tempfile
import threading
import time

from jobslots import JobSlots

ROOT = pathlib.Path(__file__).resolve().parents[2]
TESTS = ROOT / "dv" / "tests" / "top_tests.json"
CASES = ROOT / "dv" / "tests" / "cases"
TIMES = ROOT / "dv" / "tests" / "top_times.txt"
TB_LIST = ROOT / "dv" / "tb" / "tb_top.f"
TB_MODEL_LIST = ROOT / "dv" / "tb" / "tb_top_model.f"
SELFTEST_LIST = ROOT / "dv" / "tb" / "selftest.f"
SELFTEST_CLIP = "testsrc_100x60"
NOT_RUN = 2
# shipped builds: file list and the testbench define that sets the parameters
BUILDS = {
    "default": ("rtl/gv_venc.f", None),
    "intra": ("rtl/gv_venc_intra.f", "GV_TB_INTRA"),
    "single": ("rtl/gv_venc.f", "GV_TB_SINGLE"),
}


# Output of a test run in a suite is collected per thread and printed whole, and so is the
# processor time of the programs it ran.
OUTPUT = threading.local()


def say(*parts, end="\n"):
    text = " ".join(str(part) for part in parts) + end
    buffer = getattr(OUTPUT, "buffer", None)
    if buffer is None:
        sys.stdout.write(text)
    else:
        buffer.write(text)


# The processor time is read from each child's own wait4, because the process-wide count of
# children would mix the runs that a suite has side by side.
def call(command, stdout=None, timeout=None):
    capture = stdout is None
    with tempfile.TemporaryFile() as scratch:
        process = subprocess.Popen(command, cwd=ROOT, stdout=scratch if capture else stdout,
                                   stderr=subprocess.STDOUT)
        expired = threading.Event()

        def expire():
            expired.set()
            process.kill()

        timer = threading.Timer(timeout, expire) if timeout else None
        if timer:
            timer.start()
        _, status, usage = os.wait4(process.pid, 0)
        if timer:
            timer.cancel()
        process.returncode = os.waitstatus_to_exitcode(status)
        OUTPUT.cpu = getattr(OUTPUT, "cpu", 0.0) + usage.ru_utime + usage.ru_stime
        text = ""
        if capture:
            scratch.seek(0)
            text = scratch.read().decode(errors="replace")
    return process.returncode, text, expired.is_set()


def load_tests():
    return {test["name"]: test for test in json.loads(TESTS.read_text())["tests"]}


def make_clips(test, clip_dir):
    clips = []
    clip_dir.mkdir(parents=True, exist_ok=True)
    for name in test["clips"]:
        recipe_path = CASES / f"{name}.json"
        recipe = json.loads(recipe_path.read_text())
        out = clip_dir / f"{name}.nv12"
        stamp = clip_dir / f"{name}.recipe"
        if not out.exists() or not stamp.exists() or stamp.read_text() != recipe_path.read_text():
            code, text, _ = call([sys.executable, str(ROOT / "dv" / "scripts" / "make_clip.py"),
                                  str(recipe_path), str(out)])
            if code != 0:
                raise RuntimeError(f"clip {name} could not be made:\n{text}")
            stamp.write_text(recipe_path.read_text())
        clips.append((out, recipe["width"], recipe["height"], recipe["frames"]))
    return clips


def simulate(command, log_path, top, test, timeout):
    start = time.time()
    with open(log_path, "w") as log:
        code, _, expired = call(shlex.split(command), stdout=log, timeout=timeout)
    if expired:
        say(f"FAIL: simulation ran past {timeout} s, log in {log_path}")
        return NOT_RUN, time.time() - start
    elapsed = time.time() - start
    text = log_path.read_text(errors="replace")
    if code == 0 and f"PASS {top} {test}".strip() in text.splitlines():
        return 0, elapsed
    tail = "\n".join(line for line in text.splitlines()
                     if "ERROR" in line or "FATAL" in line or "FAIL" in line or "error" in line)
    say(tail[-3000:])
    say(f"FAIL: simulation exit {code} after {elapsed:.0f} s, log in {log_path}")
    # a testbench that never printed its start line did not build or start
    started = any(line.startswith(f"{top}: ") for line in text.splitlines())
    return (1 if started else NOT_RUN), elapsed


def bound_module(path):
    for line in path.read_text().splitlines():
        fields = line.split()
        if len(fields) >= 2 and fields[0] == "bind":
            return fields[1]
    return None


def sim_template(args):
    template = args.sim_cmd or os.environ.get("SIM_RUN")
    if not template or "{filelist}" not in template or "{plusargs}" not in template:
        say("FAIL: the simulator command (--sim-cmd or SIM_RUN) must be a template with "
              "{filelist}, {top}, {seed} and {plusargs}")
        return None
    return template


def run_selftest(args):
    template = sim_template(args)
    if template is None:
        return NOT_RUN
    build = ROOT / args.build_dir / f"selftest_s{args.seed}"
    outdir = build / "out"
    outdir.mkdir(parents=True, exist_ok=True)
    for old in outdir.iterdir():
        old.unlink()
    (path, width, height, frames), = make_clips({"clips": [SELFTEST_CLIP]},
                                                 ROOT / args.build_dir / "clips")
    fixture = build / "fixture"
    code, text, _ = call([sys.executable, str(ROOT / "dv" / "scripts" / "make_board_fixture.py"),
                          str(path), str(width), str(height), str(frames), str(fixture)])
    if code != 0:
        say(text, end="")
        say("FAIL: the self-test fixture could not be made")
        return NOT_RUN
    plusargs = [f"+seed={args.seed}", f"+fixture={fixture.relative_to(ROOT)}",
                f"+outdir={outdir.relative_to(ROOT)}"]
    command = template.format(filelist=SELFTEST_LIST.relative_to(ROOT), top="tb_selftest",
                              seed=args.seed, plusargs=" ".join(plusargs))
    say(f"run_top: self-test seed {args.seed}")
    status, elapsed = simulate(command, build / "sim.log", "tb_selftest", "", args.timeout)
    if status != 0:
        return status
    check = [sys.executable, str(ROOT / "dv" / "scripts" / "check_streams.py"), str(outdir),
             "--clip", f"0={path}:{width}:{height}:{frames}", "--psnr-floor", "30"]
    code, text, _ = call(check)
    say(text, end="")
    if code != 0:
        say("FAIL: stream check of the self-test")
        return 1
    say(f"PASS selftest ({elapsed:.0f} s of simulation)")
    return 0


def write_filelist(args, build_name, compare, filelist):
    """File list of a top-level run of one build, or None when its RTL list is missing."""
    list_name, build_define = BUILDS[build_name]
    rtl_list = ROOT / (args.rtl_list or list_name)
    if not rtl_list.exists():
        say(f"FAIL: RTL file list {args.rtl_list} missing")
        return None
    tb_list = TB_MODEL_LIST if (compare or args.model_build) else TB_LIST
    # every bound checker of a module in the build goes in, so that the run has
    # the design's assertions on; a netlist has no modules to bind them to
    modules = {pathlib.Path(line.strip()).stem for line in rtl_list.read_text().splitlines()
               if line.strip().endswith(".v")}
    checkers = [] if args.netlist else [path for path in sorted((ROOT / "rtl" / "chk").glob("gv_*_chk.sv"))
                                        if bound_module(path) in modules]
    filelist.parent.mkdir(parents=True, exist_ok=True)
    filelist.write_text((f"+define+{build_define}\n" if build_define else "")
                        + ("+define+GV_NETLIST\n" if args.netlist else "")
                        + f"-f {rtl_list.relative_to(ROOT)}\n"
                        + "".join(f"{path.relative_to(ROOT)}\n" for path in checkers)
                        + f"-f {tb_list.relative_to(ROOT)}\n")
    return filelist


def run(args):
    tests = load_tests()
    if args.test not in tests:
        say(f"FAIL: unknown test {args.test}")
        return NOT_RUN
    test = tests[args.test]
    template = sim_template(args)
    if template is None:
        return NOT_RUN
    build_name = test.get("build", "default")
    if build_name not in BUILDS:
        say(f"FAIL: {args.test} names an unknown build {build_name}")
        return NOT_RUN
    # a test with a seed of its own runs with it, so the suite keeps fixed seeds
    seed = test.get("seed", args.seed)
    build = ROOT / args.build_dir / f"{args.test}_s{seed}"
    outdir = build / "out"
    outdir.mkdir(parents=True, exist_ok=True)
    for old in outdir.iterdir():
        old.unlink()
    clips = make_clips(test, ROOT / args.build_dir / "clips")

    compare = args.model or test.get("model")
    filelist = write_filelist(args, build_name, compare, build / "run.f")
    if filelist is None:
        return NOT_RUN
    # an entry may run another entry's test under a name of its own, at a seed of its own
    task = test.get("task", args.test)
    plusargs = [f"+test={task}", f"+seed={seed}",
                f"+outdir={outdir.relative_to(ROOT)}",
                f"+max_cycles={test.get('max_cycles', 6000000)}"]
    if "profile" in test:
        plusargs.append(f"+profile={test['profile']}")
    if args.model_build and not compare:
        plusargs.append("+no_model")
    for stream, (path, width, height, frames) in enumerate(clips):
        plusargs += [f"+clip{stream}={path.relative_to(ROOT)}", f"+clip{stream}_w={width}",
                     f"+clip{stream}_h={height}", f"+clip{stream}_frames={frames}"]
    command = template.format(filelist=filelist.relative_to(ROOT), top="tb_top",
                                  seed=seed, plusargs=" ".join(plusargs))

    say(f"run_top: {args.test} seed {seed} build {build_name}")
    status, elapsed = simulate(command, build / "sim.log", "tb_top", task, args.timeout)
    if status != 0:
        return status

    check = [sys.executable, str(ROOT / "dv" / "scripts" / "check_streams.py"), str(outdir)]
    for stream, (path, width, height, frames) in enumerate(clips):
        check += ["--clip", f"{stream}={path}:{width}:{height}:{frames}"]
    if "psnr_floor" in test:
        check += ["--psnr-floor", str(test["psnr_floor"])]
    code, text, _ = call(check)
    say(text, end="")
    if code != 0:
        say(f"FAIL: stream check of {args.test}")
        return 1
    code, text, _ = call([sys.executable, str(ROOT / "dv" / "scripts" / "check_headers.py"),
                          str(outdir)])
    say(text, end="")
    if code != 0:
        say(f"FAIL: header check of {args.test}")
        return 1
    if test.get("mb_qp"):
        code, text, _ = call([sys.executable, str(ROOT / "dv" / "scripts" / "check_mb_qp.py"),
                              str(outdir)])
        say(text, end="")
        if code != 0:
            say(f"FAIL: macroblock QP check of {args.test}")
            return 1
    say(f"PASS {args.test} ({elapsed:.0f} s of simulation)")
    return 0


def run_slotted(slots, function, args):
    with slots.slot():
        return run_quiet(function, args)


def run_quiet(function, args):
    OUTPUT.buffer = io.StringIO()
    OUTPUT.cpu = 0.0
    start = time.time()
    try:
        code = function(args)
    finally:
        text = OUTPUT.buffer.getvalue()
        OUTPUT.buffer = None
    return code, text, time.time() - start, OUTPUT.cpu


# Processor seconds of each run from the last full suite, kept in the repository so that the
# longest runs start first. A run without a figure is taken as the longest.
def load_times(path):
    times = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2 and not line.startswith("#"):
                times[fields[0]] = float(fields[1])
    return times


def write_times(path, timings):
    tests = load_tests()
    kept = {name: (0, cpu) for name, cpu in load_times(path).items()
            if name in tests or name == "selftest"}
    timings = {**kept, **timings}
    lines = ["# Processor seconds of each run of the regression and known-issues suites, longest",
             "# first, written by make top_times. The test runner starts the longest runs first.",
             *(f"{name} {cpu:.0f}" for name, (_, cpu) in
               sorted(timings.items(), key=lambda item: -item[1][1]))]
    path.write_text("\n".join(lines) + "\n")


# A suite's tests share one simulator build each, which every test but the first would wait for
# on its own clock. With --prebuild the builds are made first, under a limit of their own.
def prebuild(args, tests, names):
    template = sim_template(args)
    if template is None:
        return False
    kinds = sorted({(tests[name].get("build", "default"), bool(args.model or tests[name].get("model")
                                                               or args.model_build))
                    for name in names})

    def build_one(kind):
        build_name, model = kind
        folder = ROOT / args.build_dir / f"prebuild_{build_name}{'_model' if model else ''}"
        filelist = write_filelist(args, build_name, model, folder / "run.f")
        if filelist is None:
            return False
        plusargs = f"+outdir={(folder / 'out').relative_to(ROOT)} +build_only"
        command = template.format(filelist=filelist.relative_to(ROOT), top="tb_top", seed=args.seed,
                                  plusargs=plusargs)
        start = time.time()
        with open(folder / "build.log", "w") as log:
            code, _, expired = call(shlex.split(command), stdout=log, timeout=args.build_timeout)
        text = (folder / "build.log").read_text(errors="replace")
        ready = code == 0 and not expired and "vl_sim: build ready" in text.splitlines()
        print(f"{'PASS' if ready else 'FAIL'}: build {build_name}{' with the model' if model else ''} "
              f"({time.time() - start:.0f} s wall{', past the limit' if expired else ''}), "
              f"log in {folder / 'build.log'}", flush=True)
        return ready

    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, min(args.jobs, len(kinds)))) as pool:
        return all(list(pool.map(build_one, kinds)))


# The regression suite fails on any failure. The known-issues suite reports
# each test and fails only when a test cannot be run (no build, no start, a
# time-out or a missing file list), and it names
# any test that now passes so that it can move to the regression suite.
# A test with a suite of its own (the throughput run) is in neither and is
# run by name only.
def run_suite(args):
    tests = load_tests()
    names = [name for name, test in tests.items()
             if "suite" not in test and ("known_issue" in test) == (args.suite == "known")
             and not (args.coverage and "no_coverage" in test)
             and not (args.list_build and test.get("build", "default") not in args.list_build)]
    make_clips({"clips": [SELFTEST_CLIP]}, ROOT / args.build_dir / "clips")
    for name in names:
        make_clips(tests[name], ROOT / args.build_dir / "clips")
    if args.prebuild and not prebuild(args, tests, names):
        print("FAIL: a simulator build of the suite failed, no test was run")
        return 1
    times = load_times(TIMES)
    jobs = [(name, argparse.Namespace(**{**vars(args), "test": name}), run) for name in names]
    if args.suite == "regression":
        selftest = ("selftest", argparse.Namespace(**{**vars(args), "test": None}), run_selftest)
        jobs.append(selftest)
    jobs.sort(key=lambda job: -times.get(job[0], float("inf")))
    results = {}
    timings = {}
    slots = JobSlots(args.jobs)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_slotted, slots, function, job_args): name
                   for name, job_args, function in jobs}
        for future in concurrent.futures.as_completed(futures):
            name = futures[future]
            code, text, wall, cpu = future.result()
            results[name] = code
            timings[name] = (wall, cpu)
            print(text, end="")
            print(f"{'PASS' if code == 0 else 'FAIL'}: {name} ({wall:.0f} s wall, "
                  f"{cpu:.0f} s processor)", flush=True)
    total = sum(cpu for _, cpu in timings.values())
    print(f"Runs by processor time (wall and processor seconds, {total:.0f} processor seconds in all):")
    for name, (wall, cpu) in sorted(timings.items(), key=lambda item: -item[1][1]):
        print(f"  {name:32s} {wall:6.0f} {cpu:7.0f}")
    if args.record_times:
        write_times(TIMES, timings)
    passed = sum(1 for code in results.values() if code == 0)
    failed = len(results) - passed
    if args.suite == "known":
        for name, code in sorted(results.items()):
            reason = tests[name]["known_issue"]
            state = "now passes, move it to the regression suite" if code == 0 else reason
            print(f"known issue {name}: {state}")
        not_run = sorted(name for name, code in results.items() if code == NOT_RUN)
        for name in not_run:
            print(f"FAIL: {name} could not be run")
        print(f"known issues: {passed} passed, {failed} failed")
        return 1 if not_run else 0
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not results else 0


def main():
    parser = argparse.ArgumentParser(
        description="Builds and runs one top-level test, then checks every stream it wrote.")
    parser.add_argument("--test", help="test name from dv/tests/top_tests.json")
    parser.add_argument("--selftest", action="store_true",
                        help="run the testbench self-test instead of a test")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sim-cmd", help="simulator command template, else $SIM_RUN; fields "
                        "{filelist}, {top}, {seed} and {plusargs}")
    parser.add_argument("--rtl-list", help="RTL file list, else the one of the test's build")
    parser.add_argument("--netlist", action="store_true",
                        help="the list names a synthesized netlist: no bound checkers")
    parser.add_argument("--model", action="store_true",
                        help="compare every DONE frame with the reference model")
    parser.add_argument("--model-build", action="store_true",
                        help="compile the reference model into every test, comparing only where a "
                        "test or --model asks, so that one build serves the whole suite")
    parser.add_argument("--build-dir", default="build/top")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds")
    parser.add_argument("--prebuild", action="store_true",
                        help="with --suite, build each simulator of the suite before the tests start "
                        "(the simulator must take +build_only)")
    parser.add_argument("--build-timeout", type=int, default=10800, help="seconds, for --prebuild")
    parser.add_argument("--suite", choices=["regression", "known"],
                        help="run a whole group of tests (the regression group with the self-test)")
    parser.add_argument("--jobs", type=int, default=1, help="tests run side by side")
    parser.add_argument("--record-times", action="store_true",
                        help="with --suite, write each run's processor time into "
                        f"{TIMES.relative_to(ROOT)}, which sets the order of later suites")
    parser.add_argument("--list", choices=["all", "regression", "known"],
                        help="print test names and exit")
    parser.add_argument("--coverage", action="store_true",
                        help="leave out the tests marked no_coverage, which Verilator cannot run")
    parser.add_argument("--list-runs", action="store_true",
                        help="with --list, print each run's folder name (test and seed)")
    parser.add_argument("--list-build", choices=sorted(BUILDS), action="append",
                        help="with --list or --suite, only the tests of this build (repeatable)")
    args = parser.parse_args()
    if args.list:
        for name, test in load_tests().items():
            known = "known_issue" in test
            if args.list_build and test.get("build", "default") not in args.list_build:
                continue
            if args.coverage and "no_coverage" in test:
                continue
            if args.list == "all" or ("suite" not in test and (args.list == "known") == known):
                print(f"{name}_s{test.get('seed', args.seed)}" if args.list_runs else name)
        return 0
    if args.suite:
        return run_suite(args)
    if not args.selftest and not args.test:
        parser.error("--test or --selftest is required")
    start = time.time()
    code = run_selftest(args) if args.selftest else run(args)
    print(f"run_top: {time.time() - start:.0f} s wall, {getattr(OUTPUT, 'cpu', 0.0):.0f} s processor")
    return code


if __name__ == "__main__":
    sys.exit(main())
