#!/usr/bin/env python3
# =============================================================================
# model_lef.py : abstract LEF view of unit timing models
# =============================================================================
"""Write a LEF macro for the cell of each Liberty model, with one pin for
every model pin, so that OpenROAD can link a netlist that holds the units
as models. The pins are small squares on M2 along the left edge. Nothing
is placed, so the geometry only has to be legal."""

import argparse
import re
import sys

CELL = re.compile(r'^\s*cell\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
PIN = re.compile(r'^\s*pin\s*\(\s*"?([^")]+)"?\s*\)\s*\{')
DIRECTION = re.compile(r"^\s*direction\s*:\s*(input|output|inout)\s*;")
PITCH = 0.05
SIDE = 0.02


def read_pins(path):
    cell = None
    pins = []
    pin = None
    with open(path, encoding="utf-8") as lib:
        for line in lib:
            if match := CELL.match(line):
                if cell is not None:
                    sys.exit(f"model_lef.py: more than one cell in {path}")
                cell = match.group(1)
            elif match := PIN.match(line):
                pin = match.group(1)
            elif pin is not None and (match := DIRECTION.match(line)):
                pins.append((pin, match.group(1)))
                pin = None
    if cell is None or not pins:
        sys.exit(f"model_lef.py: no cell with pins in {path}")
    return cell, pins


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--clock", default="i_clk")
    parser.add_argument("output")
    parser.add_argument("models", nargs="+")
    args = parser.parse_args()

    lines = ["VERSION 5.8 ;", "BUSBITCHARS \"[]\" ;", "DIVIDERCHAR \"/\" ;"]
    for model in args.models:
        cell, pins = read_pins(model)
        height = PITCH * (len(pins) + 1)
        lines += [f"MACRO {cell}", "  CLASS BLOCK ;", "  ORIGIN 0 0 ;", f"  SIZE 10 BY {height:.3f} ;"]
        for index, (pin, direction) in enumerate(pins):
            low = PITCH * index
            use = "CLOCK" if pin == args.clock else "SIGNAL"
            lines += [f"  PIN {pin}", f"    DIRECTION {direction.upper()} ;", f"    USE {use} ;", "    PORT",
                      "      LAYER M2 ;", f"        RECT 0 {low:.3f} {SIDE} {low + SIDE:.3f} ;", "    END",
                      f"  END {pin}"]
        lines.append(f"END {cell}")
    lines.append("END LIBRARY")
    with open(args.output, "w", encoding="utf-8") as lef:
        lef.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
