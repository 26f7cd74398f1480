#!/usr/bin/env python3
# =============================================================================
# coverage_report.py : line, branch and cover point report
# =============================================================================

import argparse
import os
import re
import sys
from collections import defaultdict

GOAL = 90.0

# Covergroups of tb_targets_cover that the test plan lists. One that is
# never constructed leaves no bin in the data, so its absence is a failure.
PLAN_GROUPS = ("cg_flags", "cg_errors", "cg_corners", "cg_bad_input", "cg_resets")

# File, line of an if, text of that line and reason. The arm taken when the
# condition holds is left out of the figures and listed in the report, and
# the other arm still counts. An entry whose line no longer holds its text
# fails the report, so that a line moved by an edit is never left out in its
# place.
FAILS_RUN = "assertion checker, taken only when {} fails, which stops the run"
EXCLUSIONS = (
    ("rtl/erc_core.sv", 311, "if (g_pool.u_pool.state_r[e] == TRIG_CODE",
     FAILS_RUN.format("a_trig_key_unique") + ", and formal-region_keys proves it never does"),
    ("rtl/erc_pool.sv", 325, "if (states[e] != ST_FREE && 32'(ridx[e]) >= REGIONS)",
     FAILS_RUN.format("a_ridx_in_range")),
    ("rtl/erc_pool.sv", 337, "if (states[a] == ST_TRIG && states[b] == ST_TRIG",
     FAILS_RUN.format("a_trig_key_unique") + ", and formal-region_keys proves it never does"),
    ("rtl/erc_pool.sv", 350, "if (hits[a] && hits[b] && ridx[a] == ridx[b])",
     FAILS_RUN.format("a_one_request, a_one_decided or a_alloc_one_each")),
    ("rtl/erc_stream_top.sv", 269, "if (eoc_ovf_any_r && eoc_ovf_cnt_r != '1)",
     "end-of-column FIFO overflow count, taken only when a FIFO loses a word, and "
     "formal-eoc_fifo_credit proves that the foot credit never lets one"),
)

# File, first line of a block, text of that line and reason. The whole block
# is left out of the figures and listed in the report, with the same check
# that the line still holds its text.
BLOCK_EXCLUSIONS = (
    ("rtl/erc_evb.sv", 54, "function automatic out_t out_keep();",
     "function called only to give the KEEP parameter of the output buffer, "
     "so it is evaluated at elaboration and never in a run"),
)
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))


def stale_exclusions():
    stale = []
    for path, line, text, _ in EXCLUSIONS + BLOCK_EXCLUSIONS:
        try:
            with open(os.path.join(ROOT, path), encoding="latin-1") as f:
                source = f.read().splitlines()
        except OSError:
            source = []
        if line > len(source) or text not in source[line - 1]:
            stale.append(f"{path}:{line}")
    return stale

# Files that hold no point Verilator counts although every passing
# top-level run instantiates them, with the reason. Any other file without
# a point fails the report.
NO_POINTS = {
    "rtl/erc_top.sv":      "no procedural block, TRIG top level of every top-level run",
    "rtl/erc_eoc.sv":      "no procedural block, instantiated by erc_top in every top-level run",
    "rtl/erc_evb_tree.sv": "no procedural block, instantiated by erc_evb in every top-level run",
    "rtl/erc_periph.sv":   "no procedural block, instantiated by both tops in every top-level run",
    "rtl/erc_rst_tree.sv": "no procedural block, instantiated by both tops in every top-level run",
}


def read_points(path):
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="latin-1") as f:
        for line in f:
            found = pattern.match(line.rstrip("\n"))
            if not found:
                if line.startswith("#") or not line.strip():
                    continue
                raise ValueError(f"unparsed line in {path}: {line[:80]!r}")
            fields = {}
            for item in found[1].split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            fields["count"] = int(found[2])
            points.append(fields)
    return points


def span(text, first):
    lines = set()
    for part in (text or str(first)).split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def excluded(path, line, kind, arm):
    for name, number, _, reason in EXCLUSIONS:
        if path == name and line == number and kind == "branch" and arm == "if":
            return reason
    for name, number, _, reason in BLOCK_EXCLUSIONS:
        if path == name and line == number and kind == "line" and arm == "block":
            return reason
    return None


def code_coverage(points):
    """Lines and branches of every rtl file, merged over instances."""
    blocks = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    spans = {}
    waived = defaultdict(set)
    for p in points:
        path = p.get("f", "")
        if not path.startswith("rtl/"):
            continue
        first = int(p["l"])
        reason = excluded(path, first, p.get("t"), p.get("o"))
        if reason:
            waived[(path, reason)].add(first)
            continue
        key = (first, p.get("n"), p.get("o"))
        if p.get("t") == "line":
            blocks[path][key] = max(blocks[path][key], p["count"])
            spans[(path, key)] = span(p.get("S"), first)
        # A case item is an arm as much as an if or a ternary is
        if p.get("t") == "branch" or (p.get("t") == "line" and p.get("o") == "case"):
            branches[path][key] = max(branches[path][key], p["count"])

    # A line is covered when every block that holds it was entered
    lines = defaultdict(dict)
    for path, keys in blocks.items():
        for key, count in keys.items():
            for number in spans[(path, key)]:
                lines[path][number] = min(lines[path].get(number, count), count)
    return lines, branches, waived


def cover_points(points):
    bins = defaultdict(int)
    for p in points:
        if p.get("t") == "covergroup":
            bins[p["h"]] += p["count"]
    return bins


def read_list(path):
    if not path or not os.path.exists(path):
        return []
    with open(path) as f:
        return [line.strip() for line in f if line.strip() and not line.startswith("//")]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main(argv=None):
    parser = argparse.ArgumentParser(description="Coverage report from merged Verilator data")
    parser.add_argument("--data", required=True)
    parser.add_argument("--failed", help="file listing the runs that failed")
    parser.add_argument("--xfail", help="file listing the known failing runs")
    parser.add_argument("--filelist", action="append", default=[],
                        help="source list whose rtl files must all be measured")
    parser.add_argument("--out", required=True)
    parser.add_argument("--list", type=int, default=12, help="missed lines listed per file")
    args = parser.parse_args(argv)

    points = read_points(args.data)
    lines, branches, waived = code_coverage(points)
    bins = cover_points(points)
    failed = read_list(args.failed)
    xfail = read_list(args.xfail)
    sources = []
    for path in args.filelist:
        sources += [name for name in read_list(path) if name.startswith("rtl/") and name not in sources]

    out = []
    out.append(f"{'File':<32}{'Lines':>16}{'%':>8}{'Branches':>16}{'%':>8}")
    line_hit = line_all = branch_hit = branch_all = 0
    missed = {}
    below = []
    unmeasured = []
    for path in sorted(set(lines) | set(branches) | set(sources)):
        if path not in lines and path not in branches:
            # A package of types and constants holds no line to measure
            if path.endswith("_pkg.sv"):
                out.append(f"{os.path.basename(path):<32}{'no code':>16}")
            elif path in NO_POINTS:
                out.append(f"{os.path.basename(path):<32}{'no points':>16}  {NO_POINTS[path]}")
            else:
                unmeasured.append(path)
                out.append(f"{os.path.basename(path):<32}{'NOT MEASURED':>16}")
            continue
        lh = sum(1 for c in lines[path].values() if c)
        la = len(lines[path])
        bh = sum(1 for c in branches[path].values() if c)
        ba = len(branches[path])
        line_hit, line_all, branch_hit, branch_all = line_hit + lh, line_all + la, branch_hit + bh, branch_all + ba
        short = percent(lh, la) < GOAL or percent(bh, ba) < GOAL
        if short:
            below.append(os.path.basename(path))
        out.append(f"{os.path.basename(path):<32}{f'{lh}/{la}':>16}{percent(lh, la):>8.1f}"
                   f"{f'{bh}/{ba}':>16}{percent(bh, ba):>8.1f}{'  below goal' if short else ''}")
        missed[path] = (sorted(n for n, c in lines[path].items() if not c),
                        sorted(f"{k[0]} {k[2]}" for k, c in branches[path].items() if not c))
    total_lines = percent(line_hit, line_all)
    total_branches = percent(branch_hit, branch_all)
    out.append(f"{'all':<32}{f'{line_hit}/{line_all}':>16}{total_lines:>8.1f}"
               f"{f'{branch_hit}/{branch_all}':>16}{total_branches:>8.1f}")

    out.append("")
    out.append("Missed lines and branches (line number, branch kind)")
    for path, (miss_lines, miss_branches) in missed.items():
        if not miss_lines and not miss_branches:
            continue
        shown = ", ".join(map(str, miss_lines[:args.list])) + (" ..." if len(miss_lines) > args.list else "")
        out.append(f"  {path}: lines {shown or '-'}")
        shown = ", ".join(miss_branches[:args.list]) + (" ..." if len(miss_branches) > args.list else "")
        out.append(f"  {' ' * len(path)}  branches {shown or '-'}")

    out.append("")
    out.append("Exclusions")
    if not waived:
        out.append("  none")
    for (path, reason), numbers in sorted(waived.items()):
        out.append(f"  {path} line {', '.join(map(str, sorted(numbers)))}: {reason}")

    out.append("")
    out.append("Cover points")
    if not bins:
        out.append("  no cover point in the data")
    hit_bins = sum(1 for c in bins.values() if c)
    for name in sorted(bins):
        out.append(f"  {'hit ' if bins[name] else 'MISS'} {bins[name]:>8}  {name}")
    out.append(f"  {hit_bins} of {len(bins)} bins hit")

    out.append("")
    out.append("Known failing runs: " + (", ".join(xfail) if xfail else "none"))
    out.append(f"Files below the goal of {GOAL:g} %: " + (", ".join(below) if below else "none"))
    missed_bins = sorted(name for name, count in bins.items() if not count)
    out.append("Cover point bins missed: " + (", ".join(missed_bins) if missed_bins else "none"))

    # The goal binds the design as a whole, so a file below it is reported
    # above and does not fail the target.
    stale = stale_exclusions()
    absent = [group for group in PLAN_GROUPS if not any(name.startswith(group + ".") for name in bins)]
    verdicts = [
        ("every coverage run passed" + (f" ({', '.join(failed)} failed)" if failed else ""), not failed),
        ("every exclusion on its own line" + (f" ({', '.join(stale)} moved)" if stale else ""), not stale),
        ("every rtl file of the source lists measured"
         + (f" ({', '.join(unmeasured)} not)" if unmeasured else ""), not unmeasured),
        (f"line and branch figures for {len(lines)} files", bool(lines) and bool(branches)),
        (f"cover point figures for {len(bins)} bins", bool(bins)),
        (f"line coverage {total_lines:.1f} % ({line_hit} of {line_all}) at least {GOAL:g} %",
         line_all > 0 and total_lines >= GOAL),
        (f"branch coverage {total_branches:.1f} % ({branch_hit} of {branch_all}) at least {GOAL:g} %",
         branch_all > 0 and total_branches >= GOAL),
        ("every covergroup of the test plan in the data"
         + (f" ({', '.join(absent)} absent)" if absent else ""), not absent),
        (f"every cover point bin hit ({hit_bins} of {len(bins)})", bool(bins) and hit_bins == len(bins)),
    ]
    out.append("")
    out += [("  yes  " if ok else "  NO   ") + text for text, ok in verdicts]
    problems = [text for text, ok in verdicts if not ok]
    out.append("FAIL coverage: " + "; ".join(problems) if problems else "PASS coverage")
    with open(args.out, "w") as f:
        f.write("\n".join(out) + "\n")
    print("\n".join(out))
    return 0 if all(ok for _, ok in verdicts) else 1


if __name__ == "__main__":
    sys.exit(main())
