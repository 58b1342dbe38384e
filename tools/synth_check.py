#!/usr/bin/env python3
"""Read a gatesyn log and fail unless the SDC clock is met at its own period."""

import argparse
import re
import sys

RESULT = re.compile(
    r"Note: \[FLOW-040\] (?P<cells>\d+) cells, (?P<regs>\d+) of them registers, "
    r"area (?P<area>[0-9.]+); the clock of (?P<period>\d+) ps is "
    r"(?:met with (?P<spare>\d+) ps to spare|missed by (?P<miss>\d+) ps)"
    r", by an estimate of the layout \([^)]*\)(?P<rest>.*)$"
)
BORDERS = "; the slack of paths across borders of modules is not known"
LATEST = re.compile(
    r"Note: \[FLOW-046\] the latest path runs from (\S+) to (\S+?)(?: in module (\S+?))?[,;]"
)


def sdc_period(path):
    text = open(path).read()
    clock = re.search(r"create_clock\b.*-period\s+(\S+)", text)
    if not clock:
        sys.exit(f"{path}: no create_clock with -period")
    value = clock.group(1)
    if value.startswith("$"):
        setting = re.search(r"^\s*set\s+" + re.escape(value[1:]) + r"\s+(\S+)", text, re.M)
        if not setting:
            sys.exit(f"{path}: {value} is not set")
        value = setting.group(1)
    return float(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("log")
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--borders-timed-by", nargs="+", default=[],
                        help="flat runs that time the paths across kept borders")
    args = parser.parse_args()

    period = sdc_period(args.sdc)
    lines = open(args.log).read().splitlines()
    failures = []

    # FLOW-042 marks a clock out of reach, which the run then relaxes.
    failures += [line for line in lines if "[FLOW-042]" in line]

    results = [RESULT.match(line) for line in lines if "[FLOW-040]" in line]
    if len(results) != 1 or results[0] is None:
        failures.append("no single FLOW-040 result line in the form expected")
        result = None
    else:
        result = results[0]
        if float(result["period"]) != period:
            failures.append(f"timed at {result['period']} ps, the SDC gives {period:g} ps")
        if result["miss"] is not None:
            failures.append(f"the clock is missed by {result['miss']} ps")
        rest = result["rest"]
        if rest.startswith(BORDERS):
            if not args.borders_timed_by:
                failures.append("paths across kept borders are not timed")
            rest = rest[len(BORDERS):]
        if rest:
            failures.append(f"unexpected text after the result: {rest!r}")

    latest = [LATEST.match(line) for line in lines if "[FLOW-046]" in line]
    latest = latest[0] if latest and latest[0] else None

    if result is not None:
        slack = -int(result["miss"]) if result["miss"] is not None else int(result["spare"])
        print(f"cells {result['cells']}, registers {result['regs']}, area {result['area']} um2, "
              f"worst setup slack {slack} ps at {result['period']} ps")
        if latest:
            where = f" in {latest.group(3)}" if latest.group(3) else ""
            print(f"worst path {latest.group(1)} -> {latest.group(2)}{where}")
        if BORDERS in result.group(0):
            print("paths across kept borders are timed by " + ", ".join(args.borders_timed_by))
    for failure in failures:
        print(f"FAIL: {failure}")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
