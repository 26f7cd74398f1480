#!/usr/bin/env python3
# =============================================================================
# model_check.py : port arcs of a timing model against its netlist
# =============================================================================
"""Compare the arcs of a Liberty model written by write_timing_model with the
port paths that syn/model.tcl found in the unit netlist. Every input that
reaches a flop needs setup and hold arcs, every output driven from a flop a
clock-to-output arc, and every port-to-port path a combinational arc. An arc
without a path fails as well, and so does any line that cannot be read."""

import argparse
import re
import sys
from collections import defaultdict

PIN = re.compile(r'^\s*pin\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
BUS = re.compile(r'^\s*bus\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
TIMING = re.compile(r"^\s*timing\s*\(\s*\)\s*\{")
RELATED = re.compile(r'^\s*related_pin\s*:\s*"?([^";]+)"?\s*;')
TYPE = re.compile(r"^\s*timing_type\s*:\s*(\w+)\s*;")
CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")]+)"?\s*\)\s*\{')


def read_model(path, clock):
    """Arcs of the model cell as sets keyed by kind."""
    arcs = defaultdict(set)
    cells = []
    pin = None
    timing = None
    with open(path, encoding="utf-8") as lib:
        for line in lib:
            if match := CELL.match(line):
                cells.append(match.group(1))
            elif match := PIN.match(line):
                pin = match.group(1)
            elif BUS.match(line):
                pin = None
            elif TIMING.match(line):
                if pin is None:
                    sys.exit(f"model_check.py: timing group outside a pin in {path}")
                timing = {"pin": pin, "related": None}
            elif timing is not None and (match := RELATED.match(line)):
                timing["related"] = match.group(1)
            elif timing is not None and (match := TYPE.match(line)):
                kind = match.group(1)
                related = timing["related"]
                if kind in ("setup_rising", "hold_rising", "rising_edge"):
                    if related != clock:
                        sys.exit(f"model_check.py: {kind} of {pin} on {related}, not {clock}")
                    arcs[kind].add(pin)
                elif kind == "combinational":
                    if related is None:
                        sys.exit(f"model_check.py: combinational arc of {pin} without a pin")
                    arcs[kind].add((related, pin))
                elif kind in ("min_clock_tree_path", "max_clock_tree_path"):
                    arcs[kind].add(pin)
                else:
                    sys.exit(f"model_check.py: timing type {kind} of {pin} not known")
                timing = None
    if len(cells) != 1:
        sys.exit(f"model_check.py: {len(cells)} cells in {path}, not one")
    return arcs


def read_expect(path):
    checks = set()
    launches = set()
    through = set()
    with open(path, encoding="utf-8") as expect:
        for line in expect:
            fields = line.split()
            if len(fields) == 2 and fields[0] == "check":
                checks.add(fields[1])
            elif len(fields) == 2 and fields[0] == "launch":
                launches.add(fields[1])
            elif len(fields) >= 3 and fields[0] == "through":
                through.update((fields[1], end) for end in fields[2:])
            else:
                sys.exit(f"model_check.py: line not understood in {path}: {line.rstrip()}")
    return checks, launches, through


def compare(name, netlist, model):
    missing = sorted(netlist - model)
    extra = sorted(model - netlist)
    for item in missing[:5]:
        print(f"   {name} missing in the model: {item}")
    for item in extra[:5]:
        print(f"   {name} in the model without a netlist path: {item}")
    return len(missing) + len(extra)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("--title", required=True)
    parser.add_argument("model")
    parser.add_argument("expect")
    args = parser.parse_args()

    arcs = read_model(args.model, args.clock)
    checks, launches, through = read_expect(args.expect)
    if not checks or not launches:
        sys.exit(f"model_check.py: no port paths in {args.expect}")
    errors = compare("setup", checks, arcs["setup_rising"])
    errors += compare("hold", checks, arcs["hold_rising"])
    errors += compare("clock to output", launches, arcs["rising_edge"])
    errors += compare("through", through, arcs["combinational"])
    inputs = sorted({start for start, _ in through})
    print(f"== model {args.title}: {len(checks)} inputs with setup and hold, {len(launches)} outputs "
          f"from the clock, {len(through)} through arcs from {len(inputs)} inputs, {errors} mismatches")
    if inputs:
        names = sorted({re.sub(r"\[.*", "", pin) for pin in inputs})
        print(f"== model {args.title} through inputs: {' '.join(names)}")
    if errors:
        sys.exit(1)


if __name__ == "__main__":
    main()
