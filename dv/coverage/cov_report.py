#!/usr/bin/env python3

import argparse
import collections
import glob
import os
import re
import shlex
import shutil
import subprocess
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
COVER_PAGE = "v_user/hh_cover_chk"
COVER_INSTANCE = "u_cover_chk."


def read_points(path):
    """Coverage points of a data file as (fields, count)."""
    points = []
    with open(path, encoding="latin-1") as handle:
        for line in handle:
            match = re.match(r"C '(.*)' (\d+)$", line.rstrip("\n"))
            if not match:
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def read_exclusions(path):
    """Excluded line ranges per file. Every line needs a file, a range and a reason."""
    exclusions = collections.defaultdict(list)
    if not os.path.exists(path):
        return exclusions
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, 2)
            match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1]) if len(words) > 1 else None
            if len(words) < 3 or not match:
                raise ValueError(f"{path}:{number}: want FILE FIRST[-LAST] REASON")
            first = int(match.group(1))
            last = int(match.group(2) or first)
            exclusions[words[0]].append((first, last))
    return exclusions


def excluded(exclusions, path, line):
    return any(first <= line <= last for first, last in exclusions.get(path, []))


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else None


def summarize(points, exclusions):
    """Line and branch points of the RTL, merged over instances, per unit."""
    merged = {}
    dropped = 0
    for fields, count in points:
        kind = fields.get("t")
        path = os.path.relpath(fields.get("f", ""), ROOT) if os.path.isabs(fields.get("f", "")) \
            else fields.get("f", "")
        if kind not in ("line", "branch") or unit_of(path) is None:
            continue
        line = int(fields.get("l", "0"))
        if excluded(exclusions, path, line):
            dropped += 1
            continue
        key = (kind, path, line, fields.get("n", ""), fields.get("o", ""))
        merged[key] = merged.get(key, 0) + count
    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0]})
    missed = []
    for (kind, path, line, column, comment), count in sorted(merged.items()):
        tally = units[unit_of(path)][kind]
        tally[1] += 1
        if count:
            tally[0] += 1
        else:
            missed.append(f"{path}:{line}:{column} {kind} {comment}")
    return units, missed, dropped


def cover_points(points):
    """Hit count of every cover point of the plan's checker."""
    hits = {}
    for fields, count in points:
        if fields.get("page") != COVER_PAGE:
            continue
        hierarchy = fields.get("h", fields.get("o", "?"))
        name = hierarchy.split(COVER_INSTANCE, 1)[-1]
        hits[name] = hits.get(name, 0) + count
    return hits


def point_key(fields, exclusions):
    """Key of a line, branch or cover point that the report counts, else None."""
    if fields.get("page") == COVER_PAGE:
        return ("cover", fields.get("h", fields.get("o", "?")).split(COVER_INSTANCE, 1)[-1])
    path = fields.get("f", "")
    path = os.path.relpath(path, ROOT) if os.path.isabs(path) else path
    line = int(fields.get("l", "0"))
    if fields.get("t") not in ("line", "branch") or unit_of(path) is None \
            or excluded(exclusions, path, line):
        return None
    return (fields.get("t"), path, line, fields.get("n", ""), fields.get("o", ""))


def pick_runs(data_dir, log, exclusions):
    """The cheapest set of passed runs found that reaches every point that the runs of
    data_dir reach together, with its CPU seconds. A run costs its simulation time,
    and a seed other than a test's first also the time to write its case, because
    make test writes only the first seeds into the case store."""
    reached = collections.defaultdict(set)
    for path in glob.glob(os.path.join(data_dir, "*.dat")):
        name = re.sub(r"_[A-Za-z0-9]+\.dat$", "", os.path.basename(path))
        for fields, count in read_points(path):
            key = point_key(fields, exclusions) if count else None
            if key:
                reached[name].add(key)
    cost = {}
    first_seed = {}
    with open(log) as handle:
        for line in handle:
            match = re.match(r"(PASS|XPASS)\s+(\S+) seed=(\d+) \(\d+ s, (\d+) s CPU"
                             r"(?:, (\d+) s of it for the case)?", line)
            if match:
                name, seed = match.group(2), int(match.group(3))
                first_seed[name] = min(first_seed.get(name, seed), seed)
                cost[(name, seed)] = (int(match.group(4)), int(match.group(5) or 0))
    runs = {}
    for (name, seed), (total, case) in cost.items():
        if f"{name}_s{seed}" in reached:
            runs[(name, seed)] = (reached[f"{name}_s{seed}"],
                                  max(1, total - case if seed == first_seed[name] else total))
    goal = set().union(*(points for points, _ in runs.values()))

    def seconds(chosen):
        return sum(runs[run][1] for run in chosen)

    def prune(chosen):
        """Drops, costliest first, every run that the others make up for."""
        for run in sorted(chosen, key=lambda run: -runs[run][1]):
            rest = [other for other in chosen if other != run]
            if goal <= set().union(*(runs[other][0] for other in rest)):
                chosen = rest
        return chosen

    # Greedy by new points per second, and pruning of all runs, whichever is cheaper
    greedy = []
    covered = set()
    while covered != goal:
        best = max(runs, key=lambda run: len(runs[run][0] - covered) / runs[run][1])
        greedy.append(best)
        covered |= runs[best][0]
    chosen = min(prune(greedy), prune(list(runs)), key=seconds)
    return sorted(chosen), seconds(chosen), len(goal), seconds(runs)


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        first, _, last = part.partition("-")
        seeds += range(int(first), int(last or first) + 1)
    return seeds


def top_level_lines(lines, runs=None):
    """Lines of the test list whose tests run on the top-level testbench. With runs
    (NAME or NAME:SEEDS), only the named tests are kept, each with the seeds named,
    and a test or seed that the list lacks is refused."""
    wanted = {}
    for run in runs or []:
        name, _, seeds = run.partition(":")
        wanted[name] = parse_seeds(seeds) if seeds else None
    kept = []
    found = set()
    for line in lines:
        words = line.split("#", 1)[0].split()
        if len(words) >= 2 and not (words[1] == "case" or words[1].startswith("gen:")):
            continue
        if runs is not None and words:
            if words[0] not in wanted:
                continue
            found.add(words[0])
            seeds = wanted[words[0]]
            if seeds is not None:
                missing = sorted(set(seeds) - set(parse_seeds(words[2])))
                if missing:
                    raise ValueError(f"{words[0]} has no seed {missing[0]} in the test list")
                line = re.sub(r"^(\s*\S+\s+\S+\s+)\S+", lambda match: match.group(1)
                              + ",".join(map(str, seeds)), line)
        kept.append(line)
    absent = sorted(set(wanted) - found)
    if absent:
        raise ValueError(f"no top-level test {absent[0]} in the test list")
    return kept


def percent(tally):
    return 100.0 * tally[0] / tally[1] if tally[1] else 100.0


def run(command, log):
    print("+ " + shlex.join(command), flush=True)
    with open(log, "w") as handle:
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode


def main():
    parser = argparse.ArgumentParser(
        description="Run the top-level tests under the coverage build and report line, branch "
        "and cover-point coverage."
    )
    parser.add_argument("--binary", default="build/covformal/obj/Vtb_top")
    parser.add_argument("--build", default="build/covformal/cov", help="output folder")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--runs", nargs="*",
                        help="tests to run, each as NAME or NAME:SEEDS (for example 1,2 or "
                        "3-5); a name alone runs every seed of the list")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument(
        "--report-only", action="store_true", help="report the data of an earlier run again"
    )
    parser.add_argument("--missed", action="store_true", help="list every point never reached")
    parser.add_argument("--pick", action="store_true",
                        help="print the cheapest runs of the last run that reach all its points")
    parser.add_argument("--run-args", default="+verilator+seed+{seed} +verilator+rand+reset+2",
                        help="options of every run; {seed} is replaced")
    parser.add_argument("--case-store", default="",
                        help="store of generated cases shared with the test runs (default: none)")
    parser.add_argument("--first", nargs="*", default=[],
                        help="regular expressions on test names whose runs start first")
    args = parser.parse_args()

    os.chdir(ROOT)
    build = os.path.abspath(args.build)
    data_dir = os.path.join(build, "data")
    merged = os.path.join(build, "merged.dat")
    failed_steps = []

    try:
        exclusions = read_exclusions(args.exclusions)
    except ValueError as error:
        print(error)
        return 1

    if not args.report_only:
        if not os.access(args.binary, os.X_OK):
            print(f"no coverage build at {args.binary}")
            return 1
        shutil.rmtree(build, ignore_errors=True)
        os.makedirs(data_dir)
        # Unit testbenches do not run on the top-level build, so only case and
        # generated sources are kept.
        tests = os.path.join(build, "tests.txt")
        with open(args.tests) as source:
            lines = source.readlines()
        try:
            lines = top_level_lines(lines, args.runs)
        except ValueError as error:
            print(error)
            return 1
        with open(tests, "w") as kept:
            kept.writelines(lines)
        runner = [
            sys.executable,
            "dv/run_tests.py",
            "--sim-cmd",
            shlex.join(["sh", "dv/coverage/cov_run.sh", args.binary, data_dir]),
            "--sim-run-args",
            args.run_args,
            "--build",
            os.path.join(build, "test"),
            "--tests",
            tests,
            "--jobs",
            str(args.jobs),
            "--case-store",
            args.case_store,
        ]
        if args.only:
            runner += ["--only", args.only]
        if args.first:
            runner += ["--first"] + args.first
        code = run(runner, os.path.join(build, "tests.log"))
        with open(os.path.join(build, "tests.log")) as handle:
            tail = handle.read().strip().splitlines()
        print("\n".join(line for line in tail if not line.startswith("PASS ")))
        if code != 0:
            failed_steps.append("tests")

        runs = sorted(glob.glob(os.path.join(data_dir, "*.dat")))
        if not runs:
            print("no coverage data written")
            return 1
        if run(["verilator_coverage", "--write", merged] + runs,
               os.path.join(build, "merge.log")) != 0:
            print(f"merge failed, see {build}/merge.log")
            return 1
        run(
            ["verilator_coverage", "--annotate", os.path.join(build, "annotated"), merged],
            os.path.join(build, "annotate.log"),
        )

    if not os.path.exists(merged):
        print(f"no merged coverage data at {merged}")
        return 1
    points = read_points(merged)
    units, missed, dropped = summarize(points, exclusions)
    hits = cover_points(points)

    # UNITS
    total = {"line": [0, 0], "branch": [0, 0]}
    print(f"{'unit':8} {'lines':>16} {'branches':>16}")
    for unit in sorted(units):
        tally = units[unit]
        for kind in total:
            total[kind][0] += tally[kind][0]
            total[kind][1] += tally[kind][1]
        print(
            f"{unit:8} {percent(tally['line']):5.1f}% {tally['line'][0]:4}/{tally['line'][1]:<4}"
            f" {percent(tally['branch']):5.1f}% {tally['branch'][0]:4}/{tally['branch'][1]:<4}"
        )
    print(f"{dropped} points excluded by {args.exclusions}")

    # COVER POINTS
    misses = [name for name, count in hits.items() if count == 0]
    print(f"cover points: {len(hits) - len(misses)} of {len(hits)} hit")
    for name in sorted(hits):
        state = "hit " if hits[name] else "MISS"
        print(f"  {state} {name:42} {hits[name]}")
    if not hits or misses:
        failed_steps.append("cover points")

    if args.missed:
        print("points never reached:")
        for item in missed:
            print("  " + item)
    with open(os.path.join(build, "missed.txt"), "w") as handle:
        handle.write("\n".join(missed) + "\n")

    if args.pick:
        chosen, seconds, goal, all_seconds = pick_runs(
            data_dir, os.path.join(build, "tests.log"), exclusions)
        seeds = collections.defaultdict(list)
        for name, seed in chosen:
            seeds[name].append(str(seed))
        print(f"{len(chosen)} runs reach the {goal} points of the last run in {seconds} s of "
              f"CPU time, against {all_seconds} s for all its runs:")
        print(" ".join(f"{name}:{','.join(seeds[name])}" for name in sorted(seeds)))

    lines = percent(total["line"])
    branches = percent(total["branch"])
    print(f"coverage: {lines:.1f}% lines, {branches:.1f}% branches (target {args.target:.0f}%)")
    if failed_steps:
        print("failed steps: " + ", ".join(failed_steps))
        return 1
    return 0 if lines >= args.target and branches >= args.target else 1


if __name__ == "__main__":
    sys.exit(main())
