#!/usr/bin/env python3
"""Where the detailed routing violations of a unit layout lie, from a TritonRoute report and syn/drc_summary.tcl."""
import re
import sys
from collections import Counter, defaultdict

PIN_MARGIN = 5.0
PORT_MARGIN = 10.0
POWER_MARGIN = 0.5
TILE = 50.0
BUCKET = 25.0

# OpenROAD keeps at most this many markers of one violation type in a report
# and drops the rest without a word
TYPE_LIMIT = 10000

CLASSES = ("macro pins", "power grid", "port pins", "over a macro", "channel", "elsewhere")

NUMBER = r"(-?\d+(?:\.\d*)?)"
TYPE = re.compile(r"\s*violation type: (.+)")
SOURCES = re.compile(r"\s*srcs:(.*)")
NOTE = re.compile(r"\s*(comment|congestion information): .*")
BBOX = re.compile(rf"\s*bbox = \(\s*{NUMBER},\s*{NUMBER}\s*\)\s*-\s*\(\s*{NUMBER},\s*{NUMBER}\s*\)"
                  r"\s*on Layer (\S+)\s*")
SOURCE_KINDS = ("net", "inst", "iterm", "bterm", "obstruction")


class SummaryError(Exception):
    pass


def read_text(path):
    try:
        with open(path) as file:
            return file.read()
    except OSError as error:
        raise SummaryError(f"cannot read {path}: {error.strerror}")


def read_report(path):
    markers = []
    marker = None
    for number, line in enumerate(read_text(path).splitlines(), 1):
        where = f"{path}:{number}"
        match = TYPE.fullmatch(line)
        if match:
            if marker is not None:
                raise SummaryError(f"{where}: violation before the bbox of the last one")
            marker = {"type": match[1].strip(), "sources": None}
            continue
        if marker is None:
            raise SummaryError(f"{where}: unparsed line {line!r}")
        match = SOURCES.fullmatch(line)
        if match and marker["sources"] is None:
            marker["sources"] = []
            for token in match[1].split():
                kind, colon, name = token.partition(":")
                if not colon or kind not in SOURCE_KINDS:
                    raise SummaryError(f"{where}: unknown source {token!r}")
                marker["sources"].append((kind, name))
            continue
        if marker["sources"] is not None and NOTE.fullmatch(line):
            continue
        match = BBOX.fullmatch(line)
        if match and marker["sources"] is not None:
            x0, y0, x1, y1 = (float(value) for value in match.groups()[:4])
            marker["box"] = (min(x0, x1), min(y0, y1), max(x0, x1), max(y0, y1))
            marker["layer"] = match[5]
            markers.append(marker)
            marker = None
            continue
        raise SummaryError(f"{where}: unparsed line {line!r}")
    if marker is not None:
        raise SummaryError(f"{path}: last violation has no bbox")
    if not markers:
        raise SummaryError(f"{path}: no violations in the report (a clean route leaves it empty, see the route log)")
    return markers


class Grid:
    def __init__(self):
        self.buckets = defaultdict(list)

    def span(self, box):
        return [(x, y) for x in range(int(box[0] // BUCKET), int(box[2] // BUCKET) + 1)
                for y in range(int(box[1] // BUCKET), int(box[3] // BUCKET) + 1)]

    def add(self, box, item):
        for key in self.span(box):
            self.buckets[key].append((box, item))

    def find(self, box, margin=0.0):
        box = grow(box, margin)
        seen = set()
        for key in self.span(box):
            for shape, item in self.buckets.get(key, ()):
                if id(item) not in seen and touches(shape, box):
                    seen.add(id(item))
                    yield item


def grow(box, margin):
    return (box[0] - margin, box[1] - margin, box[2] + margin, box[3] + margin)


def touches(a, b):
    return a[0] <= b[2] and b[0] <= a[2] and a[1] <= b[3] and b[1] <= a[3]


def inside(point, box):
    return box[0] <= point[0] <= box[2] and box[1] <= point[1] <= box[3]


def read_layout(path):
    layout = {"layers": {}, "macros": [], "ports": Grid(), "power": Grid(), "cells": Counter()}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        fields = line.split()
        try:
            kind = fields[0]
            if kind == "layer":
                layout["layers"][fields[1]] = int(fields[2])
            elif kind in ("die", "core"):
                layout[kind] = tuple(float(value) for value in fields[1:5])
            elif kind == "macro":
                box = tuple(float(value) for value in fields[3:7])
                pins = tuple(float(value) for value in fields[8:12]) if int(fields[7]) else None
                layout["macros"].append({"name": fields[1], "orient": fields[2], "box": box,
                                         "pin count": int(fields[7]), "pins": pins})
            elif kind == "tile":
                if float(fields[1]) != TILE:
                    raise ValueError
            elif kind == "cells":
                layout["cells"][int(fields[1]), int(fields[2])] = float(fields[3])
            elif kind == "port":
                layout["ports"].add(tuple(float(value) for value in fields[2:6]), fields[1])
            elif kind == "via":
                bottom, top = layout["layers"][fields[1]], layout["layers"][fields[2]]
                layout["power"].add(tuple(float(value) for value in fields[3:7]),
                                    (bottom, top, f"via {fields[1]}-{fields[2]}"))
            elif kind == "wire":
                level = layout["layers"][fields[2]]
                layout["power"].add(tuple(float(value) for value in fields[3:7]),
                                    (level, level, f"{fields[1]} {fields[2]}"))
            else:
                raise ValueError
        except (IndexError, ValueError, KeyError):
            raise SummaryError(f"{path}:{number}: unparsed line {line!r}")
    for key in ("die", "core"):
        if key not in layout:
            raise SummaryError(f"{path}: no {key} area")
    for index, macro in enumerate(sorted(layout["macros"], key=lambda m: (m["box"][0], m["box"][1]))):
        macro["label"] = f"M{index + 1}"
        macro["side"] = pin_side(macro)
    return layout


def pin_side(macro):
    if macro["pins"] is None:
        return "none"
    x0, y0, x1, y1 = macro["box"]
    px0, py0, px1, py1 = macro["pins"]
    if px1 - px0 >= py1 - py0:
        return "bottom" if py0 - y0 <= y1 - py1 else "top"
    return "left" if px0 - x0 <= x1 - px1 else "right"


def channels(layout):
    """Gaps between macros along each column and between columns, core edges included."""
    core = layout["core"]
    columns = []
    for macro in sorted(layout["macros"], key=lambda m: m["box"][0]):
        if columns and macro["box"][0] < columns[-1]["x1"]:
            columns[-1]["macros"].append(macro)
            columns[-1]["x1"] = max(columns[-1]["x1"], macro["box"][2])
        else:
            columns.append({"x0": macro["box"][0], "x1": macro["box"][2], "macros": [macro]})

    found = []
    for number, column in enumerate(columns, 1):
        stack = sorted(column["macros"], key=lambda m: m["box"][1])
        for below, above in zip([None] + stack, stack + [None]):
            y0 = below["box"][3] if below else core[1]
            y1 = above["box"][1] if above else core[3]
            if y1 <= y0:
                continue
            rows = [m for m, side in ((below, "top"), (above, "bottom")) if m and m["side"] == side]
            ends = " and ".join(m["label"] if m else "core edge" for m in (below, above))
            found.append({"name": f"column {number}, {ends}", "box": (column["x0"], y0, column["x1"], y1),
                          "width": y1 - y0, "rows": rows})
    for left, right in zip([None] + columns, columns + [None]):
        x0 = left["x1"] if left else core[0]
        x1 = right["x0"] if right else core[2]
        if x1 <= x0:
            continue
        sides = (("right", left), ("left", right))
        rows = [m for side, column in sides if column for m in column["macros"] if m["side"] == side]
        ends = " and ".join(f"column {columns.index(c) + 1}" if c else "core edge" for c in (left, right))
        found.append({"name": f"between {ends}", "box": (x0, core[1], x1, core[3]),
                      "width": x1 - x0, "rows": rows})
    return found


def classify(marker, layout, gaps):
    box = marker["box"]
    center = ((box[0] + box[2]) / 2, (box[1] + box[3]) / 2)
    for macro in layout["macros"]:
        if macro["pins"] and touches(grow(macro["pins"], PIN_MARGIN), box):
            return "macro pins", macro["label"]
    level = layout["layers"].get(marker["layer"])
    if level is not None:
        for bottom, top, label in layout["power"].find(box, POWER_MARGIN):
            if bottom <= level <= top:
                return "power grid", label
    for port in layout["ports"].find(box, PORT_MARGIN):
        return "port pins", ""
    for macro in layout["macros"]:
        if inside(center, macro["box"]):
            return "over a macro", macro["label"]
    for gap in gaps:
        if inside(center, gap["box"]):
            return "channel", gap["name"]
    return "elsewhere", "core" if inside(center, layout["core"]) else "outside the core"


def table(title, rows, columns):
    print(f"\n{title}")
    widths = [max(len(str(row[index])) for row in rows + [columns]) for index in range(len(columns))]
    for row in [columns] + rows:
        print("  " + "  ".join(str(cell).rjust(width) if re.fullmatch(r"[\d.]+", str(cell)) else
                               str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())


def summarize(markers, layout, report):
    gaps = channels(layout)
    for marker in markers:
        if marker["layer"] != "-" and marker["layer"] not in layout["layers"]:
            raise SummaryError(f"{report}: layer {marker['layer']} is not in the layout's technology")
        marker["class"], marker["where"] = classify(marker, layout, gaps)

    die = layout["die"]
    print(f"{report}: {len(markers)} violations, die {die[2] - die[0]:.1f} x {die[3] - die[1]:.1f} um, "
          f"{len(layout['macros'])} macros")

    layers = sorted({m["layer"] for m in markers}, key=lambda name: layout["layers"].get(name, -1))
    by_type = Counter((m["type"], m["layer"]) for m in markers)
    types = sorted({m["type"] for m in markers}, key=lambda name: -sum(by_type[name, l] for l in layers))
    table("Violations by type and layer",
          [[name] + [by_type[name, layer] or "." for layer in layers] + [sum(by_type[name, l] for l in layers)]
           for name in types], ["type"] + layers + ["total"])

    for name in types:
        if sum(by_type[name, l] for l in layers) >= TYPE_LIMIT:
            print(f"  {name}: the report holds only the first {TYPE_LIMIT} of this type, so every figure "
                  "below counts a sample of it (the route log gives the full count)")

    by_class = Counter(m["class"] for m in markers)
    table("Violations by location", [[name, by_class[name]] for name in CLASSES], ["location", "count"])
    for name in ("macro pins", "power grid", "over a macro", "elsewhere"):
        where = Counter(m["where"] for m in markers if m["class"] == name)
        if where:
            print(f"  {name}: " + ", ".join(f"{label} {count}" for label, count in where.most_common(8)))

    in_gap = Counter()
    for marker in markers:
        box = marker["box"]
        center = ((box[0] + box[2]) / 2, (box[1] + box[3]) / 2)
        for gap in gaps:
            if inside(center, gap["box"]):
                in_gap[gap["name"]] += 1
                break
    by_where = Counter(m["where"] for m in markers if m["class"] == "channel")
    table("Channels (all: every violation inside, also those at pins, power or ports)",
          [[gap["name"], f"{gap['width']:.1f}", len(gap["rows"]), sum(m["pin count"] for m in gap["rows"]),
            by_where[gap["name"]], in_gap[gap["name"]]] for gap in gaps],
          ["channel", "width um", "pin rows", "pins", "channel", "all"])

    table("Macros", [[m["label"], m["name"], m["orient"], m["side"], m["pin count"],
                      f"{m['box'][0]:.1f} {m['box'][1]:.1f}"]
                     for m in sorted(layout["macros"], key=lambda m: int(m["label"][1:]))],
          ["label", "instance", "orient", "pins", "count", "origin"])

    tiles = defaultdict(list)
    for marker in markers:
        box = marker["box"]
        tiles[int((box[0] + box[2]) / 2 // TILE), int((box[1] + box[3]) / 2 // TILE)].append(marker)
    rows = []
    for (x, y), inside_tile in sorted(tiles.items(), key=lambda item: -len(item[1]))[:10]:
        center = ((x + 0.5) * TILE, (y + 0.5) * TILE)
        region = next((m["label"] for m in layout["macros"] if inside(center, m["box"])), None) or \
            next((g["name"] for g in gaps if inside(center, g["box"])), "outside the core")
        classes = Counter(f"{m['class']} {m['where']}".strip() for m in inside_tile).most_common(2)
        kind = Counter(f"{m['type']} {m['layer']}" for m in inside_tile).most_common(1)[0][0]
        density = layout["cells"][x, y] / TILE / TILE * 100
        rows.append([f"{x * TILE:.0f} {y * TILE:.0f}", len(inside_tile), f"{density:.0f}", region, kind,
                     ", ".join(f"{name} {count}" for name, count in classes)])
    table(f"Densest {TILE:.0f} um tiles (lower left corner, cells in % of the tile)", rows,
          ["tile", "count", "cells", "centre in", "main type", "main locations"])

    nets = Counter(name for m in markers for kind, name in m["sources"] if kind == "net")
    without = sum(1 for m in markers if not any(kind == "net" for kind, _ in m["sources"]))
    table("Nets with the most violations", [[name, count] for name, count in nets.most_common(15)],
          ["net", "count"])
    print(f"  {without} violations name no net")


def main():
    if len(sys.argv) != 3:
        print("usage: drc_summary.py DRC_REPORT LAYOUT_DUMP", file=sys.stderr)
        return 2
    try:
        layout = read_layout(sys.argv[2])
        summarize(read_report(sys.argv[1]), layout, sys.argv[1])
    except SummaryError as error:
        print(f"FAIL drc summary: {error}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
