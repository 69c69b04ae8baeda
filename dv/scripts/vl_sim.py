#!/usr/bin/env python3

import argparse
import fcntl
import hashlib
import pathlib
import re
import shlex
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]

# Warnings are for make lint. Here only errors stop a build.
FLAGS = ["--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
         "-Wno-MULTIDRIVEN", "--x-assign", "unique", "--x-initial", "unique"]
# The compiler's -Os, Verilator's default, took ten times as long as -O1 on these testbenches.
COMPILE_FLAGS = ["-MAKEFLAGS", "OPT_FAST=-O1 OPT_GLOBAL=-O1"]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user", str(ROOT / "dv" / "scripts" / "coverage.vlt")]
SOURCE_SUFFIXES = {".v", ".sv", ".svh", ".vh", ".c", ".h", ".f"}


def list_files(filelist, seen=None):
    """Every file a file list names, nested lists included, and every source in its include folders."""
    seen = set() if seen is None else seen
    files = []
    for raw in filelist.read_text().split():
        if raw.startswith("+incdir+"):
            for folder in raw[len("+incdir+"):].split("+"):
                path = ROOT / folder
                if path.is_dir():
                    files += sorted(p for p in path.iterdir() if p.suffix in SOURCE_SUFFIXES)
        elif raw.startswith("+") or raw == "-f":
            continue
        else:
            path = ROOT / raw
            if path in seen:
                continue
            seen.add(path)
            if path.suffix == ".f":
                files.append(path)
                files += list_files(path, seen)
            elif path.exists():
                files.append(path)
            else:
                sys.exit(f"vl_sim: {raw} in {filelist} does not exist")
    return files


def expand(filelist):
    """File list tokens with nested lists opened, since every build runs in its own folder."""
    tokens = []
    words = filelist.read_text().split()
    index = 0
    while index < len(words):
        word = words[index]
        if word == "-f":
            tokens += expand(ROOT / words[index + 1])
            index += 2
            continue
        tokens.append(word)
        index += 1
    return tokens


# An awaited call whose argument picks a string with ?: (Verilator's bound check of an indexed string
# array) compiles to a coroutine that frees the chosen temporary twice and crashes the run later.
AWAIT = re.compile(r"co_await[^;]*;")


def awaited_string_choices(folder):
    found = []
    for path in sorted(folder.glob("*.cpp")):
        text = path.read_text(errors="replace")
        for match in AWAIT.finditer(text):
            if "?" in match.group(0) and ': ""s' in match.group(0):
                found.append(f"{path.name}:{text.count(chr(10), 0, match.start()) + 1}")
    return found


def build(args, extra):
    filelist = ROOT / args.filelist
    digest = hashlib.sha256()
    digest.update(" ".join([args.top] + FLAGS + COMPILE_FLAGS + extra).encode())
    digest.update(" ".join(expand(filelist)).encode())
    for path in sorted(set(list_files(filelist))):
        digest.update(str(path.relative_to(ROOT)).encode())
        digest.update(path.read_bytes())
    key = f"{args.top}_{digest.hexdigest()[:12]}"
    folder = ROOT / args.build_dir / key
    folder.mkdir(parents=True, exist_ok=True)
    binary = folder / "sim"
    with open(folder / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if binary.exists():
            return binary
        sources = []
        for token in expand(filelist):
            if token.startswith("+incdir+"):
                sources.append("+incdir+" + "+".join(str(ROOT / d) for d in token[8:].split("+")))
            elif token.startswith("+"):
                sources.append(token)
            else:
                sources.append(str(ROOT / token))
        command = (["verilator"] + FLAGS + COMPILE_FLAGS + extra + ["--top-module", args.top, "-Mdir", str(folder),
                    "-o", "sim", "-j", str(args.build_jobs), "-CFLAGS", f"-I{ROOT}"] + sources)
        with open(folder / "build.log", "w") as log:
            log.write(" ".join(shlex.quote(word) for word in command) + "\n")
            log.flush()
            start = time.time()
            result = subprocess.run(command, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
            log.write(f"vl_sim: build took {time.time() - start:.0f} s\n")
        if result.returncode != 0 or not binary.exists():
            print((folder / "build.log").read_text()[-4000:])
            print(f"vl_sim: build of {args.top} failed, log in {folder / 'build.log'}")
            return None
        hazards = awaited_string_choices(folder)
        if hazards:
            binary.unlink()
            for place in hazards:
                print(f"vl_sim: {place}: an indexed string is passed to a task that waits, which "
                      "the compiled coroutine frees twice. Copy it into a variable first.")
            return None
    return binary


def main():
    parser = argparse.ArgumentParser(
        description="Builds a testbench with Verilator once per set of sources and runs it.")
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--build-dir", default="build/verilator")
    parser.add_argument("--build-jobs", type=int, default=2)
    parser.add_argument("--coverage", help="coverage data file, written at the end of the run")
    parser.add_argument("--coverage-by-outdir", action="store_true",
                        help="write coverage.dat in the folder above the run's +outdir")
    parser.add_argument("--vflag", action="append", default=[],
                        help="extra Verilator option, for example -GINTER=0")
    parser.add_argument("plusargs", nargs=argparse.REMAINDER)
    args = parser.parse_args()

    if args.coverage_by_outdir:
        outdirs = [word[len("+outdir="):] for word in args.plusargs if word.startswith("+outdir=")]
        if not outdirs:
            print("vl_sim: --coverage-by-outdir needs +outdir")
            return 2
        args.coverage = str(pathlib.Path(outdirs[0]).parent / "coverage.dat")
    extra = list(args.vflag) + (COVERAGE_FLAGS if args.coverage else [])
    binary = build(args, extra)
    if binary is None:
        return 2
    if "+build_only" in args.plusargs:
        print("vl_sim: build ready")
        return 0
    # random start state from the seed: every variable without a reset value gets a random value
    command = [str(binary), "+verilator+rand+reset+2", f"+verilator+seed+{args.seed}"]
    if args.coverage:
        coverage = ROOT / args.coverage
        coverage.parent.mkdir(parents=True, exist_ok=True)
        if coverage.exists():
            coverage.unlink()
        command.append(f"+verilator+coverage+file+{coverage}")
    command += [word for word in args.plusargs if word != "--"]
    sys.stdout.flush()
    return subprocess.run(command, cwd=ROOT).returncode


if __name__ == "__main__":
    sys.exit(main())
