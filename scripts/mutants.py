#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants (deliberate test bugs)."""

import argparse
import concurrent.futures
import csv
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

UNITS = ["cmd", "seq", "bt", "kvf", "deq", "rope", "score", "logit", "wgt", "out", "mrg"]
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


def added_lines(path, base):
    """Numbers of the lines of path that the tree adds or changes against revision base."""
    diff = subprocess.run(["git", "diff", "-U0", base, "--", path], capture_output=True,
                          text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + count))
    return numbers


def candidate_lines(path, base=None):
    lines = []
    keep = None if base is None else added_lines(path, base)
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            if keep is not None and number not in keep:
                continue
            code = text.split("//")[0].strip()
            if not code or code.startswith(("`", "input", "output", "wire ", "reg ",
                                             "localparam", "parameter", "module",
                                             "end", "begin", "case", "default")):
                continue
            if mutate(text.rstrip("\n")) is None:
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
            # Nonblocking assignments are not comparisons, whatever their target's index.
            if old == " <= " and re.match(r"^\s*[\w\[\]{}:+\-*',\s]+\s<=\s", code):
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
    # A later draw never takes a line that the table already holds.
    taken = {(row["file"], row["line"]) for row in read_table()} if args.add else set()
    for unit in UNITS:
        for path in unit_files(unit):
            for number, text in candidate_lines(path, args.new_since):
                if (path, str(number)) in taken:
                    continue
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
    used = [int(row["id"][1:]) for row in existing] + [int(name[1:]) for name in left_rows()]
    first = max(used, default=0) + 1
    for index, row in enumerate(rows, first):
        row["id"] = f"M{index:02d}"
    write_table(existing + rows)


def read_table():
    with open(TABLE) as handle:
        return list(csv.DictReader((line for line in handle if not line.startswith("#")),
                                   delimiter="\t"))


# Rows that left the table keep their numbers, so that a number names one mutant only.
LEFT_PREFIX = "# Rows that left the table:"


def left_rows():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        for line in handle:
            if line.startswith(LEFT_PREFIX):
                return line[len(LEFT_PREFIX):].split()
    return []


def write_table(rows):
    left = left_rows()
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w", newline="") as handle:
        handle.write("# Deliberate test bugs: each row is applied to a copy of the tree, "
                     "never to the product.\n")
        if left:
            handle.write(f"{LEFT_PREFIX} {' '.join(left)}\n")
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


# Tests tried, in order, when a row has no catching test yet.
UNIT_TESTS = {
    "cmd": ["reg_access", "malformed_only", "tree_malformed", "tree_parse_edges", "cmpl_order",
            "ring_wrap", "irq", "quiesce", "reset_mid", "ring_errors", "decode_fp8", "drain",
            "watchdog", "random_faults"],
    "seq": ["decode_heads", "prefill", "window", "partition", "decode_fp8", "random_mix",
            "tree_random_g1", "tree_window", "tree_split", "tree_out_of_pool"],
    "bt": ["out_of_pool", "decode_fp8", "read_errors", "decode_heads", "dr4_late_bt_error"],
    "kvf": ["kvf_layouts", "kvf_interleave", "kvf_abort", "kvf_errors", "kvf_scales",
            "decode_fp8", "read_errors", "random_faults"],
    "deq": ["tree_random_g1", "tree_read_errors", "decode_fp8", "decode_int8", "decode_bf16",
            "nonfinite", "dims"],
    "rope": ["rope_unit_random", "rope_unit_edges", "rope_unit_modes", "rope_unit_alternate",
             "rope_decode", "rope_prefill", "rope_tree_random_g1", "rope_alternate",
             "rope_read_errors", "rope_reset"],
    "score": ["tree_random_g1", "tree_window", "decode_fp8", "decode_int8", "decode_bf16", "dims",
              "window", "score_steps"],
    "logit": ["logit_unit_random", "logit_unit_edges", "logit_unit_banks", "logit_decode",
              "logit_tree_random_g1", "logit_alternate", "logit_nonfinite", "logit_sc2_heads"],
    "wgt": ["wgt_unit", "wgt_model", "dr1_substream", "score_steps", "nonfinite"],
    "out": ["decode_fp8", "dims", "nonfinite", "dr1_substream", "partition"],
    "mrg": ["decode_fp8", "partition", "zero_length", "nonfinite", "read_errors",
            "merge_group1", "random_faults", "tree_split"],
}

COMPILE_ERROR = re.compile(r"^\S+:\d+: error:", re.M)
RUN_FAILURE = re.compile(r"^ERROR:|TB FAIL|\bFAIL\b|watchdog", re.M)


# CPU seconds of each row's runs and proofs, and of the cases its runs wrote
ROW_CPU = {}
CASE_CPU = {}


def run_measured(command, cwd, timeout, row_id):
    """Runs a command in a session of its own and adds its CPU time, with that of every
    process it waited for, to the row. A run past its time-out is killed with its
    children."""
    with tempfile.TemporaryFile() as out:
        process = subprocess.Popen(command, cwd=cwd, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        deadline = time.time() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.time() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                pid, status, usage = os.wait4(process.pid, 0)
                ROW_CPU[row_id] = ROW_CPU.get(row_id, 0.0) + usage.ru_utime + usage.ru_stime
                raise subprocess.TimeoutExpired(command, timeout)
            time.sleep(0.2)
        ROW_CPU[row_id] = ROW_CPU.get(row_id, 0.0) + usage.ru_utime + usage.ru_stime
        out.seek(0)
        output = out.read().decode(errors="replace")
    return subprocess.CompletedProcess(command, os.waitstatus_to_exitcode(status), output, "")


def run_test(copy, test, args, row_id):
    """Run one test in a mutant copy: 'killed', 'survived' or 'no build'."""
    build = os.path.join(copy, "build", "test")
    command = [sys.executable, "dv/run_tests.py", "--sim-cmd", args.sim_cmd,
               "--sim-run-args", args.sim_run_args, "--build", build,
               "--only", f"^{test}$", "--known", os.devnull, "--case-store", args.case_store]
    if args.seed is not None:
        command += ["--seed", str(args.seed)]
    elif args.seeds_per_test:
        command += ["--seeds-per-test", str(args.seeds_per_test)]
    try:
        status = run_measured(command, copy, args.timeout, row_id)
    except subprocess.TimeoutExpired:
        return "no kill (time-out)"
    written = re.search(r"([\d.]+) of them to write cases", status.stdout)
    if written:
        CASE_CPU[row_id] = CASE_CPU.get(row_id, 0.0) + 60 * float(written.group(1))
    if "0 passed, 0 failed" in status.stdout:
        return "no such test"
    if status.returncode == 0:
        return "survived"
    logs = ""
    log_folder = os.path.join(build, "logs")
    for name in sorted(os.listdir(log_folder)) if os.path.isdir(log_folder) else []:
        logs += open(os.path.join(log_folder, name), errors="replace").read()
    if COMPILE_ERROR.search(logs):
        return "no build"
    return "killed" if RUN_FAILURE.search(logs) else "no kill (no failure found)"


def locate(row, lines):
    """Index of the row's old text, or the reason it cannot be placed.

    A moved line is followed only when its text stands once in the file, because
    the nearest of several copies need not be the drawn one.
    """
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
        return index, None
    hits = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not hits:
        return None, "old text gone"
    if len(hits) > 1:
        return None, "line moved, old text not unique"
    return hits[0], None


def apply_mutant(row, root):
    """Writes the row's fault into the tree at root and returns its line number and
    the reason for a failure."""
    target = os.path.join(root, row["file"])
    lines = open(target).read().split("\n")
    index, reason = locate(row, lines)
    if index is None:
        return None, reason
    lines[index] = lines[index].replace(row["old"], row["new"])
    open(target, "w").write("\n".join(lines))
    return index + 1, None


def run_row(row, args):
    copy = os.path.abspath(os.path.join(args.build, row["id"]))
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree(".", copy, ignore=shutil.ignore_patterns("build", ".git", "__pycache__"))
    number, reason = apply_mutant(row, copy)
    if number is None:
        shutil.rmtree(copy, ignore_errors=True)
        return row, reason
    row["line"] = str(number)
    tests = [row["test"]] if row["test"] else UNIT_TESTS[row["unit"]]
    outcome = "survived"
    for test in tests:
        outcome = run_test(copy, test, args, row["id"])
        if outcome == "killed":
            row["test"] = test
            break
        if outcome == "no build":
            break
    shutil.rmtree(copy, ignore_errors=True)
    return row, outcome


# EQUIVALENCE PROOFS
# dv/mutants/eqy/<id>.eqy and dv/mutants/miter/<id>.sby read the original tree
# at {gold} and the mutated one at {gate}. Only a proof that the tool reports as
# passed counts.
PROOFS = {
    "equivalent (eqy)": ("dv/mutants/eqy", "eqy", "Successfully proved designs equivalent"),
    "equivalent (sby)": ("dv/mutants/miter", "sby", "DONE (PASS"),
}
PROVED = tuple(PROOFS)


def prove_row(row, args):
    if row["result"] not in PROOFS:
        return row, "no proof kind"
    folder, tool, passed = PROOFS[row["result"]]
    template = os.path.join(folder, f"{row['id']}.{tool}")
    if not os.path.exists(template):
        return row, "no proof file"
    work = os.path.abspath(os.path.join(args.build, f"{row['id']}-{tool}"))
    shutil.rmtree(work, ignore_errors=True)
    gate = os.path.join(work, "gate")
    shutil.copytree("rtl", os.path.join(gate, "rtl"))
    number, reason = apply_mutant(row, gate)
    if number is None:
        return row, reason
    row["line"] = str(number)
    config = os.path.join(work, f"{row['id']}.{tool}")
    text = open(template).read()
    text = text.replace("{gold}", os.path.abspath(".")).replace("{gate}", gate)
    open(config, "w").write(text)
    if tool == "eqy":
        command = ["eqy", "-f", "-j", "1", "-d", os.path.join(work, "eqy"), config]
    else:
        command = ["sby", "-f", "-d", os.path.join(work, "sby"), config]
    try:
        status = run_measured(command, work, args.proof_timeout, row["id"])
    except subprocess.TimeoutExpired:
        return row, "proof timed out"
    except FileNotFoundError:
        return row, f"no {tool}"
    open(os.path.join(work, f"{tool}.log"), "w").write(status.stdout)
    if status.returncode == 0 and passed in status.stdout:
        return row, row["result"]
    return row, "proof failed"


LEAVES = ("old text gone", "no build")


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.only or row["id"] in args.only]
    proved = [row for row in selected if row["result"].startswith("equivalent")]
    waived = [row for row in selected if row["id"] in args.waived and row not in proved]
    selected = [row for row in selected if row not in proved and row not in waived]
    passed = failures = 0
    leaving = []
    for row in waived:
        print(f"{row['id']} {row['unit']:5} {row['result']} (waived)", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # Rows marked equivalent are not simulated; their proof runs again instead.
        for row, outcome in pool.map(lambda r: prove_row(r, args), proved):
            note = ""
            if outcome in PROVED:
                passed += 1
            elif outcome in LEAVES:
                leaving.append((row["id"], outcome))
                failures += 1
            elif row["id"] in args.known:
                note = "(known issue)"
            else:
                failures += 1
            print(f"{row['id']} {row['unit']:5} {outcome:10} {row['file']}:{row['line']} "
                  f"({ROW_CPU.get(row['id'], 0):.0f} s CPU) {note}", flush=True)
        for row, outcome in pool.map(lambda r: run_row(r, args), selected):
            row["result"] = outcome
            note = ""
            if outcome == "killed":
                passed += 1
            elif outcome in LEAVES:
                leaving.append((row["id"], outcome))
                failures += 1
            elif row["id"] in args.known:
                note = "(known issue)"
            else:
                failures += 1
            print(f"{row['id']} {row['unit']:5} {outcome:10} {row['test']} "
                  f"({ROW_CPU.get(row['id'], 0):.0f} s CPU) {note}", flush=True)
    for ident, outcome in leaving:
        print(f"{ident} must leave the table ({outcome}). Remove its row and draw a "
              "replacement with 'draw --add'.")
    if args.update:
        write_table(rows)
    print(f"{len(ROW_CPU)} rows took {sum(ROW_CPU.values()) / 60:.1f} minutes of CPU time, "
          f"{sum(CASE_CPU.values()) / 60:.1f} of them to write cases")
    print(f"{passed} passed, {failures} failed")
    return 1 if failures else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", default="hollyhock")
    draw_parser.add_argument("--add", action="store_true")
    # Draws for a new feature take only the lines it added since a revision.
    draw_parser.add_argument("--new-since")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--build", default="build/mutants")
    run_parser.add_argument("--only", nargs="*")
    run_parser.add_argument("--update", action="store_true")
    run_parser.add_argument("--sim-cmd", required=True)
    run_parser.add_argument("--sim-run-args", default="")
    run_parser.add_argument("--seed", type=int)
    run_parser.add_argument("--seeds-per-test", type=int, default=0)
    run_parser.add_argument("--jobs", type=int, default=4)
    run_parser.add_argument("--timeout", type=int, default=1800)
    run_parser.add_argument("--proof-timeout", type=int, default=600)
    run_parser.add_argument("--waived", nargs="*", default=[])
    run_parser.add_argument("--known", nargs="*", default=[])
    # The copies share one store of generated cases, beside the output folder like
    # the store of the test runs.
    run_parser.add_argument("--case-store")
    args = parser.parse_args()
    if args.command == "run" and args.case_store is None:
        args.case_store = os.path.join(os.path.dirname(os.path.abspath(args.build)), "case-store")
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
