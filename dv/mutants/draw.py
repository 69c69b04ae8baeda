#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table."""
import argparse
import csv
import os
import re
import subprocess

TABLE = os.path.join(os.path.dirname(__file__), "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "verdict"]

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r">=", ">"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"1'b1;", "1'b0;"),
    (r"1'b0;", "1'b1;"),
    (r"if \(", "if (!"),
    (r"(?<![!\w'])(\w+) \? ", "1'b0 ? "),  # a bare select of ?: held low
]

NET = re.compile(r"^\s*wire\b[^;]*=")  # a net declared with its value
SKIP = re.compile(r"^\s*(//|`|for \(|module|endmodule|input|output|parameter|localparam|wire|reg|integer|genvar|end(?!\s+else\s+if\b)|begin|case|default|assign\s+\w+\s*=\s*\w+;)")


def added_lines(path, revision):
    """Line numbers of path that are new or changed since revision."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--", path], capture_output=True, text=True,
                          check=True).stdout
    lines = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        lines.update(range(start, start + count))
    return lines


def candidates(path, first=1, last=None, only=None, nets=False):
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if number < first or (last is not None and number > last):
                continue
            if only is not None and number not in only:
                continue
            if SKIP.match(text) and not (nets and NET.match(text)):
                continue
            for pattern, replacement in OPERATORS:
                if re.search(pattern, text):
                    rows.append((number, text.rstrip("\n"), pattern, replacement))
                    break
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--kind", required=True, choices=["control", "data"])
    parser.add_argument("--test", required=True)
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--lines", help="FIRST-LAST: draw only from these lines of each file, for new code")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("--nets", action="store_true", help="draw from nets declared with their value as well")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    first, last = 1, None
    if args.lines:
        first, last = (int(bound) for bound in args.lines.split("-"))

    pool = []
    for path in args.files:
        only = added_lines(path, args.since) if args.since else None
        for number, text, pattern, replacement in candidates(path, first, last, only, args.nets):
            pool.append((path, number, text, pattern, replacement))
    listing = "\n".join(str(index) for index in range(len(pool))) + "\n"
    drawn = subprocess.run(["shuf", "-n", str(args.count)], input=listing, capture_output=True,
                           text=True, check=True).stdout.split()

    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    next_id = 1 + max([int(row["id"][1:]) for row in existing] or [0])
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        if not existing:
            writer.writeheader()
        for index in drawn:
            path, number, text, pattern, replacement = pool[int(index)]
            new_text = re.sub(pattern, replacement, text, count=1)
            writer.writerow({"id": "M%02d" % next_id, "unit": args.unit, "kind": args.kind, "file": path,
                             "line": number, "old": text.strip(), "new": new_text.strip(), "test": args.test,
                             "verdict": "test"})
            next_id += 1


if __name__ == "__main__":
    main()
