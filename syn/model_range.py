#!/usr/bin/env python3
# =============================================================================
# model_range.py : slowest input edge a timing model holds
# =============================================================================
"""Print the slowest edge, in ps, that a Liberty model of a unit was taken
with. A model whose tables are indexed by an input or constrained pin
transition gives the largest index of those tables. A model of scalar
values was found with sharp edges, and the library's default_max_transition
is the range instead. It is taken from every library of the corner that
holds a cell of the unit netlist, and the smallest of them is used."""

import argparse
import gzip
import re
import sys

TIME_UNIT = re.compile(r'^\s*time_unit\s*:\s*"?1(ps|ns)"?\s*;')
TEMPLATE = re.compile(r"^\s*lu_table_template\s*\(\s*(\w+)\s*\)\s*\{")
VARIABLE = re.compile(r"^\s*variable_([123])\s*:\s*(\w+)\s*;")
INDEX = re.compile(r'^\s*index_([123])\s*\(\s*"([^"]*)"\s*\)\s*;')
CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")\s]+)"?\s*\)\s*\{')
DEFAULT_MAX = re.compile(r"^\s*default_max_transition\s*:\s*([0-9.eE+-]+)\s*;")
INSTANCE = re.compile(r"^\s*(\w+)\s+\S+\s*\(\s*(\.|$)")
INPUT_VARIABLES = {"input_net_transition", "constrained_pin_transition", "related_pin_transition"}
SCALE = {"ps": 1.0, "ns": 1000.0}


def lines_of(path):
    opener = gzip.open if path.endswith(".gz") else open
    with opener(path, "rt", encoding="utf-8") as text:
        yield from text


def model_range(path):
    """Largest input transition index of the model tables in ps, or None."""
    scale = None
    template = None
    variables = {}
    largest = None
    for line in lines_of(path):
        if match := TIME_UNIT.match(line):
            scale = SCALE[match.group(1)]
        elif match := TEMPLATE.match(line):
            template = match.group(1)
            variables = {}
        elif template and (match := VARIABLE.match(line)):
            variables[match.group(1)] = match.group(2)
        elif template and (match := INDEX.match(line)):
            if variables.get(match.group(1)) in INPUT_VARIABLES:
                if scale is None:
                    sys.exit(f"model_range.py: no time_unit before the tables of {path}")
                values = [float(value) * scale for value in match.group(2).split(",")]
                largest = max(values + ([largest] if largest is not None else []))
        elif CELL.match(line):
            template = None
    return largest


def netlist_cells(path):
    cells = set()
    for line in lines_of(path):
        if match := INSTANCE.match(line):
            cells.add(match.group(1))
    return cells


def library_range(path, used):
    """default_max_transition in ps if the library holds a used cell."""
    scale = None
    limit = None
    holds = False
    for line in lines_of(path):
        if match := TIME_UNIT.match(line):
            scale = SCALE[match.group(1)]
        elif limit is None and (match := DEFAULT_MAX.match(line)):
            if scale is None:
                sys.exit(f"model_range.py: no time_unit before default_max_transition in {path}")
            limit = float(match.group(1)) * scale
        elif (match := CELL.match(line)) and match.group(1) in used:
            holds = True
            break
    return limit if holds else None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("model")
    parser.add_argument("netlist")
    parser.add_argument("libs", nargs="+")
    args = parser.parse_args()

    largest = model_range(args.model)
    if largest is not None:
        print(f"{largest:.1f} model")
        return
    used = netlist_cells(args.netlist)
    if not used:
        sys.exit(f"model_range.py: no cell instances in {args.netlist}")
    limits = [limit for limit in (library_range(lib, used) for lib in args.libs) if limit is not None]
    if not limits:
        sys.exit("model_range.py: no library of the unit cells gives default_max_transition")
    print(f"{min(limits):.1f} library")


if __name__ == "__main__":
    main()
