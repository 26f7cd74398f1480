#!/usr/bin/env python3
# =============================================================================
# cells.py : cells and area per unit from Yosys statistics
# =============================================================================
"""Sum the per-module statistics of one or more synth_stat.txt files into
cells per unit, counting every instance below erc_top. A module that one file
leaves as a black box is taken from the file that synthesized it."""

import re
import sys
from collections import defaultdict

HEADER = re.compile(r"^=== (.+) ===$")
CELLS = re.compile(r"^\s+(\d+)\s+(\S+)\s+cells$")
SUBMODULE = re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$")
CELL_TYPE = re.compile(r"^\s+(\d+)\s+(\S+)\s{3}(\S+)$")
AREA = re.compile(r"^\s+Chip area for module '\\?(\S+)': ([0-9.eE+]+)$")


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


def base(name):
    return name.split("$")[0]


def main():
    if len(sys.argv) < 2:
        sys.exit("usage: cells.py synth_stat.txt [synth_stat.txt ...]")
    modules = {}
    for path in sys.argv[1:]:
        parse(path, modules)
    if "erc_top" not in modules:
        sys.exit("cells.py: no erc_top in the statistics")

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

    walk("erc_top", 1)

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
    cells, area = total("erc_top")
    print(f"== cells erc_top {cells:,}, area {area:,.0f} um2")


if __name__ == "__main__":
    main()
