#!/usr/bin/env python3
"""Flops and SRAM macro outputs behind each named output of a Yosys netlist, for tb_gate."""

import argparse
import re
import sys

TOKEN = re.compile(r"\\\S+|[A-Za-z_][A-Za-z0-9_$]*|\d+'[bhdo][0-9a-fA-FxXzZ_]+|\d+|[{}\[\]:,]")
SEQUENTIAL = re.compile(r"^sg13g2_(s?df|dl|sdl)")


class Module:
    def __init__(self, name):
        self.name = name
        self.ports = []
        self.direction = {}
        self.ranges = {}
        self.assigns = []
        self.cells = []


def plain(name):
    return name[1:] if name.startswith("\\") else name


def verilog_name(name):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return "\\" + name + " "


def parse_netlist(path):
    modules = {}
    module = None
    cell = None
    declaration = re.compile(r"^\s*(input|output|inout|wire)\s+(?:signed\s+)?(\[(-?\d+):(-?\d+)\]\s+)?(\S+)\s*;")
    cell_start = re.compile(r"^\s*(\\?\S+)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$]*)\s*\($")
    connection = re.compile(r"^\s*\.(\\?\S+?)\((.*)\),?\s*$")
    with open(path) as netlist:
        for line in netlist:
            if cell is not None:
                if line.strip().startswith(");"):
                    module.cells.append(cell)
                    cell = None
                    continue
                match = connection.match(line)
                if match:
                    cell[2][plain(match.group(1))] = match.group(2)
                continue
            stripped = line.strip()
            if not stripped or stripped.startswith("(*") or stripped.startswith("/*"):
                continue
            if stripped.startswith("module "):
                name = stripped.split()[1].split("(")[0]
                module = Module(plain(name))
                modules[module.name] = module
                continue
            if stripped.startswith("endmodule"):
                module = None
                continue
            if module is None:
                continue
            match = declaration.match(line)
            if match:
                kind, _, msb, lsb, name = match.groups()
                name = plain(name)
                if msb is not None:
                    module.ranges[name] = (int(msb), int(lsb))
                else:
                    module.ranges.setdefault(name, (0, 0))
                if kind != "wire":
                    module.direction[name] = kind
                continue
            if stripped.startswith("assign "):
                lhs, rhs = stripped[len("assign "):].rstrip(";").split(" = ", 1)
                module.assigns.append((lhs, rhs))
                continue
            match = cell_start.match(line)
            if match:
                cell = (plain(match.group(1)), plain(match.group(2)), {})
    return modules


def expression_bits(module, text):
    """Bits of an expression, most significant first, as (net, bit) or None for a constant."""
    tokens = TOKEN.findall(text)
    position = 0

    def parse():
        nonlocal position
        token = tokens[position]
        if token == "{":
            position += 1
            bits = []
            while True:
                bits += parse()
                if tokens[position] == ",":
                    position += 1
                    continue
                position += 1
                return bits
        if "'" in token:
            position += 1
            width = int(token.split("'")[0])
            return [None] * width
        name = plain(token)
        position += 1
        if position < len(tokens) and tokens[position] == "[":
            high = int(tokens[position + 1])
            if tokens[position + 2] == ":":
                low = int(tokens[position + 3])
                position += 5
            else:
                low = high
                position += 3
            step = -1 if high >= low else 1
            return [(name, bit) for bit in range(high, low + step, step)]
        msb, lsb = module.ranges.get(name, (0, 0))
        step = -1 if msb >= lsb else 1
        return [(name, bit) for bit in range(msb, lsb + step, step)]

    return parse()


def port_bits(module, port):
    msb, lsb = module.ranges.get(port, (0, 0))
    step = -1 if msb >= lsb else 1
    return [(port, bit) for bit in range(msb, lsb + step, step)]


def cell_pins(library_path):
    """Output and input pins of every library cell model."""
    pins = {}
    name = None
    with open(library_path) as library:
        for line in library:
            match = re.match(r"^\s*module\s+(\w+)", line)
            if match:
                name = match.group(1)
                pins[name] = ({}, {})
                continue
            match = re.match(r"^\s*(input|output)\s+(\[\d+:\d+\]\s+)?([\w\s,]+);", line)
            if match and name:
                for pin in match.group(3).replace(" ", "").split(","):
                    pins[name][0 if match.group(1) == "output" else 1][pin] = True
    return pins


def build_drivers(module, modules, library):
    """Driver of every net bit of one module."""
    drivers = {}
    for lhs, rhs in module.assigns:
        left = expression_bits(module, lhs)
        right = expression_bits(module, rhs)
        for target, source in zip(reversed(left), reversed(right)):
            if target is not None:
                drivers[target] = ("assign", source)
    for cell_type, instance, connections in module.cells:
        child = modules.get(cell_type)
        for pin, expression in connections.items():
            bits = expression_bits(module, expression)
            if child is not None:
                if child.direction.get(pin) != "output":
                    continue
                for target, source in zip(reversed(bits), reversed(port_bits(child, pin))):
                    if target is not None:
                        drivers[target] = ("child", instance, cell_type, source)
            elif pin in library.get(cell_type, ({}, {}))[0]:
                for index, target in enumerate(reversed(bits)):
                    if target is not None:
                        drivers[target] = ("cell", instance, cell_type, pin, index, len(bits))
    return drivers


def trace(modules, library, top, port):
    """Flop and macro pins in the combinational fan-in of one top-level output."""
    drivers_of = {}
    cells_of = {}

    def drivers(name):
        if name not in drivers_of:
            drivers_of[name] = build_drivers(modules[name], modules, library)
            cells_of[name] = {cell[1]: cell for cell in modules[name].cells}
        return drivers_of[name]

    found = []
    seen = set()
    # Each entry: instance path (list of (instance, module)), module name, net bit
    stack = [((), top, bit) for bit in port_bits(modules[top], port)]
    while stack:
        path, name, bit = stack.pop()
        key = (path, bit)
        if bit is None or key in seen:
            continue
        seen.add(key)
        module = modules[name]
        driver = drivers(name).get(bit)
        if driver is None:
            if module.direction.get(bit[0]) == "input" and path:
                parent_path = path[:-1]
                parent = parent_path[-1][1] if parent_path else top
                instance = path[-1][0]
                cell = cells_of[parent][instance]
                expression = cell[2].get(bit[0])
                if expression is None:
                    continue
                bits = expression_bits(modules[parent], expression)
                ports = port_bits(module, bit[0])
                for outer, inner in zip(reversed(bits), reversed(ports)):
                    if inner == bit:
                        stack.append((parent_path, parent, outer))
            continue
        if driver[0] == "assign":
            stack.append((path, name, driver[1]))
        elif driver[0] == "child":
            _, instance, child, source = driver
            stack.append((path + ((instance, child),), child, source))
        else:
            _, instance, cell_type, pin, index, width = driver
            hierarchy = [step[0] for step in path] + [instance]
            if SEQUENTIAL.match(cell_type) or cell_type.startswith("RM_IHPSG13"):
                pin_ref = pin if width == 1 else "%s[%d]" % (pin, index)
                found.append((cell_type, hierarchy, pin_ref))
                continue
            cell = cells_of[name][instance]
            for input_pin in library[cell_type][1]:
                expression = cell[2].get(input_pin)
                if expression is not None:
                    for source in expression_bits(module, expression):
                        stack.append((path, name, source))
    return sorted(set((t, tuple(h), p) for t, h, p in found), key=lambda item: (item[1], item[2]))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("top")
    parser.add_argument("output")
    parser.add_argument("--library", action="append", required=True)
    parser.add_argument("--instance", default="u_dut")
    parser.add_argument("ports", nargs="+")
    arguments = parser.parse_args()

    modules = parse_netlist(arguments.netlist)
    if arguments.top not in modules:
        sys.exit("x_cone: no module %s in %s" % (arguments.top, arguments.netlist))
    library = {}
    for path in arguments.library:
        library.update(cell_pins(path))
    missing = {cell[0] for module in modules.values() for cell in module.cells
               if cell[0] not in modules and cell[0] not in library}
    if missing:
        sys.exit("x_cone: no model of " + ", ".join(sorted(missing)))

    lines = ["// Written by dv/gate/x_cone.py from %s" % arguments.netlist,
             "task automatic report_cone(input integer index);",
             "  case (index)"]
    for index, port in enumerate(arguments.ports):
        if port not in modules[arguments.top].direction:
            sys.exit("x_cone: %s is no port of %s" % (port, arguments.top))
        cone = trace(modules, library, arguments.top, port)
        print("%s: %d flop and macro pins in the cone" % (port, len(cone)))
        lines.append("    %d: begin" % index)
        lines.append('      $display("  %d flop and macro pins in the cone of %s");' % (len(cone), port))
        for cell_type, hierarchy, pin in cone:
            reference = ".".join([arguments.instance] + [verilog_name(step) for step in hierarchy])
            reference += "." + pin
            shown = "/".join(hierarchy) + "/" + pin
            lines.append("      if (^(%s) === 1'bx) $display(\"  %s (%s) is unknown\");"
                         % (reference, shown.replace("\\", "\\\\"), cell_type))
        lines.append("    end")
    lines += ["    default: ;", "  endcase", "endtask", ""]
    with open(arguments.output, "w") as output:
        output.write("\n".join(lines))


if __name__ == "__main__":
    main()
