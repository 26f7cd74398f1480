#!/usr/bin/env python3
# =============================================================================
# region_cells.py : region cells per function group
# =============================================================================
"""Print the cells, flops, ICG cells and area of each function group of one
erc_region run of syn/erc_region.tcl, with the total of the plain run. Every
line of the statistics must be understood, or the script fails."""

import argparse
import re
import sys

PATTERNS = {
    "blank": re.compile(r"^\s*$"),
    "title": re.compile(r"^\d+\. Printing statistics\.$"),
    "header": re.compile(r"^=== (.+) ===$"),
    "legend": re.compile(r"^\s+(\+-+|\|).*$"),
    "count": re.compile(r"^\s+(\d+|-)\s+-\s+(wires|wire bits|public wires|public wire bits|ports|port bits"
                        r"|memories|memory bits|processes|submodules)$"),
    "instance": re.compile(r"^\s+(\d+)\s+-\s{3}(\S+)$"),
    "cells": re.compile(r"^\s+(\d+)\s+([0-9.]+)\s+cells$"),
    "type": re.compile(r"^\s+(\d+)\s+([0-9.]+)\s{3}(\S+)$"),
    "module": re.compile(r"^\s+(\d+)\s+([0-9.]+)\s(\S+)$"),
    "area": re.compile(r"^\s+Chip area for (?:top )?module '\\?(\S+)': ([0-9.]+)$"),
    "sequential": re.compile(r"^\s+of which used for sequential elements: .*$"),
}


def parse(path):
    modules = {}
    name = None
    with open(path, encoding="utf-8") as stat:
        for number, line in enumerate(stat, 1):
            line = line.rstrip("\n")
            kind = next((key for key, pattern in PATTERNS.items() if pattern.match(line)), None)
            if kind is None:
                sys.exit(f"region_cells.py: {path}:{number}: unparsed line '{line}'")
            match = PATTERNS[kind].match(line)
            if kind == "header":
                name = match.group(1)
                modules[name] = {"cells": None, "area": None, "types": {}}
            elif name is None or name == "design hierarchy":
                continue
            elif kind == "cells":
                modules[name]["cells"] = int(match.group(1))
            elif kind == "type":
                modules[name]["types"][match.group(3)] = int(match.group(1))
            elif kind == "area":
                modules[name]["area"] = float(match.group(2))
    for name, module in modules.items():
        if name != "design hierarchy" and module["area"] is None:
            sys.exit(f"region_cells.py: {path}: no area for module {name}")
    return modules


def row(title, cells, flops, icg, area):
    return f"{title:<44} {cells:>7,} {flops:>6,} {icg:>5,} {area:>9.1f}"


def kinds(module):
    flops = sum(count for cell, count in module["types"].items() if cell.startswith("DFF"))
    icg = sum(count for cell, count in module["types"].items() if cell.startswith("ICG"))
    cells = module["cells"] if module["cells"] is not None else sum(module["types"].values())
    return cells, flops, icg


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["0", "1"], required=True, help="STREAM parameter")
    parser.add_argument("folder")
    args = parser.parse_args()

    groups = []
    with open(f"{args.folder}/groups.txt", encoding="utf-8") as listing:
        for line in listing:
            key, title = line.rstrip("\n").split("\t")
            groups.append((key, title))
    grouped = parse(f"{args.folder}/group_stat.txt")
    plain = parse(f"{args.folder}/plain_stat.txt")

    top = grouped.get("erc_region")
    if top is None or top["types"]:
        sys.exit("region_cells.py: cells left in erc_region outside the groups")
    print(f"== erc_region, {'STREAM' if args.build == '1' else 'TRIG'}")
    print(f"{'Function':<44} {'Cells':>7} {'Flops':>6} {'ICG':>5} {'Area um2':>9}")
    total = [0, 0, 0, 0.0]
    for key, title in groups:
        module = grouped.get(f"erc_region_{key}")
        if module is None:
            print(row(title, 0, 0, 0, 0.0))
            continue
        cells, flops, icg = kinds(module)
        print(row(title, cells, flops, icg, module["area"]))
        for index, value in enumerate((cells, flops, icg, module["area"])):
            total[index] += value
    print(row("Sum of the groups", *total))
    if "erc_region" not in plain:
        sys.exit("region_cells.py: no erc_region in the plain run")
    print(row("erc_region mapped as one module", *kinds(plain["erc_region"]), plain["erc_region"]["area"]))


if __name__ == "__main__":
    main()
