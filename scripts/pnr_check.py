#!/usr/bin/env python3
"""Fail a routed block on unrouted nets, router DRC violations, negative slack of
the registers or of the ports, or a missing SRAM macro."""

import argparse
import json
import re
import sys
from pathlib import Path

SLACK_LINE = re.compile(
    r"^(?P<corner>\w+) (?P<check>setup|hold) worst (?P<worst>-?[\d.]+) "
    r"total (?P<total>-?[\d.]+) endpoints (?P<endpoints>\d+)$"
)
LATENCY_LINE = re.compile(
    r"^(?P<corner>\w+) clock latency min (?P<early>-?[\d.]+) max (?P<late>-?[\d.]+)$"
)
PORT_CLOCK_LINE = re.compile(
    r"^(?P<corner>\w+) port clock early (?P<early>-?[\d.]+) late (?P<late>-?[\d.]+)$"
)
PORT_LINE = re.compile(
    r"^(?P<corner>\w+) port (?P<direction>input|output) (?P<check>setup|hold) "
    r"worst (?P<worst>-?[\d.]+) endpoints (?P<endpoints>\d+)$"
)
UNROUTED_LINE = re.compile(r"^unrouted (?P<count>\d+)$")
DRC_METRIC = "detailedroute__route__drc_errors"


def read_signoff(path, corners, errors):
    slacks = {}
    latencies = {}
    port_clocks = {}
    ports = {}
    unrouted = None
    for line in path.read_text().splitlines():
        slack = SLACK_LINE.match(line)
        latency = LATENCY_LINE.match(line)
        port_clock = PORT_CLOCK_LINE.match(line)
        port = PORT_LINE.match(line)
        count = UNROUTED_LINE.match(line)
        if slack:
            slacks[(slack["corner"], slack["check"])] = (
                float(slack["worst"]),
                float(slack["total"]),
                int(slack["endpoints"]),
            )
        elif latency:
            latencies[latency["corner"]] = (float(latency["early"]), float(latency["late"]))
        elif port_clock:
            port_clocks[port_clock["corner"]] = (float(port_clock["early"]), float(port_clock["late"]))
        elif port:
            ports[(port["corner"], port["direction"], port["check"])] = (
                float(port["worst"]),
                int(port["endpoints"]),
            )
        elif count:
            unrouted = int(count["count"])
        else:
            errors.append(f"{path.name}: cannot parse '{line}'")

    for corner in corners:
        for check in ("setup", "hold"):
            if (corner, check) not in slacks:
                errors.append(f"{path.name}: no {check} slack at {corner}")
        if corner not in latencies:
            errors.append(f"{path.name}: no clock latency at {corner}")
        if corner not in port_clocks:
            errors.append(f"{path.name}: no neighbour clock of the ports at {corner}")
        for direction in ("input", "output"):
            for check in ("setup", "hold"):
                if (corner, direction, check) not in ports:
                    errors.append(f"{path.name}: no {direction} {check} slack at {corner}")
    if unrouted is None:
        errors.append(f"{path.name}: no unrouted-net count")
    return slacks, latencies, port_clocks, ports, unrouted


def read_metric(path, key, errors):
    try:
        metrics = json.loads(path.read_text())
    except (OSError, ValueError) as error:
        errors.append(f"{path}: {error}")
        return None
    if key not in metrics:
        errors.append(f"{path.name}: no {key}")
        return None
    return metrics[key]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--reports", type=Path, required=True)
    parser.add_argument("--logs", type=Path, required=True)
    parser.add_argument("--corners", nargs="+", required=True)
    parser.add_argument("--macros", type=int, required=True,
                        help="SRAM macros that the layout must hold")
    args = parser.parse_args()

    errors = []
    signoff = args.reports / "6_signoff.rpt"
    route = args.logs / "5_2_route.json"
    final = args.logs / "6_report.json"
    for path in (signoff, route, final):
        if not path.is_file():
            errors.append(f"missing report {path}")
    if errors:
        print("\n".join(errors))
        return 1

    slacks, latencies, port_clocks, ports, unrouted = read_signoff(signoff, args.corners, errors)
    drc = read_metric(route, DRC_METRIC, errors)
    cells = read_metric(final, "finish__design__instance__count__stdcell", errors)
    macros = read_metric(final, "finish__design__instance__count__macros", errors)
    die = read_metric(final, "finish__design__die__area", errors)

    # FIGURES
    # The cell count leaves out fill cells and counts tap cells.
    print(f"standard cells {cells}, macros {macros}, die area {die} um2")
    print(f"router DRC violations {drc}, unrouted nets {unrouted}")
    for corner, (early, late) in sorted(latencies.items()):
        print(f"{corner} clock latency: {early:.1f} to {late:.1f} ps, skew {late - early:.1f} ps")
    for (corner, check), (worst, total, endpoints) in sorted(slacks.items()):
        print(
            f"{corner} {check}: worst slack {worst:.1f} ps, total negative {total:.1f} ps "
            f"over {endpoints} endpoints"
        )

    for corner, (early, late) in sorted(port_clocks.items()):
        print(f"{corner} ports timed against neighbours clocked from {early:.1f} to {late:.1f} ps")
    for (corner, direction, check), (worst, endpoints) in sorted(ports.items()):
        print(f"{corner} {direction} {check}: worst slack {worst:.1f} ps, {endpoints} ports or "
              f"endpoints negative")

    # VERDICT
    if drc is not None and drc != 0:
        errors.append(f"{drc} router DRC violations")
    if unrouted:
        errors.append(f"{unrouted} unrouted nets")
    if macros is not None and macros != args.macros:
        errors.append(f"{macros} macros, expected {args.macros}")
    for (corner, check), (worst, _, _) in sorted(slacks.items()):
        if worst < 0:
            errors.append(f"negative {check} slack at {corner}: {worst:.1f} ps")
    for (corner, direction, check), (worst, _) in sorted(ports.items()):
        if worst < 0:
            errors.append(f"negative {direction} {check} slack at {corner}: {worst:.1f} ps")

    for error in errors:
        print(f"FAIL: {error}")
    if not errors:
        print("PASS")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
