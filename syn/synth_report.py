#!/usr/bin/env python3
"""Summary of the make synth reports: worst slack, ten worst paths, paths between units, cells per unit."""
import re
import sys
from pathlib import Path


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
    allowance = None
    paths = {"worst": {}, "least": {}}
    counts = {}
    for line in text.splitlines():
        line = line.strip()
        match = re.fullmatch(r"allowance (\d+\.\d+)", line)
        if match and allowance is None and not counts and not any(paths.values()):
            allowance = float(match.group(1))
            continue
        match = re.fullmatch(r"(worst|least) (\S+) (\S+) slack (-?\d+\.\d+) margin (-?\d+\.\d+) hops (\d+) "
                             r"charged (\d+) cells (\d+) through (\S+) start (\S+) end (\S+)", line)
        if match and allowance is not None and match.group(1) not in counts:
            kind, source, sink, slack, margin, hops, charged, cells, through, start, end = match.groups()
            pair = f"{source} -> {sink}"
            if pair in paths[kind]:
                raise ReportError(f"the crossing report lists {pair} twice: {line!r}")
            paths[kind][pair] = {"slack": float(slack), "margin": float(margin), "hops": int(hops),
                                 "charged": int(charged), "cells": int(cells),
                                 "through": "" if through == "-" else through, "start": start, "end": end}
            continue
        match = re.fullmatch(r"(worst|least) pairs (\d+)", line)
        if match and allowance is not None and match.group(1) not in counts:
            counts[match.group(1)] = int(match.group(2))
            continue
        raise ReportError(f"unparsed crossing line: {line!r}")
    if allowance is None:
        raise ReportError("the crossing report has no wire allowance")
    for kind in paths:
        if kind not in counts:
            raise ReportError(f"the crossing report has no closing {kind} pair count")
        if counts[kind] != len(paths[kind]):
            raise ReportError(f"the crossing report counts {counts[kind]} {kind} pairs but lists {len(paths[kind])}")
    if not paths["worst"]:
        raise ReportError("no path between units in the crossing report")
    if paths["worst"].keys() != paths["least"].keys():
        raise ReportError("the worst-slack and least-margin searches found different pairs")

    # The least-margin search must account for its own charges and must not
    # lose to the worst-slack path. Values are rounded to 1 ps.
    crossings = []
    for pair, worst in paths["worst"].items():
        least = paths["least"][pair]
        if worst["charged"] != 0:
            raise ReportError(f"{pair}: the worst-slack path carries {worst['charged']} charged steps")
        if least["charged"] != least["hops"]:
            raise ReportError(f"{pair}: the allowance was charged on {least['charged']} steps "
                              f"of a path with {least['hops']} hops")
        if least["margin"] > worst["margin"] + 0.002 or least["slack"] < worst["slack"] - 0.002:
            raise ReportError(f"{pair}: the least-margin path ({least['margin']:.3f} ns) does not agree "
                              f"with the worst-slack path ({worst['slack']:.3f} ns, {worst['hops']} hops)")
        crossings.append({"pair": pair, "worst": worst, "least": least})
    return allowance, crossings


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
        allowance, crossings = parse_crossings(read(report_dir / "crossings.rpt"))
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
    print(f"paths between units, {len(crossings)} ordered pairs, wire allowance {allowance:.3f} ns a hop")
    print(f"  {'':<22} {'worst slack':>13}   {'least margin':>22}")
    print(f"  {'pair':<22} {'slack':>8} {'hops':>4}   {'slack':>8} {'hops':>4} {'margin':>8}  result  "
          f"least-margin path (through)")
    for crossing in sorted(crossings, key=lambda c: c["least"]["margin"]):
        slack_path, margin_path = crossing["worst"], crossing["least"]
        through = f" ({margin_path['through']})" if margin_path["through"] else ""
        result = "pass" if margin_path["margin"] >= 0 else "FAIL"
        print(f"  {crossing['pair']:<22} {slack_path['slack']:8.3f} {slack_path['hops']:>4}   "
              f"{margin_path['slack']:8.3f} {margin_path['hops']:>4} {margin_path['margin']:8.3f}  {result:<6}  "
              f"{margin_path['start']} -> {margin_path['end']}{through}")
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

    short = [c for c in crossings if c["least"]["margin"] < 0]
    if worst < 0:
        print("FAIL synth: setup slack is negative")
    for crossing in short:
        least = crossing["least"]
        print(f"FAIL synth: {crossing['pair']} keeps {least['slack']:.3f} ns of slack over {least['hops']} hops, "
              f"{-least['margin']:.3f} ns short of the wire allowance of {least['hops'] * allowance:.3f} ns")
    if worst < 0 or short:
        return 1
    print("PASS synth")
    return 0


if __name__ == "__main__":
    sys.exit(main())
