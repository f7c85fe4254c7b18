#!/usr/bin/env python3
"""Same-cycle paths from inputs to outputs of nvp_top, and the reset net.

usage: port_paths.py NETLIST.json SPEC.rst
The netlist is the flattened design that make elab writes. Prints every output
with the inputs it follows in the same cycle and fails when that differs from
the table under "Port timing" in the specification, or when the internal reset
reaches anything but asynchronous flop pins.
"""
import json
import re
import sys

# cells that end a path
SEQUENTIAL = {
    "$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$dffsr", "$dffsre",
    "$aldff", "$aldffe", "$memwr_v2", "$meminit_v2", "$check", "$print",
}

# output bit i follows input bit i of each listed port, and every bit of the rest
BITWISE = {
    "$and": ("A", "B"), "$or": ("A", "B"), "$xor": ("A", "B"), "$xnor": ("A", "B"),
    "$not": ("A",), "$pos": ("A",), "$mux": ("A", "B"), "$bwmux": ("A", "B", "S"),
}

# every output bit follows every input bit
WHOLE = {
    "$add", "$sub", "$mul", "$div", "$mod", "$divfloor", "$modfloor", "$neg", "$pow",
    "$shl", "$shr", "$sshl", "$sshr", "$shift", "$shiftx",
    "$lt", "$le", "$gt", "$ge", "$eq", "$ne", "$eqx", "$nex",
    "$logic_not", "$logic_and", "$logic_or",
    "$reduce_and", "$reduce_or", "$reduce_xor", "$reduce_xnor", "$reduce_bool",
    "$lut", "$sop", "$demux", "$bweqx", "$alu", "$macc", "$lcu", "$fa",
}


def paths(path):
    with open(path) as handle:
        design = json.load(handle)
    top = design["modules"]["nvp_top"]
    macros = set(design["modules"]) - {"nvp_top"}

    inputs = {}
    outputs = {}
    for name, port in top["ports"].items():
        for bit in port["bits"]:
            if port["direction"] == "input" and isinstance(bit, int):
                inputs[bit] = name
            elif port["direction"] == "output":
                outputs.setdefault(name, []).append(bit)

    # bit -> input bits it follows in the same cycle
    follows = {}
    unknown = set()

    def link(out_bits, in_bits):
        for bit in out_bits:
            if isinstance(bit, int):
                follows.setdefault(bit, []).extend(b for b in in_bits if isinstance(b, int))

    for cell in top["cells"].values():
        kind = cell["type"]
        conn = cell["connections"]
        # the SRAM macros register their read data, so they end a path like flops
        if kind in SEQUENTIAL or kind in macros:
            continue

        if kind in BITWISE:
            rest = [b for port, bits in conn.items() if port != "Y" and port not in BITWISE[kind]
                    for b in bits]
            for i, bit in enumerate(conn["Y"]):
                # a narrower operand may be sign-extended, so its top bit counts
                mine = [conn[port][min(i, len(conn[port]) - 1)] for port in BITWISE[kind]
                        if conn[port]]
                link([bit], mine + rest)
        elif kind in ("$pmux", "$bmux"):
            cases = conn["B"] if kind == "$pmux" else conn["A"]
            base = [conn["A"]] if kind == "$pmux" else []
            width = len(conn["Y"])
            for i, bit in enumerate(conn["Y"]):
                link([bit], [b[i] for b in base] + cases[i::width] + conn["S"])
        elif kind == "$memrd_v2":
            if int(cell["parameters"]["CLK_ENABLE"], 2) == 0:
                link(conn["DATA"], conn["ADDR"] + conn["EN"])
        elif kind in WHOLE:
            outs = [b for port, bits in conn.items() if port in ("Y", "X", "CO") for b in bits]
            ins = [b for port, bits in conn.items() if port not in ("Y", "X", "CO") for b in bits]
            link(outs, ins)
        else:
            unknown.add(kind)

    if unknown:
        sys.exit("unknown cell types: " + ", ".join(sorted(unknown)))

    # inputs reached from each bit, memoized, without recursion
    reached = {}

    def sources(start):
        stack = [start]
        while stack:
            bit = stack[-1]
            if bit in reached:
                stack.pop()
                continue
            pending = [b for b in follows.get(bit, []) if b not in reached]
            if pending:
                stack.extend(pending)
                continue
            found = {inputs[bit]} if bit in inputs else set()
            for b in follows.get(bit, []):
                found |= reached[b]
            reached[bit] = frozenset(found)
            stack.pop()
        return reached[start]

    found = {}
    for name in sorted(outputs):
        found[name] = set()
        for bit in outputs[name]:
            if isinstance(bit, int):
                found[name] |= sources(bit)
        print(f"{name}: {' '.join(sorted(found[name])) or '-'}")
    return top, found


ASYNC_PINS = ("ARST", "ALOAD", "CLR", "SET")


def reset_readers(top):
    """Cells that read rst_ni or the synchronized reset on a pin that is no async clear."""
    port = top["ports"]["rst_ni"]["bits"][0]
    cells = top["cells"]

    def readers(bits):
        for name, cell in cells.items():
            for pin, wires in cell["connections"].items():
                if cell["port_directions"].get(pin) == "input" and set(wires) & bits:
                    yield name, cell, pin

    synchronizer = [(name, cell, pin) for name, cell, pin in readers({port})]
    wrong = [(cell, pin) for _, cell, pin in synchronizer if pin not in ASYNC_PINS]
    outputs = {b for _, cell, _ in synchronizer for b in cell["connections"].get("Q", [])}
    # the synchronized reset is the output bit that reaches async pins outside the synchronizer
    inside = {name for name, _, _ in synchronizer}
    reset = {b for b in outputs
             if any(pin in ASYNC_PINS and name not in inside for name, _, pin in readers({b}))}
    if not reset:
        sys.exit("no synchronized reset found")
    wrong += [(cell, pin) for name, cell, pin in readers(reset)
              if pin not in ASYNC_PINS and name not in inside]
    clears = sum(1 for _, _, pin in readers(reset) if pin in ASYNC_PINS)
    print(f"synchronized reset: {clears} asynchronous flop pins")
    for cell, pin in wrong:
        print(f"reset read by {cell['type']} pin {pin} at {cell['attributes'].get('src', '?')}")
    return not wrong


def specified(path):
    """The table of same-cycle outputs under "Port timing"."""
    lines = open(path).read().split("\n")
    start = lines.index("Port timing")
    header = next(i for i in range(start, len(lines))
                  if lines[i].startswith("Output ") and "Inputs of the same cycle" in lines[i])
    table = {}
    last = None
    for line in lines[header + 2:]:
        if line.startswith("="):
            return table
        names = re.findall(r"``(\w+)``", line)
        if line[:1] != " ":
            if not names:
                break
            last = names[0]
            table[last] = set(names[1:])
        else:
            table[last] |= set(names)
    sys.exit(f"no table of same-cycle outputs under Port timing in {path}")


def main(netlist, spec):
    top, found = paths(netlist)
    wanted = specified(spec)
    good = True
    for name, inputs in found.items():
        if inputs != wanted.get(name, set()):
            print(f"{name}: specified {' '.join(sorted(wanted.get(name, set()))) or '-'}")
            good = False
    for name in set(wanted) - set(found):
        print(f"{name}: specified but not an output")
        good = False
    good = reset_readers(top) and good
    if not good:
        sys.exit("port paths differ from the specification")
    print("port paths as specified")


if __name__ == "__main__":
    main(sys.argv[1], sys.argv[2])
