#!/usr/bin/env python3
# =============================================================================
# formal_report.py : run SymbiYosys tasks and judge their logs
# =============================================================================

import argparse
import os
import re
import resource
import signal
import subprocess
import sys
import time

SBY_DEFAULT_DEPTH = 20
FIELDS = ("task", "result", "depth", "engine", "wall", "memory", "reason")
HEADINGS = ("task", "result", "depth", "engine", "wall (s)", "peak (MB)", "reason")


# -----------------------------------------------------------------------------
# Task file
# -----------------------------------------------------------------------------
def read_sby(path):
    sections = {}
    name = None
    with open(path) as handle:
        for line in handle:
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"\[(\w+)\]", text)
            if match:
                name = match.group(1)
                sections.setdefault(name, [])
            elif name is not None:
                sections[name].append(text)
    return sections


def task_options(sections):
    tasks = sections.get("tasks", [])
    if len(tasks) > 1:
        raise ValueError("more than one task in the file")
    options = {}
    for line in sections.get("options", []):
        match = re.fullmatch(r"(?:([\w ]+):\s*)?(\w+)\s+(\S+)", line)
        if not match:
            raise ValueError(f"option line not understood: {line}")
        selector, key, value = match.groups()
        if selector is not None and not set(selector.split()) & set(tasks):
            continue
        if key in options and options[key] != value:
            raise ValueError(f"option {key} given twice")
        options[key] = value
    if "mode" not in options:
        raise ValueError("no mode option")
    return options


def task_engine(sections):
    engines = sections.get("engines", [])
    if not engines:
        raise ValueError("no engine")
    return " / ".join(engines)


# -----------------------------------------------------------------------------
# Log verdict
# -----------------------------------------------------------------------------
def judge(options, log):
    """Return (result, depth, reason) from the mode and the log text."""
    done = re.findall(r"DONE \((\w+), rc=(\d+)\)", log)
    if not done:
        return "FAIL", "", "no DONE line in the log"
    status, code = done[-1]
    if status != "PASS" or code != "0":
        return "FAIL", "", f"sby status {status}, rc={code}"

    mode = options["mode"]
    returned = re.findall(r"summary: engine_\d+ \(.*?\) returned (\w+)(?: for (\w+))?", log)
    if not returned or any(verdict.lower() != "pass" for verdict, _ in returned):
        return "FAIL", "", "no engine returned pass"

    if mode == "prove":
        unbounded = ("successful proof by k-induction" in log
                     or any(phase in ("", "induction") for _, phase in returned))
        if not unbounded:
            return "FAIL", "", "prove task without an induction or pdr pass"
        return "PROVED", "", "unbounded"
    if mode == "cover":
        # The summary lists five traces at most, so count the engine's own lines.
        reached = len(set(re.findall(r"Reached cover statement in step \d+ at .*\((\S+)\)", log)))
        unreached = re.search(r"unreached cover statement", log)
        if unreached or reached == 0:
            return "FAIL", "", "cover statement not reached"
        return "PROVED", options.get("depth", str(SBY_DEFAULT_DEPTH)), \
            f"cover, all {reached} covers reached"
    if mode == "bmc":
        return "BOUNDED", options.get("depth", str(SBY_DEFAULT_DEPTH)), "bmc"
    return "FAIL", "", f"mode {mode} not judged"


# -----------------------------------------------------------------------------
# Run one task
# -----------------------------------------------------------------------------
def run_task(args):
    task = os.path.basename(args.sby)[:-len(".sby")]
    workdir = os.path.abspath(os.path.join(args.build, task))
    logpath = os.path.join(args.build, task + ".log")
    row = dict(task=task, result="FAIL", depth="", engine="", wall="", memory="", reason="")
    try:
        sections = read_sby(args.sby)
        options = task_options(sections)
        row["engine"] = task_engine(sections)
    except (OSError, ValueError) as error:
        row["reason"] = f"task file: {error}"
        return finish(args, row)

    # Run sby in its own process group, so that a time-out ends its solvers too.
    start = time.monotonic()
    with open(logpath, "w") as log:
        proc = subprocess.Popen(["sby", "-f", "-d", workdir, os.path.basename(args.sby)],
                                cwd=os.path.dirname(os.path.abspath(args.sby)),
                                stdout=log, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=args.timeout)
            timed_out = False
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            timed_out = True
    row["wall"] = f"{time.monotonic() - start:.0f}"
    peak_kb = resource.getrusage(resource.RUSAGE_CHILDREN).ru_maxrss
    row["memory"] = f"{peak_kb / 1024:.0f}"

    with open(logpath, errors="replace") as log:
        text = log.read()
    if timed_out:
        row["reason"] = f"time-out after {args.timeout} s"
    else:
        row["result"], row["depth"], row["reason"] = judge(options, text)
        if row["result"] != "FAIL" and proc.returncode != 0:
            row["result"], row["reason"] = "FAIL", f"sby exit code {proc.returncode}"
    if row["result"] == "FAIL":
        sys.stdout.write("".join(text.splitlines(keepends=True)[-30:]))
    return finish(args, row)


def finish(args, row):
    with open(os.path.join(args.build, row["task"] + ".result"), "w") as handle:
        handle.write("\t".join(row[field] for field in FIELDS) + "\n")
    line = row["result"] + " formal-" + row["task"]
    if row["result"] == "BOUNDED":
        line += " depth " + row["depth"]
    print(f"{line} ({row['reason']}, {row['wall'] or '-'} s, {row['memory'] or '-'} MB)")
    return 0 if row["result"] != "FAIL" else 1


# -----------------------------------------------------------------------------
# Summary
# -----------------------------------------------------------------------------
def summary(args):
    rows = []
    for task in args.tasks:
        path = os.path.join(args.build, task + ".result")
        try:
            with open(path) as handle:
                values = handle.readline().rstrip("\n").split("\t")
        except OSError:
            values = []
        if len(values) != len(FIELDS):
            values = [task, "FAIL", "", "", "", "", "no result"]
        rows.append(dict(zip(FIELDS, values)))

    titles = dict(zip(FIELDS, HEADINGS))
    widths = {field: max(len(titles[field]), *(len(row[field]) for row in rows)) for field in FIELDS}
    print("  ".join(titles[field].ljust(widths[field]) for field in FIELDS).rstrip())
    for row in rows:
        print("  ".join(row[field].ljust(widths[field]) for field in FIELDS).rstrip())
    counts = {result: sum(row["result"] == result for row in rows)
              for result in ("PROVED", "BOUNDED", "FAIL")}
    print(f"formal: {len(rows)} tasks, {counts['PROVED']} proved, "
          f"{counts['BOUNDED']} bounded, {counts['FAIL']} failed")
    return 1 if counts["FAIL"] else 0


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("run")
    run.add_argument("sby")
    run.add_argument("--build", required=True)
    run.add_argument("--timeout", type=int, required=True)
    table = commands.add_parser("summary")
    table.add_argument("tasks", nargs="+")
    table.add_argument("--build", required=True)
    args = parser.parse_args()
    os.makedirs(args.build, exist_ok=True)
    return run_task(args) if args.command == "run" else summary(args)


if __name__ == "__main__":
    sys.exit(main())
