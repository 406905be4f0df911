#!/usr/bin/env python3
# =============================================================================
# cells_per_instance.py : cells, registers, macros and area per unit instance
# =============================================================================
# Usage: tools/cells_per_instance.py <netlist.v> <cells.rpt> <top>
# Reads the hierarchical netlist written by gatesyn and the cell areas of its
# cell report. Every cell below a top-level instance counts towards that
# instance, so shared helper modules count where they are used. The engine is
# split one level further (u_engine/u_stolt, u_engine/u_fft and so on).
import re
import sys
from collections import defaultdict

SPLIT_INSTANCES = ("u_engine",)
REGISTER_CELL = re.compile(r"^sg13g2_(s?df|dl)")
MACRO_CELL = re.compile(r"^RM_IHPSG13_")


def fail(message):
    print(f"cells_per_instance: {message}", file=sys.stderr)
    sys.exit(1)


def read_areas(path):
    areas = {}
    row = re.compile(r"^\s+(\d+)\s+([\d.]+)\s+(\S+)$")
    with open(path) as handle:
        for line in handle:
            match = row.match(line)
            if match and match.group(3) not in ("cells",):
                count, area, cell = int(match.group(1)), float(match.group(2)), match.group(3)
                if count > 0:
                    areas[cell] = area / count
    return areas


def read_netlist(path):
    modules = {}
    current = None
    header = re.compile(r"^module\s+(\S+?)\s*\(")
    instance = re.compile(r"^\s+(\\?\S+)\s+(\\\S+|\S+)\s*\($")
    with open(path) as handle:
        for line in handle:
            match = header.match(line)
            if match:
                current = {"cells": defaultdict(int), "children": []}
                modules[match.group(1)] = current
                continue
            if line.startswith("endmodule"):
                current = None
                continue
            if current is None:
                continue
            match = instance.match(line)
            if match and match.group(1) not in ("module", "input", "output", "wire", "assign"):
                kind, name = match.group(1), match.group(2).lstrip("\\")
                if kind.startswith("sg13g2_") or MACRO_CELL.match(kind):
                    current["cells"][kind] += 1
                else:
                    current["children"].append((kind, name))
    return modules


def main():
    if len(sys.argv) != 4:
        fail("usage: cells_per_instance.py <netlist.v> <cells.rpt> <top>")
    netlist, report, top = sys.argv[1:]
    areas = read_areas(report)
    modules = read_netlist(netlist)
    if top not in modules:
        fail(f"no module {top} in {netlist}")

    totals = defaultdict(lambda: [0, 0, 0, 0.0])

    def add(bucket, module, depth_path):
        entry = modules.get(module)
        if entry is None:
            fail(f"module {module} under {depth_path} is not in the netlist")
        for kind, count in entry["cells"].items():
            if kind not in areas:
                fail(f"cell {kind} has no area in {report}")
            row = totals[bucket]
            if MACRO_CELL.match(kind):
                row[2] += count
            else:
                row[0] += count
                if REGISTER_CELL.match(kind):
                    row[1] += count
            row[3] += count * areas[kind]
        for kind, name in entry["children"]:
            add(bucket, kind, f"{depth_path}/{name}")

    top_entry = modules[top]
    modules["__top_own__"] = {"cells": top_entry["cells"], "children": []}
    add("(top glue)", "__top_own__", top)
    for kind, name in top_entry["children"]:
        if name in SPLIT_INSTANCES:
            modules[f"__own_{name}__"] = {"cells": modules[kind]["cells"], "children": []}
            add(f"{name} (glue)", f"__own_{name}__", name)
            for child_kind, child_name in modules[kind]["children"]:
                add(f"{name}/{child_name}", child_kind, f"{name}/{child_name}")
        else:
            add(name, kind, name)

    print(f"{'instance':<28} {'cells':>9} {'registers':>9} {'macros':>6} {'area (um2)':>14}")
    grand = [0, 0, 0, 0.0]
    for bucket in sorted(totals):
        cells, registers, macros, area = totals[bucket]
        print(f"{bucket:<28} {cells:>9} {registers:>9} {macros:>6} {area:>14.1f}")
        for index, value in enumerate((cells, registers, macros, area)):
            grand[index] += value
    print(f"{'total':<28} {grand[0]:>9} {grand[1]:>9} {grand[2]:>6} {grand[3]:>14.1f}")


if __name__ == "__main__":
    main()
