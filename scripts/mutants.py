#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import csv
import hashlib
import os
import re
import shutil
import subprocess
import sys

UNITS = ["cmd", "seq", "bt", "kvf", "deq", "score", "wgt", "out", "mrg"]
TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "result"]

# Control lines: handshakes, state, counters, pointers, tags and markers.
CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|cnt|ptr|tag|abort|credit|pop|push|kind|last|"
    r"busy|pend|free|grant|req|done|outst|empty|full")

# Fault operators, tried in a fixed order rotated by the line's hash.
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (" < ", " <= "),
    (" > ", " >= "),
    (" <= ", " < "),
    (" >= ", " > "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" & ", " | "),
    (" | ", " & "),
    ("^", "&"),
]


def candidate_lines(path):
    lines = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            code = text.split("//")[0].strip()
            if not code or code.startswith(("`", "input", "output", "wire ", "reg ",
                                             "localparam", "parameter", "module",
                                             "end", "begin", "case", "default")):
                continue
            if not any(old in code for old, _ in OPERATORS):
                continue
            lines.append((number, text.rstrip("\n")))
    return lines


def mutate(text):
    digest = int(hashlib.sha1(text.encode()).hexdigest(), 16)
    start = digest % len(OPERATORS)
    code, sep, comment = text.partition("//")
    for step in range(len(OPERATORS)):
        old, new = OPERATORS[(start + step) % len(OPERATORS)]
        if old in code and not (old == " < " and "<=" in code and " < " not in code):
            # Nonblocking assignments are not comparisons.
            if old == " <= " and re.match(r"^\s*[\w\[\]:+\-\s]+\s<=\s", code):
                continue
            return code.replace(old, new, 1) + sep + comment
    return None


def unit_files(unit):
    folder = os.path.join("rtl", unit)
    return sorted(os.path.join(folder, name) for name in os.listdir(folder)
                  if name.endswith(".v"))


def draw(args):
    if os.path.exists(TABLE) and not args.add:
        sys.exit("mutants: the table exists; later draws only add rows (--add)")
    pools = {"control": [], "data": []}
    for unit in UNITS:
        for path in unit_files(unit):
            for number, text in candidate_lines(path):
                kind = "control" if CONTROL_WORDS.search(text) else "data"
                pools[kind].append(f"{unit}\t{path}\t{number}")
    rows = []
    for kind, count in (("control", args.count // 2), ("data", args.count - args.count // 2)):
        source = "\n".join(pools[kind]) + "\n"
        random_source = f"<(openssl enc -aes-256-ctr -pass pass:{args.seed}{kind} " \
                        "-nosalt </dev/zero 2>/dev/null)"
        picked = subprocess.run(
            ["bash", "-c", f"shuf -n {count} --random-source={random_source}"],
            input=source, capture_output=True, text=True, check=True).stdout.split("\n")
        for entry in filter(None, picked):
            unit, path, number = entry.split("\t")
            text = open(path).read().split("\n")[int(number) - 1]
            rows.append({"unit": unit, "file": path, "line": number, "class": kind,
                         "old": text.strip(), "new": mutate(text).strip(),
                         "test": "", "result": "not run"})
    existing = read_table() if args.add else []
    for index, row in enumerate(rows, len(existing) + 1):
        row["id"] = f"M{index:02d}"
    write_table(existing + rows)


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


def write_table(rows):
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, "
                     "never to the product.\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.only or row["id"] in args.only]
    failures = 0
    for row in selected:
        if not row["test"]:
            print(f"{row['id']} no test assigned")
            failures += 1
            continue
        copy = os.path.join(args.build, row["id"])
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(copy, row["file"])
        lines = open(target).read().split("\n")
        index = int(row["line"]) - 1
        if lines[index].strip() != row["old"]:
            print(f"{row['id']} line gone")
            row["result"] = "line gone"
            continue
        lines[index] = lines[index].replace(row["old"], row["new"])
        open(target, "w").write("\n".join(lines))
        status = subprocess.run(["make", "-C", copy] + row["test"].split(),
                                capture_output=True, text=True)
        killed = status.returncode != 0
        row["result"] = "killed" if killed else "survived"
        failures += 0 if killed else 1
        print(f"{row['id']} {row['result']}")
    if args.update:
        write_table(rows)
    print(f"{len(selected) - failures} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="hollyhock")
    draw_parser.add_argument("--add", action="store_true")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--update", action="store_true")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
