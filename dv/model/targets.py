#!/usr/bin/env python3
# =============================================================================
# targets.py : slice targets on the RTL and the model
# =============================================================================

import argparse
import glob
import json
import math
import os
import re
import sys
from collections import defaultdict
from types import SimpleNamespace

import numpy as np

import event as ev
import frame as fr
import gen
import params
import stimulus
from gen_stream import STREAM_ADDRESS
from link import LinkModel
from registers import ADDRESS, CHIP_ID_VALUE
from trig import DRAIN, FLAG_NAMES, Event, Unpredictable, pixel_hits

# -----------------------------------------------------------------------------
# Targets and slice settings
# -----------------------------------------------------------------------------
BITS_PER_HIT_MAX   = 14.0
INEFFICIENCY_MAX   = 0.1     # percent of pixel hits
LATENCY_P999_MAX   = 25.0    # us
RELOCK_MAX         = 2 * params.SYNC_INTERVAL * params.NIBBLES
TARGET_CROSSINGS   = 50000
CROSSING_US        = 0.025

SLICE              = {"n_ccol": 6, "n_crow": 48, "tag_bits": 6}
CHIP_CCOL          = 50
REGISTERS          = {"LATENCY": 500, "WINDOW": 1, "SPACING": 1}
LINK_PAYLOAD       = params.LANES * params.LANE_W * 64 / 66
# Bits of a clean event that do not grow with its hits: header, option field
# with fine time, frame start and end per frame, stop bit and clean trailer
EVENT_FIXED_BITS   = 38 + 3 * REGISTERS["WINDOW"] + 2
OPTION_BITS        = 6
# Warm-up of each seed of a combined run
LATENCY_WARMUP     = REGISTERS["LATENCY"] + 1000

# Read back at the end of the run. The values are measured, so ctrl.txt
# carries '*' in their data field and the check compares them afterwards.
COUNTERS = ("HITS_ACCEPTED", "DROP_FULL", "DROP_ALIAS", "DROP_PURGE", "DROP_FLUSH",
            "TRIG_RECEIVED", "TRIG_ACCEPTED", "TRIG_REJ_SPACE", "TRIG_REJ_CAP", "TRIG_EVQ_OVF",
            "EVENTS", "TRUNCATED", "TIMEOUTS", "STORMS", "HOT_REGIONS", "STUCK_REGIONS",
            "BUDGET_USED", "ERRQ_OVF", "CMD_LOCK_LOSS", "CMD_INVALID")

FLAG_BIT  = {name: len(FLAG_NAMES) - 1 - index for index, name in enumerate(FLAG_NAMES)}
LOSS_KIND = (("trunc", "truncation"), ("col_ovf", "column limit"), ("timeout", "timeout"),
             ("hits_lost", "overflow"))
REJECTED  = ("rej_spacing", "rej_capacity")


# =============================================================================
# Model figures
# =============================================================================
def measure(n_ccol=6, n_crow=48, crossings=50000, seed=1, window=1, latency=500, link=True, scale=1.0,
            ft_bits=0):
    geometry = params.Geometry(n_ccol, n_crow)
    rng = np.random.default_rng(seed)
    pulses = stimulus.draw_clusters(rng, geometry, 0, crossings - 1, scale)
    waveforms = defaultdict(list)
    for n, col, row, length in pulses:
        waveforms[(col, row)].append((n, n + length - 1))
    by_crossing = defaultdict(list)
    for hit in pixel_hits(waveforms, {}, []):
        by_crossing[hit.crossing].append(hit)

    # Triggers whose window lies inside the run, at 1 MHz
    triggers = stimulus.draw_trigger_crossings(rng, 0, crossings - window)
    events = []
    for index, crossing in enumerate(triggers):
        event = Event(label=index % 256, bcid=crossing % params.BCID_MOD, trig_cnt=index % 65536,
                      crossing=crossing, window=window, flags=dict.fromkeys(FLAG_NAMES, False),
                      ft_bits=ft_bits)
        event.frames = [by_crossing[crossing + f] for f in range(window)]
        events.append(event)

    # Groups that find their region holding REGION_ENTRIES crossings still
    # waiting for their decision, and so go to the pool or are dropped. Kept
    # entries are taken to leave at once, so this is a lower bound.
    regions = defaultdict(set)
    group_hits = defaultdict(int)
    for crossing, hits in by_crossing.items():
        for hit in hits:
            key = geometry.region(hit.col, hit.row)
            regions[key].add(crossing)
            group_hits[(key, crossing)] += 1
    full_hits = 0
    for key, crossings_of in regions.items():
        ordered = np.array(sorted(crossings_of))
        waiting = np.arange(ordered.size) - np.searchsorted(ordered, ordered - latency + 1)
        full_hits += sum(group_hits[(key, int(c))] for c in ordered[waiting >= params.REGION_ENTRIES])

    encoded = [ev.encode(event) for event in events]
    bits = sum(len(e) for e in encoded)
    hits = sum(event.hits for event in events)
    result = {
        "crossings":        crossings,
        "pixel hits":       sum(len(v) for v in by_crossing.values()),
        "hits per crossing": sum(len(v) for v in by_crossing.values()) / crossings,
        "triggers":         len(events),
        "hits in events":   hits,
        "encoded bits":     bits,
        "bits per hit":     bits / hits if hits else float("inf"),
        "bits per event":   bits / len(events) if events else 0.0,
        "payload load %":   100.0 * bits / (crossings * LINK_PAYLOAD),
        "region full %":    100.0 * full_hits / max(1, sum(group_hits.values())),
    }

    if link:
        # Each event is offered at its last decision and waits behind the
        # events ahead of it. Its wait ends with its last bit in a block.
        lanes = LinkModel(align_period=1024, scramble=False)
        arrivals = defaultdict(list)
        for event, bits_of in zip(events, encoded):
            arrivals[event.crossing + window - 1 + latency].append(bits_of)
        offered = 0
        waiting = []
        waits = []
        most_waiting = 0
        t = 0
        while t < crossings + latency or waiting:
            for bits_of in arrivals.get(t, ()):
                lanes.offer_event(bits_of)
                offered += len(bits_of)
                waiting.append((offered, t))
            most_waiting = max(most_waiting, len(waiting))
            lanes.advance_blocks(t)
            sent = offered - len(lanes.pending)
            while waiting and waiting[0][0] <= sent:
                waits.append(t - waiting.pop(0)[1])
            t += 1
        total = sum(lanes.blocks.values())
        p999 = percentile(waits)
        result["data blocks"] = lanes.blocks["data"]
        result["block load %"] = 100.0 * lanes.blocks["data"] / total
        result["link wait p99.9"] = p999 if p999 is not None else 0
        result["events waiting, most"] = most_waiting
        result["link fits"] = most_waiting < params.EVQ_DEPTH and (
            (latency + (p999 or 0)) * CROSSING_US < LATENCY_P999_MAX)
    return result


def model_main(args):
    ft_bits = params.FT_MAX if args.ft_en else 0
    result = measure(crossings=args.crossings, seed=args.seed, scale=args.rate_scale, ft_bits=ft_bits)
    print(f"{'fine time bits':<20} {ft_bits:>12}")
    print(f"{'rate scale':<20} {args.rate_scale:>12.2f}")
    for name, value in result.items():
        text = f"{value:.2f}" if isinstance(value, float) else str(value)
        print(f"{name:<20} {text:>12}")
    if ft_bits or args.rate_scale != 1.0:
        print(f"NOTE model bits per hit {result['bits per hit']:.2f}, no target at these settings")
        return 0
    if result["bits per hit"] > BITS_PER_HIT_MAX:
        print(f"FAIL model bits per hit {result['bits per hit']:.2f} above {BITS_PER_HIT_MAX}")
        return 1
    print(f"PASS model bits per hit {result['bits per hit']:.2f} at most {BITS_PER_HIT_MAX}")
    return 0


def rate_main(args):
    """Highest hit-rate scale, in steps, at which the model's link keeps up:
    fewer events waiting for it than the event queue holds, and the 99.9th
    percentile of latency plus link wait under the latency target."""
    ft_bits = params.FT_MAX if args.ft_en else 0
    print(f"{'Scale':>6}  {'Hits/crossing':>13}  {'Bits/hit':>8}  {'Payload %':>9}  {'Wait p99.9':>10}  "
          f"{'Waiting':>7}  {'Region full %':>13}  Fits")
    fitting = None
    scale = args.first
    while scale <= args.last + 1e-9:
        result = measure(crossings=args.crossings, seed=args.seed, scale=scale, ft_bits=ft_bits)
        print(f"{scale:>6.2f}  {result['hits per crossing']:>13.1f}  {result['bits per hit']:>8.2f}  "
              f"{result['payload load %']:>9.2f}  {result['link wait p99.9']:>10}  "
              f"{result['events waiting, most']:>7}  {result['region full %']:>13.4f}  "
              f"{'yes' if result['link fits'] else 'no'}")
        if not result["link fits"]:
            break
        fitting = scale
        scale += args.increment
    if fitting is None:
        print(f"FAIL rate: the link does not keep up at scale {args.first:.2f}")
        return 1
    print(f"PASS rate: the model's link keeps up to scale {fitting:.2f} of 3 GHz/cm2 "
          f"with fine time {'on' if ft_bits else 'off'}")
    return 0


# =============================================================================
# Slice case for the RTL
# =============================================================================
def build_slice(crossings, seed, geometry=SLICE, warmup=0, ft_en=False, scale=1.0):
    registers = dict(REGISTERS, CTRL=2) if ft_en else dict(REGISTERS)
    case = {"name": f"slice_{crossings}", "seed": seed, "geometry": geometry, "registers": registers}
    builder = gen.Builder(case)
    start = gen.preamble(builder)
    window = REGISTERS["WINDOW"]
    latency = REGISTERS["LATENCY"]
    last_hit = start + warmup + crossings - 1

    gen.periodic_bcr(builder, start, last_hit + latency)
    builder.random_hits(start, last_hit, scale)
    gen.poisson_triggers(builder, start, last_hit - window + 1, params.TRIGGER_RATE)

    # Counters once every event has left. Those the model does not predict
    # are read as '*' and checked against the decoded events afterwards.
    edge = last_hit + latency + DRAIN
    edge = builder.read(edge, "CHIP_ID", CHIP_ID_VALUE)
    for name in COUNTERS:
        edge = builder.read(edge, name, gen.COUNTERS.get(name, lambda b, at: None))
    return builder, start, last_hit


def command_edge(trigger):
    """Edge of the last nibble of the trigger symbol, where the testbench
    starts the latency of its event."""
    if (trigger.arrival - gen.STREAM_START) % params.NIBBLES != trigger.bit:
        raise gen.CaseError(f"trigger of crossing {trigger.crossing} is not in nibble {trigger.bit}")
    return trigger.arrival - trigger.bit + params.NIBBLES - 1


def generate_main(args):
    try:
        geometry = dict(SLICE, n_ccol=args.core_cols, n_crow=args.core_rows)
        builder, start, last_hit = build_slice(args.crossings, args.seed, geometry, args.warmup,
                                               args.ft_en, args.rate_scale)
        events = builder.run_model()
        last = builder.write_files(args.out, events)
        measured_from = start + args.warmup
        by_crossing = builder.model.by_crossing
        rows = []
        for trigger, event in builder.pairs:
            hits = sum(len(by_crossing.get(trigger.crossing + k, ())) for k in range(trigger.window))
            rows.append(f"{event.trig_cnt} {trigger.crossing} {trigger.window} {hits} {event.label} "
                        f"{command_edge(trigger)} {int(trigger.crossing >= measured_from)}")
    except (gen.CaseError, Unpredictable) as error:
        print(f"FAIL slice case: {error}", file=sys.stderr)
        return 1

    with open(os.path.join(args.out, "windows.txt"), "w") as f:
        f.write("# trig_cnt crossing window hits label command_edge measured\n")
        f.write("\n".join(rows) + "\n")

    measured = sum(row.endswith(" 1") for row in rows)
    info = {"crossings": args.crossings, "warmup": args.warmup, "seed": args.seed,
            "ft_en": bool(args.ft_en), "rate_scale": args.rate_scale,
            "first_hit": start, "measured_from": measured_from, "last_hit": last_hit,
            "last_edge": last, "pixel_hits": len(builder.model.hits),
            "triggers": len(builder.triggers), "measured_triggers": measured,
            "notes": builder.model.notes + builder.notes}
    with open(os.path.join(args.out, "slice.json"), "w") as f:
        json.dump(info, f, indent=1)
    print(f"slice case: {args.warmup} warm-up and {args.crossings} measured crossings from edge "
          f"{start}, {info['pixel_hits']} pixel hits, {info['triggers']} triggers ({measured} "
          f"measured), last edge {last}, files in {args.out}")
    for note in info["notes"]:
        print(f"  note: {note}")
    return 0


# =============================================================================
# Check of a slice run
# =============================================================================
def read_events(path):
    events = []
    with open(path) as f:
        for raw in f:
            line = raw.strip()
            if not line or line.startswith(("#", "LOSS", "DRAIN", "OPTIONAL", "EITHER", "MAYHIT")):
                continue
            word = line.split()
            if word[0] == "EVENT":
                events.append({"label": int(word[1]), "bcid": word[2], "trig_cnt": int(word[3]),
                               "ft_bits": int(word[4]) if len(word) > 4 else 0,
                               "frames": [], "lines": [line]})
                continue
            current = events[-1]
            current["lines"].append(line)
            if word[0] == "FRAME":
                current["frames"].append([])
            elif word[0] == "HIT":
                current["frames"][-1].append((int(word[1]), int(word[2]), word[3],
                                              int(word[4]) if len(word) > 4 else None))
            elif word[0] == "END":
                current["end"] = [int(word[1]), int(word[2]), int(word[3]), int(word[4], 16)]
    return events


def read_counters(path):
    names = {address: name for name, address in ADDRESS.items()}
    values = {}
    with open(path) as f:
        for line in f:
            word = line.split()
            if len(word) == 3 and word[0] == "RDBK":
                values[names.get(int(word[1], 16), word[1])] = int(word[2], 16)
    return values


def read_times(path):
    with open(path) as f:
        return [tuple(map(int, line.split())) for line in f if line.strip()]


def read_time_report(path):
    """Wall time in seconds and peak memory in kB from /usr/bin/time -v."""
    wall = memory = None
    if not os.path.exists(path):
        return wall, memory
    with open(path) as f:
        for line in f:
            if "Elapsed (wall clock)" in line:
                parts = [float(p) for p in line.rsplit(" ", 1)[1].strip().split(":")]
                wall = sum(p * 60 ** k for k, p in enumerate(reversed(parts)))
            elif "Maximum resident set size" in line:
                memory = int(line.split(":")[1])
    return wall, memory


def flags_of(word):
    return {name for name, bit in FLAG_BIT.items() if word >> bit & 1}


def encoded_length(event):
    """Bits of a decoded event from its start bit to the end of its trailer."""
    tot_drop = any(hit[2] == "-" for frame in event["frames"] for hit in frame)
    frames = [[SimpleNamespace(col=c, row=r, tot=0 if tot == "-" else int(tot), ft=ft or 0)
               for c, r, tot, ft in frame] for frame in event["frames"]]
    hits, dropped, evq_lost, word = event["end"]
    item = SimpleNamespace(label=event["label"], bcid=int(event["bcid"]), trig_cnt=event["trig_cnt"],
                           frames=frames, flags={name: name in flags_of(word) for name in FLAG_NAMES},
                           dropped=dropped, evq_lost=evq_lost, drain=None)
    return len(ev.encode(item, tot_drop, event["ft_bits"]))


def percentile(samples, fraction=0.999):
    """Nearest rank, as the testbench takes it."""
    if not samples:
        return None
    ordered = sorted(samples)
    return ordered[max(0, math.ceil(fraction * len(ordered)) - 1)]


class SliceCheck:
    def __init__(self, folder):
        self.errors = []
        self.lost = defaultdict(int)
        self.lost_all = defaultdict(int)
        self.folder = folder
        with open(os.path.join(folder, "slice.json")) as f:
            self.info = json.load(f)
        self.windows = {}
        with open(os.path.join(folder, "windows.txt")) as f:
            for line in f:
                if not line.startswith("#"):
                    trig_cnt, crossing, window, hits, label, edge, measured = map(int, line.split())
                    self.windows[trig_cnt] = {"crossing": crossing, "hits": hits, "label": label,
                                              "edge": edge, "measured": bool(measured)}
        self.expected = read_events(os.path.join(folder, "events.txt"))
        self.seen = read_events(os.path.join(folder, "got_events.txt"))
        self.counters = read_counters(os.path.join(folder, "got_ctrl.txt"))

    def error(self, text):
        if len(self.errors) < 20:
            print(f"ERROR {text}")
        self.errors.append(text)

    def measured(self, trig_cnt):
        return trig_cnt in self.windows and self.windows[trig_cnt]["measured"]

    def lose(self, trig_cnt, kind, hits):
        self.lost_all[kind] += hits
        if self.measured(trig_cnt):
            self.lost[kind] += hits

    # -------------------------------------------------------------------------
    # Events against the model
    # -------------------------------------------------------------------------
    def events(self):
        seen = {}
        for event in self.seen:
            if event["trig_cnt"] in seen:
                self.error(f"trigger count {event['trig_cnt']} sent twice")
            seen[event["trig_cnt"]] = event
        expected_counts = {event["trig_cnt"] for event in self.expected}
        for count in sorted(set(seen) - expected_counts):
            self.error(f"event with trigger count {count} not expected")
        if set(self.windows) != expected_counts:
            self.error("trigger windows and expected events name different trigger counts")

        missing_events = 0
        for event in self.expected:
            got = seen.get(event["trig_cnt"])
            if got is None:
                missing_events += 1
                self.lose(event["trig_cnt"], "dead time", self.windows[event["trig_cnt"]]["hits"])
                continue
            self.event(event, got)
        evq_lost = sum(event["end"][2] for event in self.seen if "end" in event)
        if missing_events != evq_lost:
            self.error(f"{missing_events} events missing, {evq_lost} counted as lost to the event queue")
        self.missing_events = missing_events
        self.evq_lost = evq_lost

    def event(self, expected, got):
        where = f"event {expected['trig_cnt']}"
        if "end" not in got:
            self.error(f"{where} has no trailer")
            return
        if got["label"] != expected["label"] or expected["bcid"] not in ("*", got["bcid"]):
            self.error(f"{where}: header '{got['lines'][0]}', expected '{expected['lines'][0]}'")
        want = flags_of(expected["end"][3])
        have = flags_of(got["end"][3])
        extra = have - want
        allowed = {name for name, _ in LOSS_KIND} | ({"evq_ovf"} if got["end"][2] else set())
        if extra - allowed or want - have:
            self.error(f"{where}: flags {sorted(have)}, expected {sorted(want)}")
        if want & set(REJECTED):
            self.lose(expected["trig_cnt"], "dead time", self.windows[expected["trig_cnt"]]["hits"])
            if got["lines"] != expected["lines"]:
                self.error(f"{where}: rejected event differs, {got['lines']}")
            return

        if len(got["frames"]) != len(expected["frames"]):
            self.error(f"{where}: {len(got['frames'])} frames, expected {len(expected['frames'])}")
            return
        missing = 0
        for index, (want_hits, got_hits) in enumerate(zip(expected["frames"], got["frames"])):
            if len(set(got_hits)) != len(got_hits):
                self.error(f"{where} frame {index}: a hit is sent twice")
            stray = set(got_hits) - set(want_hits)
            if stray:
                self.error(f"{where} frame {index}: hits not in the stimulus {sorted(stray)[:4]}")
            missing += len(set(want_hits) - set(got_hits))
        sent = sum(len(frame) for frame in got["frames"])
        if got["end"][0] != sent:
            self.error(f"{where}: trailer counts {got['end'][0]} hits, {sent} sent")

        if missing:
            kind = next((text for name, text in LOSS_KIND if name in have), None)
            if kind is None:
                self.error(f"{where}: {missing} hits missing and no flag set")
                kind = "unflagged"
            self.lose(expected["trig_cnt"], kind, missing)
        elif not extra and got["lines"] != expected["lines"]:
            self.error(f"{where}: hit order differs from the model")

    # -------------------------------------------------------------------------
    # Counters against the stimulus and the events
    # -------------------------------------------------------------------------
    def registers(self):
        c = self.counters
        absent = [name for name in COUNTERS + ("CHIP_ID",) if name not in c]
        if absent:
            self.error(f"counters not read back: {absent}")
            return
        if c["CHIP_ID"] != CHIP_ID_VALUE:
            self.error(f"CHIP_ID {c['CHIP_ID']:08x}")
        pixel_hits_total = self.info["pixel_hits"]
        if c["HITS_ACCEPTED"] + c["DROP_FULL"] != pixel_hits_total:
            self.error(f"HITS_ACCEPTED {c['HITS_ACCEPTED']} + DROP_FULL {c['DROP_FULL']} is not "
                       f"the {pixel_hits_total} pixel hits of the stimulus")
        rejected = sum(bool(flags_of(e["end"][3]) & {"rej_spacing"}) for e in self.seen)
        capacity = sum(bool(flags_of(e["end"][3]) & {"rej_capacity"}) for e in self.seen)
        expect = {
            "TRIG_RECEIVED":  len(self.expected),
            "TRIG_ACCEPTED":  len(self.seen) - rejected - capacity,
            "TRIG_REJ_SPACE": rejected,
            "TRIG_REJ_CAP":   capacity,
            "TRIG_EVQ_OVF":   self.evq_lost,
            "EVENTS":         len(self.seen),
            "TRUNCATED":      sum("trunc" in flags_of(e["end"][3]) for e in self.seen),
            "TIMEOUTS":       sum("timeout" in flags_of(e["end"][3]) for e in self.seen),
            "STORMS":         0,
            "HOT_REGIONS":    0,
            "STUCK_REGIONS":  0,
            "BUDGET_USED":    0,
            "CMD_INVALID":    0,
        }
        for name, value in expect.items():
            if c[name] != value:
                self.error(f"{name} reads {c[name]}, expected {value}")

    # -------------------------------------------------------------------------
    # Encoded length and latency of each event against the testbench totals
    # -------------------------------------------------------------------------
    def lengths(self, run):
        self.bits = [encoded_length(event) if "end" in event else 0 for event in self.seen]
        if sum(self.bits) != run["event bits"]:
            self.error(f"decoded events encode to {sum(self.bits)} bits, the testbench counted "
                       f"{run['event bits']}")

    def latencies(self, run):
        times = read_times(os.path.join(self.folder, "got_times.txt"))
        self.latency = []
        if len(times) != len(self.seen):
            self.error(f"{len(times)} event times for {len(self.seen)} events")
            return
        for event, (label, crossing) in zip(self.seen, times):
            window = self.windows.get(event["trig_cnt"])
            if window is None or label != event["label"] or label != window["label"]:
                self.error(f"event time with label {label} does not match event {event['trig_cnt']}")
                continue
            self.latency.append(crossing - window["edge"])
        p999 = percentile(self.latency)
        worst = max(self.latency, default=None)
        if p999 is None or (f"{p999 * CROSSING_US:.3f}", f"{worst * CROSSING_US:.3f}") != (
                f"{run['p999']:.3f}", f"{run['latency max']:.3f}"):
            self.error(f"event times give p99.9 {p999} and max {worst} crossings, the testbench "
                       f"printed {run['p999']:.3f} and {run['latency max']:.3f} us")

    def run(self, figures):
        self.events()
        self.registers()
        self.lengths(figures)
        self.latencies(figures)


def parse_run_log(path):
    figures = {}
    with open(path) as f:
        text = f.read()
    found = re.search(r"^LATENCY p99\.9 ([\d.]+) us, max ([\d.]+) us, over (\d+) events "
                      r"\((\d+) trigger symbols, (\d+) skipped, (\d+) unmatched\)", text, re.M)
    if found:
        figures["p999"], figures["latency max"] = float(found[1]), float(found[2])
        figures["latency samples"], figures["skipped"], figures["unmatched"] = (
            int(found[3]), int(found[5]), int(found[6]))
    found = re.search(r"^BITS (\d+) event bits, (\d+) events, (\d+) pixel hits", text, re.M)
    if found:
        figures["event bits"], figures["events"], figures["hits"] = map(int, found.groups())
    found = re.search(r"^\[tb_top\] crossings (\d+), data blocks (\d+), markers (\d+), idle (\d+), "
                      r"status (\d+), error (\d+)", text, re.M)
    if found:
        figures["run crossings"], figures["data blocks"] = int(found[1]), int(found[2])
        figures["all blocks"] = sum(int(n) for n in found.groups()[1:])
    figures["passed"] = re.search(r"^PASS top ", text, re.M) is not None
    figures["failure"] = next((line for line in text.splitlines() if line.startswith("FAIL")), "")
    return figures


def parse_relock(paths):
    worst = None
    symbols = 0
    for path in paths:
        with open(path) as f:
            text = f.read()
        found = re.search(r"^relock: worst (\d+) crossings after a loss, (\d+) after a slip", text, re.M)
        noisy = re.search(r"^noisy: (\d+) symbols", text, re.M)
        if not found or not noisy or not re.search(r"^PASS", text, re.M):
            return None, 0, len(paths)
        symbols += int(noisy[1])
        worst = max(worst or 0, int(found[1]), int(found[2]))
    return worst, symbols, len(paths)


# -----------------------------------------------------------------------------
# Figures of one run, and their table
# -----------------------------------------------------------------------------
LOSS_ROWS = (("overflow", "hits_lost"), ("column limit", "col_ovf"), ("truncation", "trunc"),
             ("timeout", "timeout"), ("dead time", None), ("unflagged", None))
DROP_ROWS = (("DROP_FULL", "region and pool full"), ("DROP_ALIAS", "region age limit"),
             ("DROP_PURGE", "storm purge"), ("DROP_FLUSH", "flush"))
COUNTER_ROWS = ("TRUNCATED", "TIMEOUTS", "STORMS", "TRIG_REJ_SPACE", "TRIG_REJ_CAP", "TRIG_EVQ_OVF")


def run_figures(folder):
    """Figures of one finished run, or a list of reasons it has none."""
    run = parse_run_log(os.path.join(folder, "run.log"))
    failures = []
    if not run["passed"]:
        failures.append(f"testbench run did not pass: {run['failure'] or 'no PASS line'}")
    for needed in ("p999", "event bits"):
        if needed not in run:
            failures.append(f"run.log has no {needed} figure")
    if failures:
        return None, failures

    check = SliceCheck(folder)
    check.run(run)
    sent_hits = sum(len(frame) for event in check.seen for frame in event["frames"])
    if run["hits"] != sent_hits:
        check.error(f"testbench counted {run['hits']} hits, got_events.txt holds {sent_hits}")
    # Every event sent gives one latency sample, or the percentile is taken
    # over fewer events than the chip sent
    if run["unmatched"] or run["latency samples"] != len(check.seen):
        check.error(f"{run['latency samples']} latency samples and {run['unmatched']} unmatched "
                    f"for {len(check.seen)} events")

    measured = [index for index, event in enumerate(check.seen) if check.measured(event["trig_cnt"])]
    latency = check.latency if len(check.latency) == len(check.seen) else []
    wall, memory = read_time_report(os.path.join(folder, "time.txt"))
    c = check.counters
    figures = {
        "seed":            check.info["seed"],
        "crossings":       check.info["crossings"],
        "warmup":          check.info.get("warmup", 0),
        "pixel hits":      check.info["pixel_hits"],
        "triggers":        sum(w["measured"] for w in check.windows.values()),
        "events":          len(measured),
        "window hits":     sum(w["hits"] for w in check.windows.values() if w["measured"]),
        "sent hits":       sum(len(f) for i in measured for f in check.seen[i]["frames"]),
        "event bits":      sum(check.bits[i] for i in measured),
        "latency":         [latency[i] for i in measured] if latency else [],
        "lost":            dict(check.lost),
        "counters":        {name: c.get(name) for name, _ in DROP_ROWS} | {n: c.get(n) for n in COUNTER_ROWS},
        "data blocks":     run.get("data blocks", 0),
        "all blocks":      run.get("all blocks", 0),
        "all events":      len(check.seen),
        "all hits sent":   sent_hits,
        "all event bits":  run["event bits"],
        "all p999":        run["p999"],
        "wall s":          wall,
        "peak kB":         memory,
        "errors":          check.errors,
        "ft_en":           bool(check.info.get("ft_en", False)),
        "rate_scale":      float(check.info.get("rate_scale", 1.0)),
    }
    with open(os.path.join(folder, "figures.json"), "w") as f:
        json.dump(figures, f, indent=1)
    return figures, []


def total(runs):
    """Sums of several runs' figures."""
    out = {"runs": len(runs), "lost": defaultdict(int), "counters": defaultdict(int), "latency": []}
    for key in ("crossings", "warmup", "pixel hits", "triggers", "events", "window hits", "sent hits",
                "event bits", "data blocks", "all blocks"):
        out[key] = sum(run[key] for run in runs)
    for run in runs:
        out["latency"] += run["latency"]
        for kind, hits in run["lost"].items():
            out["lost"][kind] += hits
        for name, value in run["counters"].items():
            out["counters"][name] += value or 0
        if any(value is None for value in run["counters"].values()):
            out["counters missing"] = True
    out["errors"] = sum(len(run["errors"]) for run in runs)
    out["ft_en"] = any(run.get("ft_en", False) for run in runs)
    out["rate_scale"] = max((run.get("rate_scale", 1.0) for run in runs), default=1.0)
    out["mixed settings"] = len({(run.get("ft_en", False), run.get("rate_scale", 1.0)) for run in runs}) > 1
    return out


def chip_load(t):
    """Data load of the full chip's link, in percent of the payload, from the
    slice's measured events. The hit-dependent bits of each event grow with the
    columns, and its fixed bits do not."""
    if not t["events"] or not t["crossings"]:
        return None
    fixed = t["events"] * (EVENT_FIXED_BITS + (OPTION_BITS if t["ft_en"] else 0))
    scale = CHIP_CCOL / SLICE["n_ccol"]
    bits = (t["event bits"] - fixed) * scale + fixed
    return 100.0 * bits / (t["crossings"] * LINK_PAYLOAD)


def table(t, relock, symbols):
    lost = sum(t["lost"].values())
    ineff_events = 100.0 * lost / t["window hits"] if t["window hits"] else float("inf")
    matrix_lost = sum(t["counters"][name] for name, _ in DROP_ROWS)
    ineff_matrix = 100.0 * matrix_lost / t["pixel hits"] if t["pixel hits"] else float("inf")
    bits_per_hit = t["event bits"] / t["sent hits"] if t["sent hits"] else float("inf")
    p999 = percentile(t["latency"])
    worst = max(t["latency"], default=None)
    rows = [
        ("Measured crossings (warm-up)", f"{t['crossings']:,} ({t['warmup']:,})"),
        ("Triggers measured (events)", f"{t['triggers']:,} ({t['events']:,})"),
        ("Pixel hits in measured windows", f"{t['window hits']:,}"),
        ("Pixel hits sent in them", f"{t['sent hits']:,}"),
    ]
    # The chip counts a hit lost to a full region and a full pool in one
    # counter, and flags the end-of-column overflow and the column limit with
    # one flag, so each pair is one row
    for kind, flag in LOSS_ROWS:
        label = f"Lost in measured events, {kind}" + (f" ({flag})" if flag else "")
        rows.append((label, f"{t['lost'].get(kind, 0):,}"))
    rows.append(("Pixel hits of the whole run", f"{t['pixel hits']:,}"))
    for name, text in DROP_ROWS:
        rows.append((f"Matrix drops, {text} ({name})", f"{t['counters'][name]:,}"))
    for name in COUNTER_ROWS:
        rows.append((f"Counter {name}", f"{t['counters'][name]:,}"))
    rows += [
        ("Inefficiency, measured events", f"{ineff_events:.4f} %"),
        ("Inefficiency, whole-run counters", f"{ineff_matrix:.4f} %"),
        ("Encoded bits per pixel hit", f"{bits_per_hit:.2f}"),
        ("Full-chip link load, 50 columns at this trigger rate",
         f"{chip_load(t):.1f} % of the payload" if chip_load(t) is not None else "-"),
        ("Data blocks of all blocks", f"{100.0 * t['data blocks'] / t['all blocks']:.1f} %"
         if t["all blocks"] else "-"),
        ("Latency 99.9th percentile, max", f"{p999 * CROSSING_US:.3f} us, {worst * CROSSING_US:.3f} us"
         if p999 is not None else "no sample"),
        ("Latency samples", f"{len(t['latency']):,}"),
        ("Command relock, worst", f"{relock} crossings over {symbols:,} symbols" if relock is not None
         else "no figure"),
        ("Event and counter mismatches", f"{t['errors']}"),
    ]
    # The targets hold at the nominal settings. With fine time or another hit
    # rate the same figures are given without a target.
    nominal = not t["ft_en"] and t["rate_scale"] == 1.0
    rows.insert(0, ("Settings", "nominal" if nominal else
                    f"fine time {'on' if t['ft_en'] else 'off'}, hit rate x {t['rate_scale']:g}, "
                    "figures without a target"))
    verdicts = [
        ("events and counters match the model", t["errors"] == 0 and not t.get("counters missing")),
        ("every run at the same settings", not t.get("mixed settings")),
    ]
    if not nominal:
        return rows, verdicts
    verdicts += [
        (f"digital inefficiency below {INEFFICIENCY_MAX} %",
         ineff_events < INEFFICIENCY_MAX and ineff_matrix < INEFFICIENCY_MAX),
        (f"bits per pixel hit at most {BITS_PER_HIT_MAX:g}", bits_per_hit <= BITS_PER_HIT_MAX),
        (f"99.9th percentile latency under {LATENCY_P999_MAX:g} us",
         p999 is not None and p999 * CROSSING_US < LATENCY_P999_MAX),
        (f"command relock within {RELOCK_MAX} crossings", relock is not None and relock <= RELOCK_MAX),
    ]
    return rows, verdicts


def print_table(rows, verdicts, path):
    width = max(len(name) for name, _ in rows)
    lines = [f"{name:<{width}}  {value}" for name, value in rows]
    lines += [("PASS " if ok else "FAIL ") + text for text, ok in verdicts]
    with open(path, "w") as f:
        f.write("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0 if all(ok for _, ok in verdicts) else 1


def check_main(args):
    figures, failures = run_figures(args.out)
    if failures:
        for text in failures:
            print(f"FAIL targets: {text}")
        return 1
    relock, symbols, logs = parse_relock(args.cmd_logs)
    if not logs:
        relock = None
    rows, verdicts = table(total([figures]), relock, symbols)
    # A part of a combined run is judged on its events only. The targets are
    # judged by combine over all parts.
    if args.part:
        verdicts = verdicts[:2]
    return print_table(rows, verdicts, os.path.join(args.out, "results.txt"))


# =============================================================================
# Combined figures of several seeds
# =============================================================================
def combine_main(args):
    runs = []
    failed = False
    for folder in args.runs:
        path = os.path.join(folder, "figures.json")
        if not os.path.exists(path):
            print(f"FAIL targets: {folder} has no figures")
            failed = True
            continue
        with open(path) as f:
            runs.append(json.load(f))
    if not runs:
        print("FAIL targets: no run has figures")
        return 1

    print(f"{'Seed':>4}  {'Warm-up':>7}  {'Measured':>8}  {'Events':>6}  {'Window hits':>11}  "
          f"{'Lost':>5}  {'Bits/hit':>8}  {'p99.9 us':>8}  {'Wall':>9}  {'Peak GB':>7}")
    for run in runs:
        wall = f"{run['wall s'] / 60:.1f} min" if run["wall s"] is not None else "-"
        memory = f"{run['peak kB'] / 1e6:.2f}" if run["peak kB"] is not None else "-"
        p999 = percentile(run["latency"])
        print(f"{run['seed']:>4}  {run['warmup']:>7,}  {run['crossings']:>8,}  {run['events']:>6,}  "
              f"{run['window hits']:>11,}  {sum(run['lost'].values()):>5,}  "
              f"{run['event bits'] / max(1, run['sent hits']):>8.2f}  "
              f"{p999 * CROSSING_US if p999 is not None else float('nan'):>8.3f}  {wall:>9}  {memory:>7}")

    relock, symbols, logs = parse_relock(args.cmd_logs)
    if not logs:
        relock = None
    t = total(runs)
    rows, verdicts = table(t, relock, symbols)
    seeds = [run["seed"] for run in runs]
    warmup = LATENCY_WARMUP if len(runs) > 1 else 0
    nominal = not t["ft_en"] and t["rate_scale"] == 1.0
    verdicts = [
        ("every run checked", not failed),
        (f"measured crossings add to at least {TARGET_CROSSINGS:,}",
         t["crossings"] >= TARGET_CROSSINGS or not nominal),
        (f"every seed distinct and after a warm-up of at least {warmup:,} crossings",
         len(set(seeds)) == len(seeds) and all(run["warmup"] >= warmup for run in runs)),
    ] + verdicts
    os.makedirs(args.out, exist_ok=True)
    return print_table(rows, verdicts, os.path.join(args.out, "combined.txt"))


# =============================================================================
# STREAM slice figures of several seeds
# =============================================================================
# The STREAM build has no trigger latency, so its seeds take the TRIG warm-up
STREAM_WARMUP    = LATENCY_WARMUP
STREAM_CROSSINGS = 20000
STREAM_COUNTERS  = ("HITS_ACCEPTED", "DROP_FULL", "DROP_ALIAS", "DROP_PURGE", "DROP_FLUSH", "EOC_OVF",
                    "SORT_FRAMES", "SORT_LATE", "SORT_DROP_AGE", "SORT_STALLS")


def read_fields(path):
    """Name and value columns of a summary or results file."""
    fields = {}
    with open(path) as f:
        for line in f:
            found = re.match(r"(\S.*?)\s{2,}(\S.*)$", line.rstrip())
            if found:
                fields[found[1]] = found[2]
    return fields


def number(text):
    return float(text.split()[0].replace(",", ""))


def stream_run(folder, crossings):
    """Figures of one STREAM slice seed, or a list of reasons it has none."""
    missing = [name for name in ("stim.txt", "summary.txt", "hits.txt", "run.log", "results.txt",
                                 "got_frames.txt", "got_ctrl.txt") if not os.path.exists(os.path.join(folder, name))]
    if missing:
        return None, [f"{folder} has no {', '.join(missing)}"]
    with open(os.path.join(folder, "run.log")) as f:
        log = f.read()
    if not re.search(r"^PASS stream ", log, re.M):
        failure = next((line for line in log.splitlines() if line.startswith("FAIL")), "no PASS line")
        return None, [f"{folder}: testbench run did not pass: {failure}"]

    summary = read_fields(os.path.join(folder, "summary.txt"))
    results = read_fields(os.path.join(folder, "results.txt"))
    errors = []
    first = int(summary["measured from edge"])
    epochs = []
    stimulus_hits = measured_hits = 0
    with open(os.path.join(folder, "hits.txt")) as f:
        for line in f:
            word = line.split()
            if word and word[0] == "EPOCH":
                epochs.append(int(word[2]))
            elif word and word[0] == "HIT":
                stimulus_hits += 1
                measured_hits += int(word[1]) >= first
    if len(epochs) != 1:
        return None, [f"{folder}: {len(epochs)} crossing count epochs, the slice run has one"]
    first_count = first + epochs[0]
    if int(summary["last edge"]) + epochs[0] >= fr.BX_MOD:
        return None, [f"{folder}: the crossing count wraps within the run"]

    frames = late = sent = 0
    measured = {"frames": 0, "late": 0, "sent": 0}
    inside = False
    with open(os.path.join(folder, "got_frames.txt")) as f:
        for line in f:
            word = line.split()
            if word and word[0] == "FRAME":
                inside = int(word[1]) >= first_count
                is_late = bool(int(word[3], 16) & fr.LATE)
                frames += 1
                late += is_late
                measured["frames"] += inside
                measured["late"] += inside and is_late
            elif word and word[0] == "HIT":
                sent += 1
                measured["sent"] += inside
    for name, value in (("frames", frames), ("late frames", late), ("pixel hits sent", sent)):
        if int(results[name]) != value:
            errors.append(f"{folder}: got_frames.txt holds {value} {name}, the testbench counted {results[name]}")
    if stimulus_hits != int(summary["pixel hits"]):
        errors.append(f"{folder}: hits.txt holds {stimulus_hits} hits, the summary {summary['pixel hits']}")

    names = {address: name for name, address in STREAM_ADDRESS.items()}
    counters = {}
    with open(os.path.join(folder, "got_ctrl.txt")) as f:
        for line in f:
            word = line.split()
            if len(word) == 3 and word[0] == "RDBK" and int(word[1], 16) in names:
                counters[names[int(word[1], 16)]] = int(word[2], 16)
    absent = [name for name in STREAM_COUNTERS if name not in counters]
    if absent:
        errors.append(f"{folder}: counters not read back: {absent}")

    wall, memory = read_time_report(os.path.join(folder, "time.txt"))
    with open(os.path.join(folder, "stim.txt")) as f:
        seed = re.search(r"seed (\d+)", f.readline())
    return {
        "seed": int(seed[1]) if seed else None,
        "mode": summary["mode"],
        "crossings": int(summary.get("measured crossings", crossings)),
        "warmup": int(summary["warm-up crossings"]),
        "stimulus hits": stimulus_hits,
        "measured stimulus hits": measured_hits,
        "frames": frames, "late": late, "sent": sent,
        "measured": measured,
        "payload bits": int(results["payload bits"]),
        "span": int(results["crossings"]),
        "data words": int(results["data words"]),
        "lag": int(number(results["largest lag"])),
        "counters": counters,
        "wall s": wall, "peak kB": memory,
        "errors": errors,
    }, errors


def stream_main(args):
    runs = []
    failures = []
    for folder in args.runs:
        run, errors = stream_run(folder, args.crossings)
        failures += errors
        if run is not None:
            runs.append(run)
    for text in failures:
        print(f"ERROR {text}")
    if not runs:
        print(f"FAIL stream-slice {args.case}: no run has figures")
        return 1

    def total(key):
        return sum(run[key] for run in runs)

    def counter(name):
        return sum(run["counters"].get(name, 0) for run in runs)

    walls = [run["wall s"] for run in runs if run["wall s"] is not None]
    memories = [run["peak kB"] for run in runs if run["peak kB"] is not None]
    measured = {key: sum(run["measured"][key] for run in runs) for key in ("frames", "late", "sent")}
    crossings = total("crossings")
    span = total("span")
    rows = [
        ("Seeds", " ".join(str(run["seed"]) for run in runs)),
        ("Measured crossings (warm-up)", f"{crossings:,} ({total('warmup'):,})"),
        ("Pixel hits, measured crossings", f"{total('measured stimulus hits'):,}"),
        ("Pixel hits sent, measured crossings", f"{measured['sent']:,}"),
        ("Frames (late), measured crossings", f"{measured['frames']:,} ({measured['late']:,})"),
        ("Pixel hits, whole runs", f"{total('stimulus hits'):,}"),
        ("Pixel hits sent, whole runs", f"{total('sent'):,}"),
        ("Frames (late), whole runs", f"{total('frames'):,} ({total('late'):,})"),
        ("Link load, whole runs, first frame to last", f"{100.0 * total('payload bits') / (span * LINK_PAYLOAD):.2f} % "
                                           f"of {span:,} crossings" if span else "-"),
        ("Pixel hits per link word, whole runs", f"{total('sent') / total('data words'):.3f}" if total("data words") else "-"),
        ("Largest lag to the last bit, whole runs", f"{max(run['lag'] for run in runs)} crossings"),
    ]
    rows += [(f"{name}, whole runs", f"{counter(name):,}") for name in STREAM_COUNTERS]
    rows += [
        ("Simulation wall time, longest seed", f"{max(walls) / 60:.1f} min" if walls else "not recorded"),
        ("Simulation wall time, sum over seeds", f"{sum(walls) / 60:.1f} min" if walls else "not recorded"),
        ("Peak memory, largest seed", f"{max(memories) / 1e6:.2f} GB" if memories else "not recorded"),
    ]
    seeds = [run["seed"] for run in runs]
    verdicts = [
        ("every seed passed the testbench and its files agree", not failures and len(runs) == len(args.runs)),
        (f"measured crossings add to at least {STREAM_CROSSINGS:,}", crossings >= STREAM_CROSSINGS),
        (f"every seed distinct and after a warm-up of at least {STREAM_WARMUP:,} crossings",
         len(set(seeds)) == len(seeds) and all(run["warmup"] >= STREAM_WARMUP for run in runs)),
    ]
    if all(run["mode"] == "exact" for run in runs):
        verdicts.append(("every hit of the measured crossings sent",
                         measured["sent"] == total("measured stimulus hits")))
    os.makedirs(args.out, exist_ok=True)
    return print_table(rows, verdicts, os.path.join(args.out, f"stream_{args.case}.txt"))


# =============================================================================
# Command line
# =============================================================================
def main(argv=None):
    parser = argparse.ArgumentParser(description="Targets of the 48-column slice")
    sub = parser.add_subparsers(dest="step", required=True)
    model = sub.add_parser("model", help="bits per hit and link load on the reference model")
    model.add_argument("--crossings", type=int, default=50000)
    model.add_argument("--seed", type=int, default=1)
    model.add_argument("--ft-en", type=int, default=0, help="1: events carry fine time")
    model.add_argument("--rate-scale", type=float, default=1.0, help="hit rate in units of 3 GHz/cm2")
    rate = sub.add_parser("rate", help="highest hit-rate scale at which the model's link keeps up")
    rate.add_argument("--crossings", type=int, default=20000)
    rate.add_argument("--seed", type=int, default=1)
    rate.add_argument("--ft-en", type=int, default=1)
    rate.add_argument("--first", type=float, default=1.0)
    rate.add_argument("--last", type=float, default=16.0)
    rate.add_argument("--increment", type=float, default=0.5)
    generate = sub.add_parser("generate", help="stimulus and expected files of the slice run")
    generate.add_argument("--crossings", type=int, default=50000, help="measured crossings")
    generate.add_argument("--warmup", type=int, default=0, help="crossings before the measured ones")
    generate.add_argument("--seed", type=int, default=1)
    generate.add_argument("--out", required=True)
    generate.add_argument("--core-cols", type=int, default=SLICE["n_ccol"])
    generate.add_argument("--core-rows", type=int, default=SLICE["n_crow"])
    generate.add_argument("--ft-en", type=int, default=0, help="1: ft_en written with the settings")
    generate.add_argument("--rate-scale", type=float, default=1.0, help="hit rate in units of 3 GHz/cm2")
    check = sub.add_parser("check", help="figures and checks of a finished slice run")
    check.add_argument("--out", required=True)
    check.add_argument("--cmd-logs", nargs="*", default=[])
    check.add_argument("--part", action="store_true", help="one seed of a combined run")
    combine = sub.add_parser("combine", help="figures of several checked runs together")
    combine.add_argument("--out", required=True)
    combine.add_argument("--runs", nargs="+", required=True)
    combine.add_argument("--cmd-logs", nargs="*", default=[])
    stream = sub.add_parser("stream", help="STREAM slice figures of several checked seeds")
    stream.add_argument("--case", required=True)
    stream.add_argument("--crossings", type=int, required=True, help="measured crossings of each seed")
    stream.add_argument("--out", required=True)
    stream.add_argument("--runs", nargs="+", required=True)
    args = parser.parse_args(argv)
    if args.step in ("check", "combine") and args.cmd_logs:
        args.cmd_logs = sorted(p for pattern in args.cmd_logs for p in glob.glob(pattern))
    steps = {"model": model_main, "rate": rate_main, "generate": generate_main, "check": check_main, "combine": combine_main,
             "stream": stream_main}
    return steps[args.step](args)


if __name__ == "__main__":
    sys.exit(main())
