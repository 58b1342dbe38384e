#!/usr/bin/env python3
import argparse
import concurrent.futures
import glob
import hashlib
import importlib.metadata
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
DEFAULT_FILES = "-f rtl/hh_top.f dv/models/fakeram7_64x256.v -f dv/tb/tb.f"
TOP = "tb_top"
UNIT_TOP = "tb"
# Everything the case generator reads besides its options: the model, the script
# of the function tables, and the include files and table modules it takes its
# constants from.
CASE_INPUTS = ("dv/model/*.py", "scripts/*.py", "rtl/include/*", "rtl/common/*")
SHOWN_RESULTS = (
    "kv_cycles",
    "keys_per_cycle",
    "k_rready_low",
    "v_rready_low",
    "stale_responses",
    "recovery_cycles",
)


def parse_seeds(text):
    seeds = []
    for part in text.split(","):
        if "-" in part:
            first, last = part.split("-")
            seeds.extend(range(int(first), int(last) + 1))
        else:
            seeds.append(int(part))
    return seeds


def read_table(path):
    """Lines of a whitespace-separated table, without comments and blank lines."""
    rows = []
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for line in handle:
            if line.lstrip().startswith("#"):
                continue
            line = line.strip()
            if line:
                rows.append(line)
    return rows


def read_tests(path):
    tests = []
    for line in read_table(path):
        words = shlex.split(line, comments=True)
        if len(words) < 3:
            sys.exit(f"{path}: bad line: {line}")
        test = {
            "name": words[0],
            "source": words[1],
            "seeds": parse_seeds(words[2]),
            "plusargs": [],
            "gen_args": [],
            "pre": None,
            "files": [],
        }
        for word in words[3:]:
            if word.startswith("+"):
                test["plusargs"].append(word)
            elif word.startswith("pre="):
                test["pre"] = word[4:]
            elif word.startswith("files="):
                test["files"] += word[6:].split(",")
            else:
                test["gen_args"].append(word)
        tests.append(test)
    return tests


def read_known(path):
    known = {}
    for line in read_table(path):
        name, _, reason = line.partition(" ")
        known[name] = reason.strip()
    return known


def run_command(command, timeout=None, shell=False):
    """Exit code, output and CPU seconds of a command and of every process it waited for."""
    with tempfile.TemporaryFile() as out, tempfile.TemporaryFile() as err:
        process = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=err, shell=shell)
        deadline = time.time() + timeout if timeout else None
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            # The child is killed before it is reaped, so its process ID cannot be reused.
            if deadline and not timed_out and time.time() > deadline:
                process.kill()
                timed_out = True
            time.sleep(0.1)
        process.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        err.seek(0)
        stdout = out.read().decode(errors="replace")
        stderr = err.read().decode(errors="replace")
    cpu = usage.ru_utime + usage.ru_stime
    if timed_out:
        return -1, stdout + "\nerror: run timed out\n", "", cpu
    return process.returncode, stdout, stderr, cpu


def expand(text, seed, build):
    return text.replace("{seed}", str(seed)).replace("{build}", build)


def top_and_files(test, args):
    """Top module and file arguments of a test's simulation."""
    if test["source"].startswith("unit:"):
        return UNIT_TOP, ["-f", test["source"][5:]] + test["files"]
    return TOP, shlex.split(args.files) + test["files"]


def object_dir(args, top, files):
    """Build folder of one top and file set, for a simulator with a build step."""
    key = re.sub(r"[^A-Za-z0-9]+", "_", " ".join([top] + files)).strip("_")
    return os.path.join(args.build, "obj", key[-80:])


def case_digest(generator, options):
    """Hash of the generator, every file it reads or its options name, and the Python
    it runs on."""
    digest = hashlib.sha256(sys.version.encode() + sys.executable.encode())
    for package in ("numpy", "ml_dtypes"):
        try:
            digest.update(f"{package} {importlib.metadata.version(package)}".encode())
        except importlib.metadata.PackageNotFoundError:
            digest.update(f"{package} none".encode())
    paths = {generator}.union(*(glob.glob(pattern) for pattern in CASE_INPUTS))
    paths.update(option for option in options if os.path.isfile(option))
    for path in sorted(paths):
        with open(path, "rb") as handle:
            digest.update(path.encode() + b"\0" + handle.read())
    return digest.hexdigest()


def prepare_case(test, seed, build, generator, store=""):
    """Return the case folder of one run, generating it when the test names a scenario.

    A generated case is kept in the store under the hash of its scenario, seed,
    options and the generator's inputs, and a later run with the same hash copies it.
    """
    source = test["source"]
    if source.startswith("unit:"):
        return None, None, 0.0
    if source == "case":
        folder = os.path.join(ROOT, "dv", "tests", "cases", test["name"])
        if not os.path.isdir(folder):
            raise RuntimeError(f"no case folder {folder}")
        return folder, None, 0.0
    if not source.startswith("gen:"):
        raise RuntimeError(f"unknown source {source}")
    scenario = source[4:]
    out = os.path.join(build, "cases", f"{test['name']}_s{seed}")
    shutil.rmtree(out, ignore_errors=True)
    options = ["--seed", str(seed)]
    for option in test["gen_args"]:
        key, _, value = expand(option, seed, build).partition("=")
        options += [f"--{key}", value] if value else [f"--{key}"]
    options.append(scenario)
    command = [sys.executable, generator, "--out", out] + options
    if store:
        inputs = case_digest(generator, options)
        stored = os.path.join(store, hashlib.sha256(
            (inputs + "\0" + "\0".join(options)).encode()).hexdigest())
    cpu = 0.0
    note = ""
    if store and os.path.isdir(stored):
        shutil.copytree(stored, out)
        note = f" (copied from {stored})"
    else:
        code, _, stderr, cpu = run_command(command)
        if code != 0:
            raise RuntimeError(f"case generation failed: {stderr.strip()[-400:]}")
        # A case is stored only when no input changed while it was written, and is
        # renamed into place whole, so that a half-written case is never found.
        if store and case_digest(generator, options) == inputs:
            os.makedirs(store, exist_ok=True)
            partial = tempfile.mkdtemp(dir=store, prefix="partial_")
            shutil.copytree(out, partial, dirs_exist_ok=True)
            try:
                os.rename(partial, stored)
            except OSError:
                shutil.rmtree(partial, ignore_errors=True)
    folder = os.path.join(out, scenario)
    if not os.path.isdir(folder):
        folder = out
    return folder, shlex.join(command) + note, cpu


def first_error(log):
    """The testbench's own verdict if it failed, else the first error the run reported."""
    errors = [line.strip() for line in log.splitlines() if re.search(r"\berror\b", line, re.I)]
    for line in log.splitlines():
        if "TB FAIL" in line:
            return line.strip()
    if errors:
        return f"{len(errors)} errors, first: {errors[0]}"
    return log.strip().splitlines()[-1] if log.strip() else "no output"


def passed_log(test, code, log):
    if code != 0:
        return False
    if test["source"].startswith("unit:"):
        return re.search(r"\bPASS\b", log) is not None and re.search(r"\bFAIL\b", log) is None
    return "TB PASS" in log and "TB FAIL" not in log


def run_one(test, seed, args, built):
    label = f"{test['name']} seed={seed}"
    started = time.time()
    log_path = os.path.join(args.build, "logs", f"{test['name']}_s{seed}.log")
    top, files = top_and_files(test, args)
    header = []

    if args.build_cmd and not built.get((top, tuple(files))):
        return label, False, "build failed", [], 0.0, (0.0, 0.0)
    try:
        folder, gen_command, case_cpu = prepare_case(test, seed, args.build, args.generator,
                                                       args.case_store)
    except RuntimeError as error:
        return label, False, str(error), [], time.time() - started, (0.0, 0.0)
    if gen_command:
        header.append(f"# case: {gen_command}")

    if test["pre"]:
        pre = expand(test["pre"], seed, args.build)
        header.append(f"# pre: {pre}")
        code, _, stderr, pre_cpu = run_command(pre, shell=True)
        case_cpu += pre_cpu
        if code != 0:
            detail = f"pre step failed: {stderr.strip()[-400:]}"
            return label, False, detail, [], time.time() - started, (case_cpu, 0.0)

    objdir = object_dir(args, top, files)
    if "{objdir}" in args.sim_cmd + args.sim_run_args:
        os.makedirs(objdir, exist_ok=True)
    command = shlex.split(args.sim_cmd.format(top=top, objdir=objdir))
    command += shlex.split(args.sim_run_args.format(top=top, seed=seed, objdir=objdir))
    if not args.build_cmd:
        command += files
    if folder:
        command += [f"+case={folder}", f"+seed={seed}"]
    command += [expand(word, seed, args.build) for word in test["plusargs"]]
    header.append(f"# run: {shlex.join(command)}")
    sim_cpu = 0.0
    try:
        code, stdout, stderr, sim_cpu = run_command(command, timeout=args.timeout)
        log = stdout + stderr
    except OSError as error:
        log = f"error: simulator did not start: {error}\n"
        code = -1
    with open(log_path, "w") as handle:
        handle.write("\n".join(header) + "\n" + log)

    ok = passed_log(test, code, log)
    results = [
        line.split(None, 1)[1]
        for line in log.splitlines()
        if line.startswith("RESULT ") and line.split(None, 1)[1].split("=")[0] in SHOWN_RESULTS
    ]
    detail = "" if ok else first_error(log)
    return label, ok, detail, results, time.time() - started, (case_cpu, sim_cpu)


def build_all(runs, args):
    """Run the build command once for every top and file set, for a compiled simulator."""
    built = {}
    for test, _ in runs:
        top, files = top_and_files(test, args)
        if (top, tuple(files)) in built:
            continue
        objdir = object_dir(args, top, files)
        os.makedirs(objdir, exist_ok=True)
        command = shlex.split(args.build_cmd.format(top=top, objdir=objdir)) + files
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
        log_name = os.path.basename(objdir) + ".build.log"
        with open(os.path.join(args.build, "logs", log_name), "w") as handle:
            handle.write(f"# build: {shlex.join(command)}\n" + result.stdout + result.stderr)
        built[(top, tuple(files))] = result.returncode == 0
        if result.returncode != 0:
            print(f"build of {top} failed, see {args.build}/logs/{log_name}", flush=True)
    return built


def main():
    parser = argparse.ArgumentParser(description="Run the tests of the test list.")
    parser.add_argument(
        "--sim-cmd", required=True, help="simulator command; {top} and {objdir} are replaced"
    )
    parser.add_argument(
        "--sim-run-args", default="", help="simulator options; {top} and {seed} are replaced"
    )
    parser.add_argument(
        "--build-cmd",
        default="",
        help="build command of a compiled simulator, run once per top and file set with the"
        " files appended; {top} and {objdir} are replaced",
    )
    parser.add_argument("--files", default=DEFAULT_FILES, help="file lists of the top-level runs")
    parser.add_argument("--build", default="build/test", help="output folder")
    parser.add_argument("--tests", default="dv/tests/tests.txt")
    parser.add_argument("--known", default="dv/tests/known_issues.txt")
    parser.add_argument("--generator", default="dv/model/gen_case.py")
    parser.add_argument("--case-store", help="folder of generated cases kept for reuse (default:"
                        " case-store beside the output folder, empty for none)")
    parser.add_argument("--only", default="", help="regular expression on test names")
    parser.add_argument("--first", nargs="*", default=[],
                        help="regular expressions on test names whose runs start first, in"
                        " this order")
    parser.add_argument("--seed", type=int, help="run every test with this seed only")
    parser.add_argument("--seeds-per-test", type=int, default=0,
                        help="run only the first N seeds of each test (0 runs them all)")
    parser.add_argument("--jobs", type=int, default=1, help="runs in parallel")
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per run")
    args = parser.parse_args()

    os.chdir(ROOT)
    args.build = os.path.abspath(args.build)
    if args.case_store is None:
        args.case_store = os.path.join(os.path.dirname(args.build), "case-store")
    elif args.case_store:
        args.case_store = os.path.abspath(args.case_store)
    os.makedirs(os.path.join(args.build, "logs"), exist_ok=True)

    tests = read_tests(args.tests)
    known = read_known(args.known)
    if args.only:
        tests = [test for test in tests if re.search(args.only, test["name"])]
    for test in tests:
        if args.seed is not None:
            test["seeds"] = [args.seed]
        elif args.seeds_per_test > 0:
            test["seeds"] = test["seeds"][: args.seeds_per_test]
    runs = [(test, seed) for test in tests for seed in test["seeds"]]
    built = build_all(runs, args) if args.build_cmd else {}

    # The long runs start first, so that none of them is left running alone at the
    # end, and the results are still printed in the order of the list.
    def rank(index):
        name = runs[index][0]["name"]
        matches = (position for position, pattern in enumerate(args.first)
                   if re.search(pattern, name))
        return next(matches, len(args.first))

    order = sorted(range(len(runs)), key=rank)
    passed = failed = known_failed = 0
    total_cpu = case_total = 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {index: pool.submit(run_one, *runs[index], args, built) for index in order}
        for index, (test, _) in enumerate(runs):
            label, ok, detail, results, seconds, (case_cpu, sim_cpu) = futures[index].result()
            cpu = case_cpu + sim_cpu
            total_cpu += cpu
            case_total += case_cpu
            name = test["name"]
            if ok:
                passed += 1
                status = "XPASS" if name in known else "PASS"
            elif name in known:
                known_failed += 1
                status = "KNOWN"
                detail = f"{detail} [known issue: {known[name]}]"
            else:
                failed += 1
                status = "FAIL"
            line = f"{status:5} {label} ({seconds:.0f} s, {cpu:.0f} s CPU"
            line += f", {case_cpu:.0f} s of it for the case)" if case_cpu >= 0.5 else ")"
            if ok and results:
                line += " " + " ".join(results)
            if detail:
                line += f": {detail}"
            print(line, flush=True)

    if known_failed:
        print(f"{known_failed} known issues failed")
    print(f"{len(runs)} runs took {total_cpu / 60:.1f} minutes of CPU time, "
          f"{case_total / 60:.1f} of them to write cases")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
