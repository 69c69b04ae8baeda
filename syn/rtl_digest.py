#!/usr/bin/env python3

import argparse
import hashlib
import re
import sys
from pathlib import Path

# Every module is named gv_ and sits in a file of its own name
MODULE_NAME = re.compile(r"\bgv_\w+\b")


def unit_files(filelist, top):
    """The RTL files of top and of every module it names, and every include file."""
    modules = {}
    includes = []
    for entry in Path(filelist).read_text().split():
        if entry.startswith("+incdir+"):
            includes += sorted(path for path in Path(entry[len("+incdir+"):]).iterdir() if path.is_file())
        elif entry.startswith(("+", "-")):
            raise ValueError(f"{filelist}: entry {entry} is not read here")
        else:
            modules[Path(entry).stem] = Path(entry)
    if top not in modules:
        raise ValueError(f"{filelist}: no file of module {top}")
    used = {top}
    queue = [top]
    while queue:
        text = modules[queue.pop()].read_text()
        for name in sorted(set(MODULE_NAME.findall(text))):
            if name in modules and name not in used:
                used.add(name)
                queue.append(name)
    return sorted(modules[name] for name in used) + includes


def digest(filelist, top):
    hash_ = hashlib.sha256()
    for path in unit_files(filelist, top):
        hash_.update(str(path).encode() + b"\0" + path.read_bytes() + b"\0")
    return hash_.hexdigest()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", action="store_true", help="print the files instead of the checksum")
    args = parser.parse_args()
    try:
        if args.list:
            print("\n".join(str(path) for path in unit_files(args.filelist, args.top)))
        else:
            print(digest(args.filelist, args.top))
    except (OSError, ValueError) as error:
        print(f"FAIL rtl_digest: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
