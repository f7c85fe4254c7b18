#!/usr/bin/env python3
"""Writes a copy of the PDK's standard-cell models for Verilator, with every delayed_<pin> net
tied to its pin, because only the specify blocks that Verilator ignores drive those nets."""

import re
import sys

MODULE = re.compile(r"^\s*module\s+(\w+)\s*\(", re.MULTILINE)
DELAYED = re.compile(r"\bdelayed_(\w+)\b")
INPUTS = re.compile(r"^\s*input\s+([^;]+);", re.MULTILINE)


def aliases(name, body):
    declared = set()
    for line in body.splitlines():
        if re.match(r"\s*wire\b", line):
            declared.update(DELAYED.findall(line))
    used = set(DELAYED.findall(body))
    if used != declared:
        raise ValueError(f"{name}: delayed nets used but not declared as wires: "
                         f"{sorted(used - declared)}")

    inputs = set()
    for group in INPUTS.findall(body):
        inputs.update(pin.strip() for pin in group.split(","))
    missing = declared - inputs
    if missing:
        raise ValueError(f"{name}: delayed nets without an input pin: {sorted(missing)}")

    if re.search(r"\bassign\s+delayed_", body):
        raise ValueError(f"{name}: a delayed net is already assigned")
    return sorted(declared)


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: verilator_cells.py SG13G2_STDCELL_V OUTPUT_V")
    source, target = sys.argv[1:]
    with open(source) as file:
        text = file.read()

    pieces = []
    position = 0
    modules = 0
    tied = 0
    for match in MODULE.finditer(text):
        end = text.find("endmodule", match.end())
        if end < 0:
            sys.exit(f"{source}: no endmodule after module {match.group(1)}")
        body = text[match.start():end]
        try:
            pins = aliases(match.group(1), body)
        except ValueError as problem:
            sys.exit(f"{source}: {problem}")
        modules += 1
        if not pins:
            continue

        # Before the specify block, which is the last item of every sequential cell
        cut = body.find("specify")
        if cut < 0:
            sys.exit(f"{source}: {match.group(1)} has delayed nets but no specify block")
        insert = match.start() + cut
        pieces.append(text[position:insert])
        pieces.append("".join(f"assign delayed_{pin} = {pin};\n\t" for pin in pins))
        position = insert
        tied += 1
    pieces.append(text[position:])

    if modules == 0 or tied == 0:
        sys.exit(f"{source}: no cell with delayed nets found, the model layout is not the one expected")
    with open(target, "w") as file:
        file.write(f"// Written by dv/gate/verilator_cells.py from {source}\n")
        file.write("".join(pieces))
    print(f"{target}: {modules} cells, delayed nets tied to their pins in {tied}")


if __name__ == "__main__":
    main()
