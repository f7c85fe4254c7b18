#!/usr/bin/env python3
"""Summary of the make synth reports: worst slack, ten worst paths, paths between units, cells per unit."""
import re
import sys
from pathlib import Path

# Slack in ns that every path between two units must keep for the wires between
# the placed units, derived in the architecture document, "Timing between units"
WIRE_ALLOWANCE = 2.0


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def parse_summary(text):
    values = {}
    for line in text.splitlines():
        match = re.fullmatch(r"(worst setup slack|total negative setup slack|worst hold slack) (-?\d+\.\d+)",
                             line.strip())
        if not match:
            raise ReportError(f"unparsed summary line: {line!r}")
        values[match.group(1)] = float(match.group(2))
    for key in ("worst setup slack", "total negative setup slack", "worst hold slack"):
        if key not in values:
            raise ReportError(f"summary has no {key}")
    return values


def parse_paths(text):
    paths = []
    start = end = None
    for line in text.splitlines():
        if line.startswith("Startpoint:"):
            start = line.split()[1]
        elif line.startswith("Endpoint:"):
            end = line.split()[1]
        elif re.search(r"\bslack \((MET|VIOLATED)\)", line):
            fields = line.split()
            if start is None or end is None:
                raise ReportError(f"slack without start and end point: {line!r}")
            try:
                slack = float(fields[0])
            except ValueError:
                raise ReportError(f"unparsed slack line: {line!r}") from None
            paths.append((slack, start, end))
            start = end = None
    if not paths:
        raise ReportError("no path in the setup report")
    if start is not None or end is not None:
        raise ReportError("a path in the setup report has no slack line")
    return paths


def parse_crossings(text):
    crossings = []
    pairs = None
    for line in text.splitlines():
        match = re.fullmatch(r"crossing (\S+) (\S+) slack (-?\d+\.\d+) arrival (-?\d+\.\d+) cells (\d+) "
                             r"hops (\d+) through (\S+) start (\S+) end (\S+)", line.strip())
        if match and pairs is None:
            source, sink, slack, arrival, cells, hops, through, start, end = match.groups()
            crossings.append({"pair": f"{source} -> {sink}", "slack": float(slack), "arrival": float(arrival),
                              "cells": int(cells), "hops": int(hops), "through": "" if through == "-" else through,
                              "start": start, "end": end})
            continue
        match = re.fullmatch(r"pairs (\d+)", line.strip())
        if match and pairs is None:
            pairs = int(match.group(1))
            continue
        raise ReportError(f"unparsed crossing line: {line!r}")
    if pairs is None:
        raise ReportError("the crossing report has no closing pair count")
    if pairs != len(crossings):
        raise ReportError(f"the crossing report counts {pairs} pairs but lists {len(crossings)}")
    if not crossings:
        raise ReportError("no path between units in the crossing report")
    return crossings


def parse_units(text):
    units = []
    for line in text.splitlines():
        match = re.fullmatch(r"unit (\S+) cells (\d+) macros (\d+)", line.strip())
        if not match:
            raise ReportError(f"unparsed unit line: {line!r}")
        units.append((match.group(1), int(match.group(2)), int(match.group(3))))
    if not units:
        raise ReportError("no unit in the cell count report")
    return units


def main():
    if len(sys.argv) != 2:
        print("usage: synth_report.py REPORT_DIR", file=sys.stderr)
        return 2
    report_dir = Path(sys.argv[1])
    try:
        summary = parse_summary(read(report_dir / "summary.rpt"))
        paths = parse_paths(read(report_dir / "setup_paths.rpt"))
        crossings = parse_crossings(read(report_dir / "crossings.rpt"))
        units = parse_units(read(report_dir / "units.rpt"))
        constraint_lines = [line for line in read(report_dir / "check_setup.rpt").splitlines() if line.strip()]
    except ReportError as error:
        print(f"FAIL synth: {error}")
        return 1

    worst = summary["worst setup slack"]
    print(f"worst setup slack {worst:.3f} ns at the slow corner, 64 MHz, after gain buffering")
    print(f"total negative setup slack {summary['total negative setup slack']:.3f} ns")
    print(f"worst hold slack {summary['worst hold slack']:.3f} ns (before the clock tree)")
    print()
    print("worst setup paths")
    for slack, start, end in paths:
        print(f"  {slack:8.3f}  {start} -> {end}")
    print()
    print(f"worst setup path between units, {len(crossings)} pairs, wire allowance {WIRE_ALLOWANCE:.3f} ns")
    print(f"  {'pair':<22} {'slack':>8} {'arrival':>8} {'cells':>5} {'hops':>4}  start -> end (through)")
    for crossing in sorted(crossings, key=lambda c: c["slack"]):
        through = f" ({crossing['through']})" if crossing["through"] else ""
        print(f"  {crossing['pair']:<22} {crossing['slack']:8.3f} {crossing['arrival']:8.3f} {crossing['cells']:>5} "
              f"{crossing['hops']:>4}  {crossing['start']} -> {crossing['end']}{through}")
    print()
    print(f"{'unit':<14} {'cells':>8} {'macros':>7}")
    for name, cells, macros in units:
        print(f"{name:<14} {cells:>8} {macros:>7}")
    print(f"{'total':<14} {sum(u[1] for u in units):>8} {sum(u[2] for u in units):>7}")
    print()
    if constraint_lines:
        print("constraint check")
        for line in constraint_lines:
            print(f"  {line}")
    else:
        print("constraint check clean")

    short = [c for c in crossings if c["slack"] < WIRE_ALLOWANCE]
    if worst < 0:
        print("FAIL synth: setup slack is negative")
    for crossing in short:
        print(f"FAIL synth: {crossing['pair']} keeps {crossing['slack']:.3f} ns of slack, "
              f"less than the wire allowance of {WIRE_ALLOWANCE:.3f} ns")
    if worst < 0 or short:
        return 1
    print("PASS synth")
    return 0


if __name__ == "__main__":
    sys.exit(main())
