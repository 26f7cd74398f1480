#!/usr/bin/env python3
# =============================================================================
# cells.py : cells and area per unit from Yosys statistics
# =============================================================================
"""Sum the per-module statistics of one or more synth_stat.txt files into
cells per unit, counting every instance below the top. A module that one file
leaves as a black box is taken from the file that synthesized it, and a black
box named by --open is listed without cells.

With --chip, the tables of one core column and of each build's periphery at
full width are joined into the full-chip count. A periphery table that
holds a synthesized matrix is taken without it."""

import argparse
import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)$")
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.eE+]+)$")
KNOWN = re.compile(r"^\s*$|^\s+[+|]|^\s+(\d+|-)\s+-\s+(wires|wire bits|public wires|public wire bits|ports"
                   r"|port bits|memories|memory bits|processes|submodules)$"
                   r"|^\s+of which used for sequential elements: [0-9.]+ \((?:[0-9.]+|-?nan)%\)$"
                   r"|^\s+Area for cell type \\?\S+ is unknown!$")


def parse(path, modules):
    name = None
    with open(path, encoding="utf-8") as stat:
        for line in stat:
            line = line.rstrip("\n")
            match = HEADER.match(line)
            if match:
                name = match.group(1)
                if name == "design hierarchy":
                    name = None
                    continue
                modules[name] = {"cells": 0, "area": 0.0, "children": defaultdict(int), "types": {}}
                continue
            if name is None:
                continue
            module = modules[name]
            if match := CELLS.match(line):
                module["cells"] = int(match.group(1))
            elif match := SUBMODULE.match(line):
                module["children"][match.group(2)] += int(match.group(1))
            elif match := CELL_TYPE.match(line):
                module["types"][match.group(3)] = int(match.group(1))
            elif match := AREA.match(line):
                module["area"] = float(match.group(2))
            elif not KNOWN.match(line):
                sys.exit(f"cells.py: line not understood in {path}: {line}")


def base(name):
    return name.split("$")[0]


def read_table(path):
    units = {}
    top = None
    with open(path, encoding="utf-8") as table:
        for line in table:
            fields = line.split()
            if line.startswith("== cells"):
                top = (fields[2], int(fields[3].strip(",").replace(",", "")),
                       float(fields[5].replace(",", "")))
            elif len(fields) >= 5 and fields[0].startswith("erc_") and fields[-2][0].isdigit():
                units[fields[0]] = (int(fields[-2].replace(",", "")), float(fields[-1].replace(",", "")))
    if top is None:
        sys.exit(f"cells.py: no total line in {path}")
    return units, top


def chip(columns, column_path, periph_paths):
    units, _ = read_table(column_path)
    if "erc_matrix" not in units:
        sys.exit(f"cells.py: no erc_matrix in {column_path}")
    matrix_cells, matrix_area = units["erc_matrix"]
    matrix_cells *= columns
    matrix_area *= columns
    print(f"{'Part':<32} {'Cells':>13} {'Area um2':>12}")
    print(f"{f'erc_matrix, {columns} x one column':<32} {matrix_cells:>13,} {matrix_area:>12,.0f}")
    for path in periph_paths:
        periph_units, (top, cells, area) = read_table(path)
        # A periphery synthesized with its matrix lists it as a unit
        if "erc_matrix" in periph_units:
            cells -= periph_units["erc_matrix"][0]
            area -= periph_units["erc_matrix"][1]
        print(f"{f'{top} without the matrix':<32} {cells:>13,} {area:>12,.0f}")
        print(f"== chip {top} {matrix_cells + cells:,} cells, {matrix_area + area:,.0f} um2")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", default="erc_top")
    parser.add_argument("--open", action="append", default=[], help="a black box left out of the count")
    parser.add_argument("--chip", type=int, help="core columns of the full matrix")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()
    if args.chip:
        chip(args.chip, args.files[0], args.files[1:])
        return

    modules = {}
    for path in args.files:
        parse(path, modules)
    for name in args.open:
        modules.setdefault(name, {"cells": 0, "area": 0.0, "children": defaultdict(int), "types": {}})
    if args.top not in modules:
        sys.exit(f"cells.py: no {args.top} in the statistics")

    # Black boxes listed as cell types become children
    for module in modules.values():
        for cell_type, count in module["types"].items():
            if cell_type in modules and cell_type not in module["children"]:
                module["children"][cell_type] += count
                module["cells"] -= count

    totals = {}

    def total(name):
        if name not in totals:
            module = modules.get(name)
            if module is None:
                sys.exit(f"cells.py: no statistics for module {name}")
            cells = module["cells"]
            area = module["area"]
            for child, count in module["children"].items():
                child_cells, child_area = total(child)
                cells += count * child_cells
                area += count * child_area
            totals[name] = (cells, area)
        return totals[name]

    instances = defaultdict(int)

    def walk(name, count):
        instances[name] += count
        for child, number in modules[name]["children"].items():
            walk(child, count * number)

    walk(args.top, 1)

    units = defaultdict(lambda: {"instances": 0, "each": [], "cells": 0, "area": 0.0})
    for name, count in instances.items():
        cells, area = total(name)
        unit = units[base(name)]
        unit["instances"] += count
        unit["each"].append(cells)
        unit["cells"] += count * cells
        unit["area"] += count * area

    print(f"{'Unit':<16} {'Instances':>9} {'Cells each':>19} {'Cells in all':>13} {'Area um2':>12}")
    for name in sorted(units, key=lambda key: -units[key]["cells"]):
        unit = units[name]
        low, high = min(unit["each"]), max(unit["each"])
        each = f"{low:,}" if low == high else f"{low:,} to {high:,}"
        print(f"{name:<16} {unit['instances']:>9,} {each:>19} {unit['cells']:>13,} {unit['area']:>12,.0f}")
    for name in args.open:
        print(f"{name} is a black box and is not counted")
    cells, area = total(args.top)
    print(f"== cells {args.top} {cells:,}, area {area:,.0f} um2")


if __name__ == "__main__":
    main()
