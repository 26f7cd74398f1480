#!/usr/bin/env python3
# =============================================================================
# gen_stream.py : stimulus and expected files for one STREAM case
# =============================================================================

import argparse
import os
import sys
from collections import defaultdict

import numpy as np
import yaml

import command
import frame as fr
import gen
import link
import params
import stimulus
from gen import CaseError, preamble, stored_value
from registers import ADDRESS, CHIP_ID_VALUE, VERSION_VALUE
from stream import (DROP, LOST, MASK, PURGE, SENT, SORT_RELEASE, STR_AGE_MAX, STR_ENTRIES, WIPE, ResetSpan,
                    StreamHit, StreamModel)
from trig import TrigModel, Unpredictable, check_stuck, pixel_hits

# -----------------------------------------------------------------------------
# Registers of the STREAM build
# -----------------------------------------------------------------------------
STREAM_ADDRESS = dict(ADDRESS, SORT_FRAMES=0x0150, SORT_LATE=0x0151, SORT_DROP_AGE=0x0152,
                      EOC_OVF=0x0153, SORT_STALLS=0x0154)
# Pixel-hit drop counters, and the sorter's count of dropped region entries
DROP_COUNTERS = ("DROP_FULL", "DROP_ALIAS", "DROP_PURGE", "DROP_FLUSH")
ENTRY_COUNTER = "SORT_DROP_AGE"
RESET_VALUE = {"STORM_THR": 2048, "STORM_HOLDOFF": 16, "RATE_THR": 128, "GUARD_WINDOW": 4096,
               "AUTOMASK_BUDGET": 32, "STATUS_PERIOD": 0, "CTRL": 0}
PCFG_CLR_AUTO = 2
CTRL_TOT_DROP = 1
CTRL_FT_EN = 2

# -----------------------------------------------------------------------------
# Rates
# -----------------------------------------------------------------------------
# 80 MHz/cm2 against the 3 GHz/cm2 of the stimulus module
RATED_SCALE = 80.0 / 3000.0
FULL_CHIP = params.Geometry(50, 48)
CHIP_HITS_PER_CROSSING = FULL_CHIP.pixels * params.HITS_PER_PIXEL * RATED_SCALE
LINK_PAYLOAD = params.LANES * params.LANE_W * 64 / 66

# -----------------------------------------------------------------------------
# Timing constants of the stimulus
# -----------------------------------------------------------------------------
PILOT_QUIET   = 700   # crossings around a case's first hit without other hits
STATUS_SETTLE = 16    # crossings from a leading edge to the chip counters
TOT_DROP_QUIET = 400  # hit-free crossings before a CTRL.tot_drop change
DRAIN_EXACT   = 700   # crossings after the last hit before the final reads
DRAIN_LOAD    = 1600  # the same after an overload
RESET_QUIET   = 200   # hit-free crossings before the counter reads after a
                      # periphery reset, so the last frame has been released
WIPE_BAND     = 120   # crossings, ending SORT_RELEASE before a periphery
                      # reset, whose frames may still be in the chip at its start
DECISION_LAG  = 32    # crossings from a hit to the decision that adds it to
                      # its region's rate count, at most


class StreamBuilder(gen.Builder):
    def __init__(self, case, reset_edges=gen.RESET_EDGES):
        super().__init__(case, reset_edges)
        self.exact = case.get("exact", True)
        self.bx_spans = []
        self.per_spans = []
        self.pilots = []
        self.fate_windows = []
        self.late_groups = []
        self.gone = []
        self.errors = []
        self.checks = []
        self.guard_exempt = []
        self.results = []
        self.tot_drop = []
        self.after_model = []
        self.clears = []
        self.ft_changes = []
        self.spans = []

    # -------------------------------------------------------------------------
    # Commands
    # -------------------------------------------------------------------------
    def read(self, edge, name, value):
        """Read that must return value: an int, a (low, high) range, a
        function of the builder and the edge giving either, or None for any
        value."""
        first, last = self.frame(edge, command.read_frame(STREAM_ADDRESS[name]), ("read", name))
        self.reads.append((last, STREAM_ADDRESS[name], value))
        return last + gen.REG_SETTLE

    def write(self, edge, name, value):
        # A build without fine time stores 0 in ft_en
        if name == "CTRL":
            written = value
            value &= CTRL_TOT_DROP | (CTRL_FT_EN if self.ft_bits else 0)
        else:
            value = written = stored_value(name, value)
        first, last = self.frame(edge, command.write_frame(ADDRESS[name], written), ("write", name, written))
        act = last + gen.REG_SETTLE
        self.reg_log.append((last, act, name, value))
        self.regs[name] = value
        if name == "CNT_CLEAR":
            self.clears.append(act)
        if name == "CTRL":
            self.ft_changes.append((last, act, bool(value & CTRL_FT_EN)))
        return act

    def ft_en(self):
        return bool((self.reg("CTRL") or 0) & CTRL_FT_EN)

    def set_tot_drop(self, edge, value):
        """Write CTRL.tot_drop. The change applies from the next full header,
        so the first hits after it must come more than FRAME_DELTA_MAX
        crossings after the last frame before it. Returns the first edge
        for hits."""
        act = self.write(edge, "CTRL", int(value) | (CTRL_FT_EN if self.ft_en() else 0))
        first = act + fr.FRAME_DELTA_MAX + 8
        self.tot_drop.append((first, bool(value)))
        return first

    def reg(self, name):
        value = self.regs.get(name)
        return RESET_VALUE.get(name) if value is None else value

    def slot_edge(self, edge):
        """First symbol slot edge at or after edge that is free."""
        slot = self.stream.slot_at(edge)
        while not self.stream.free(slot):
            slot += 1
        return self.stream.edge(slot)

    # -------------------------------------------------------------------------
    # Pixels
    # -------------------------------------------------------------------------
    def pilot_pixel(self):
        return (self.geometry.cols - 1, self.geometry.rows - 1)

    def pilot(self, edge):
        """Single hit on a pixel of its own, with no other hit of that pixel
        nearby, which opens the traffic of a case."""
        col, row = self.pilot_pixel()
        self.pulse(edge, col, row, 3)
        self.pilots.append(edge)
        self.reserved.append(((col, row), edge - PILOT_QUIET, edge + PILOT_QUIET))
        return edge

    def burst_hits(self, first, last, hits_per_crossing, burst_mean=3.0):
        """Poisson bursts of clusters. A burst starts with the given mean rate
        over burst_mean crossings, so the mean flow is hits_per_crossing."""
        cluster_rate = hits_per_crossing / stimulus.MEAN_CLUSTER
        burst_rate = cluster_rate / burst_mean
        pulses = []
        starts = np.flatnonzero(self.rng.random(last - first + 1) < burst_rate) + first
        for start in starts.tolist():
            length = 1 + int(self.rng.poisson(burst_mean - 1))
            for k in range(length):
                if start + k <= last:
                    pulses.append(start + k)
        shapes = np.array([p for *_, p in stimulus.CLUSTER_SHAPES])
        busy = defaultdict(list)
        for key, lo, hi in self.pixel_quiet + self.reserved:
            busy[key].append((lo, hi))
        for n in pulses:
            index = self.rng.choice(len(stimulus.CLUSTER_SHAPES), p=shapes)
            _, width, height, _ = stimulus.CLUSTER_SHAPES[index]
            col0 = int(self.rng.integers(0, self.geometry.cols - width + 1))
            row0 = int(self.rng.integers(0, self.geometry.rows - height + 1))
            for dc in range(width):
                for dr in range(height):
                    length = int(stimulus.draw_lengths(self.rng, 1)[0])
                    key = (col0 + dc, row0 + dr)
                    if any(n <= hi and n + length - 1 >= lo for lo, hi in busy.get(key, ())):
                        continue
                    self.pulses.append((n, key[0], key[1], length))

    def flow_hits(self, first, last, hits_per_crossing):
        """Poisson clusters at a given mean number of pixel hits per crossing."""
        scale = hits_per_crossing / (self.geometry.pixels * params.HITS_PER_PIXEL)
        self.random_hits(first, last, scale)

    def span(self, first, last, col, row):
        """The hit of a pixel recorded by the model in first..last may be sent
        in the frame of any crossing of that range."""
        self.spans.append((first, last, col, row))

    def fate(self, lo, hi, fate, pixels=None):
        self.fate_windows.append((lo, hi, fate, None if pixels is None else set(pixels)))

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def reset_matrix(self, n, length):
        end = n + length
        self.clear_pixel_config(n, end + params.BX_RESET_EDGES)
        self.resets.append((n, "bx", length))
        self.ignored.append((n, end - 1 + params.BX_RESET_EDGES))
        self.bx_spans.append(ResetSpan(n, end))
        return end

    def reset_periphery(self, n, length):
        self.check_not_held(n)
        end = n + gen.held_length(n, length)
        self.resets.append((n, "per", length))
        self.per_spans.append(ResetSpan(n, end))
        self.ft_changes.append((n, end, False))
        self.lock_edge = self.relock_after(end)
        for name in list(self.regs):
            self.regs[name] = None
        return end

    # -------------------------------------------------------------------------
    # Model
    # -------------------------------------------------------------------------
    def run_stream(self):
        waveforms = defaultdict(list)
        injections = self.injection_pulses()
        for n, col, row, length in self.pulses + injections:
            waveforms[(col, row)].append((n, n + length - 1))
        masked = defaultdict(list)
        for key, intervals in self.masked.items():
            masked[key].extend(intervals)
        for key, (lo, _) in self.mask_state.items():
            masked[key].append((lo, 1 << 40))
        for key, lo in self.gone:
            masked[key].append((lo, 1 << 40))

        hits = [StreamHit(h.crossing, h.col, h.row, h.tot, h.tot, ft=h.ft)
                for h in pixel_hits(waveforms, masked, self.ignored, self.leading_bins(injections))]
        tot_drop = [(0, bool(self.case.get("registers", {}).get("CTRL", 0) & 1))] + self.tot_drop
        for first, _ in self.tot_drop:
            if any(first - TOT_DROP_QUIET <= h.crossing < first for h in hits):
                raise CaseError(f"hits within {TOT_DROP_QUIET} crossings before the tot_drop change at {first}")
        model = StreamModel(self.geometry, hits, self.bcr_edges, self.epochs(), self.bx_spans,
                            self.per_spans, tot_drop, self.ft_bits, self.ft_changes)
        self.model = model

        # Case rules first, then what resets can wipe
        for hit in hits:
            for lo, hi, fate, pixels in self.fate_windows:
                if lo <= hit.crossing <= hi and (pixels is None or (hit.col, hit.row) in pixels):
                    if hit.fate == SENT or fate == WIPE:
                        hit.fate = fate
        entries, bounds = model.arrival_bounds()
        for key, (_, latest) in bounds.items():
            for span in self.bx_spans:
                if key[0] < span.start <= latest:
                    for hit in entries[key]:
                        hit.fate = WIPE
            # A crossing less than SORT_RELEASE before a periphery reset has
            # not been released when it starts, so none of its frames can leave
            for span in self.per_spans:
                written = latest + SORT_RELEASE + 3 * 16
                if span.start - SORT_RELEASE < key[0] <= span.end + 1:
                    for hit in entries[key]:
                        hit.fate = LOST
                elif key[0] < span.start <= written:
                    for hit in entries[key]:
                        hit.fate = WIPE

        frames, flags = model.classify(self.exact)
        self.check_pilots(hits)
        self.check_guard(hits)
        for step in self.after_model:
            step(self, flags)
        return frames, flags

    def check_pilots(self, hits):
        pixel = self.pilot_pixel()
        if not self.pilots:
            raise CaseError("no pilot hit")
        for edge in self.pilots:
            same = [h for h in hits if (h.col, h.row) == pixel and abs(h.crossing - edge) <= PILOT_QUIET]
            if len(same) != 1 or same[0].crossing != edge or same[0].fate != SENT:
                raise CaseError(f"pilot at {edge} is not a single certain hit")

    def check_guard(self, hits):
        """Refuse a storm, a hot region or a stuck pixel that the case does
        not intend."""
        def tightest(name):
            active = [value for value in self.reg_values(name) if value]
            return min(active) if active else 1 << 30

        windows = [value for value in self.reg_values("GUARD_WINDOW") if value]
        guard = TrigModel(self.geometry, {
            "STORM_THR":    tightest("STORM_THR"),
            "RATE_THR":     tightest("RATE_THR"),
            "GUARD_WINDOW": max(windows),
        })
        guard.hits = [h for h in hits if not any(lo <= h.crossing <= hi for lo, hi in self.guard_exempt)]
        try:
            guard.check_guard(off=self.guard_off_crossings())
            check_stuck(self.pulses + self.injection_pulses(), self.geometry, min(windows),
                        self.expected_stuck, self.window_off_edges())
        except Unpredictable as error:
            raise CaseError(str(error)) from None

    def before_reset(self, spans):
        """Spans cut at the start of the first periphery reset after they
        begin, which restores the reset values."""
        return [(lo, min([hi] + [span.start for span in self.per_spans if span.start >= lo]))
                for lo, hi in spans]

    def guard_off_crossings(self):
        """Crossings whose decisions certainly fall where the guard is off."""
        return [(lo, hi - DECISION_LAG) for lo, hi in self.before_reset(self.guard_off_spans())]

    def window_off_edges(self):
        """Edges at which GUARD_WINDOW is certainly 0, from the effect of a
        write of 0 to the last nibble of the next write, when no win_stb
        comes. RATE_THR 0 stops only the hot flags, so it plays no part."""
        writes = sorted((last, act, value) for last, act, name, value in self.reg_log if name == "GUARD_WINDOW")
        spans = []
        for k, (_, act, value) in enumerate(writes):
            if value == 0:
                spans.append((act, writes[k + 1][0] if k + 1 < len(writes) else 1 << 40))
        return self.before_reset(spans)

    def reg_values(self, name):
        values = [RESET_VALUE[name]]
        values += [value for _, _, reg, value in self.reg_log if reg == name and value is not None]
        return values

    # -------------------------------------------------------------------------
    # Counter expectations
    # -------------------------------------------------------------------------
    def epoch_hits(self, edge, fates=(SENT, DROP, WIPE)):
        lo = self.epoch_start(edge)
        return [h for h in self.model.hits if lo <= h.crossing < edge and h.fate in fates]

    def hits_in(self, first, stop):
        return sum(1 for h in self.model.hits if first <= h.crossing < stop)

    def epoch_start(self, edge):
        """First edge whose hits the counters read at edge hold, after the
        last periphery reset or CNT_CLEAR."""
        reset = max([span.end + 3 for span in self.per_spans if span.end <= edge], default=0)
        return max([reset] + [clear for clear in self.clears if clear <= edge])

    def final_reads(self, edge, last_hit):
        """Counters after everything has drained, and the balance lines."""
        drain = DRAIN_EXACT if self.exact else DRAIN_LOAD
        edge = max(edge, last_hit + drain)
        names = ["HITS_ACCEPTED"] + list(DROP_COUNTERS) + [ENTRY_COUNTER, "EOC_OVF", "SORT_LATE",
                                                          "SORT_FRAMES", "SORT_STALLS", "STORMS",
                                                          "HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"]
        for name in names:
            edge = self.read(edge, name, self.counter_value(name))
        self.account()
        # The testbench counts frames from the last periphery reset only
        if not any(self.epoch_start(edge) == clear for clear in self.clears):
            self.checks.append(f"LATE_COUNT {STREAM_ADDRESS['SORT_LATE']:04x}")
            self.checks.append(f"FRAME_COUNT {STREAM_ADDRESS['SORT_FRAMES']:04x}")
        self.checks.append(f"ACCEPT {STREAM_ADDRESS['HITS_ACCEPTED']:04x} {STREAM_ADDRESS['DROP_FULL']:04x} "
                           "{lo} {hi}")
        self.final_edge = edge
        return edge

    def account(self):
        """Balance of the hits not sent against the drop counters."""
        self.checks.append("ACCOUNT " + " ".join(f"{STREAM_ADDRESS[n]:04x}" for n in DROP_COUNTERS)
                           + f" ENTRIES {STREAM_ADDRESS[ENTRY_COUNTER]:04x}")

    def counter_value(self, name):
        if name == "EOC_OVF":
            return 0
        if name in ("STORMS", "HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"):
            return self.case.get("expect", {}).get(name, 0)
        if not self.exact:
            return None
        if name == "HITS_ACCEPTED":
            return lambda b, edge: len(b.epoch_hits(edge))
        if name == "SORT_FRAMES":
            return lambda b, edge: len({h.crossing for h in b.epoch_hits(edge)})
        return 0

    def accept_range(self):
        """Accepted plus full drops at the final read, (low, high), without
        the hits of auto-masked pixels that the testbench adds as seen.
        Counts of hits near a periphery reset may land before or after the
        counters restart."""
        edge = self.final_edge
        spans = [span for span in self.per_spans if span.end <= edge]
        begin = spans[-1].start - 2 * STATUS_SETTLE if spans else -1
        settled = spans[-1].end + 2 if spans else -1
        clears = [clear for clear in self.clears if clear <= edge]
        if clears and clears[-1] > begin:
            begin = settled = clears[-1]
        # A matrix reset may also clear counts still on the status chain
        unsure = [(span.start - STATUS_SETTLE, span.start) for span in self.bx_spans]
        low = high = 0
        for hit in self.model.hits:
            if not begin <= hit.crossing < edge or hit.fate == MASK:
                continue
            high += 1
            if hit.crossing > settled and not any(lo <= hit.crossing < hi for lo, hi in unsure):
                low += 1
        return low, high

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    def write_stream_files(self, out, frames, flags, lanes=False, faults=False):
        os.makedirs(out, exist_ok=True)
        last = self._write_stim(out)

        with open(os.path.join(out, "frames.txt"), "w") as f:
            f.write(f"# case {self.case['name']}: {'exact frames' if self.exact else 'conservation only'}\n")
            for item in frames:
                for line in fr.frame_text(item):
                    f.write(line + "\n")

        model = self.model
        with open(os.path.join(out, "hits.txt"), "w") as f:
            f.write(f"# case {self.case['name']}\n")
            f.write(f"MODE {'exact' if self.exact else 'conservation'}\n")
            f.write(f"FT_BITS {self.ft_bits}\n")
            for first, offset in model.epochs:
                f.write(f"EPOCH {first} {offset}\n")
            spanned = set()
            for first, last, _, _ in self.spans:
                spanned.update(range(first, last + 1))
            for crossing in sorted(set(model.by_crossing) | spanned):
                may, must = flags.get(crossing, (0, 0))
                bcid = model.bcid(crossing)
                modes = model.modes.get(crossing) or model.ft_modes(crossing, crossing)
                mode = "*" if len(modes) > 1 else modes[0]
                f.write(f"X {crossing} {'*' if bcid is None else bcid} {may:x} {must:x} {mode}\n")
                for hit in model.by_crossing.get(crossing, ()):
                    tot = "-" if model.tot_drop_at(crossing) else hit.tot
                    f.write(f"HIT {crossing} {hit.col} {hit.row} {tot} {hit.fate} {hit.ft}\n")
            for first, last, col, row in self.spans:
                found = [h for h in model.hits if (h.col, h.row) == (col, row) and first <= h.crossing <= last]
                if len(found) != 1:
                    raise CaseError(f"the span {first}..{last} of pixel {col},{row} holds {len(found)} hits")
                f.write(f"SPAN {found[0].crossing} {col} {row} {first} {last}\n")
            minimum = sum(model.min_late_entries(group) for group in self.late_groups)
            if minimum:
                f.write(f"LATE_MIN {minimum}\n")
            low, high = self.accept_range()
            if self.ft_bits and self.ft_changes and all(value for _, _, value in self.ft_changes):
                f.write("BINS_ALL\n")
            for line in self.checks:
                f.write(line.format(lo=low, hi=high) + "\n")

        readbacks = []
        with open(os.path.join(out, "ctrl.txt"), "w") as f:
            for edge, addr, value in sorted(self.reads, key=lambda r: r[0]):
                if value is None:
                    f.write(f"RDBK {addr:04x} *\n")
                    readbacks.append((addr, 0))
                    continue
                data = value(self, edge) if callable(value) else value
                if isinstance(data, tuple):
                    low, high = data
                    readbacks.append((addr, low))
                    f.write(f"RDBK {addr:04x} {low:08x}..{high:08x}\n")
                    continue
                data &= 0xFFFFFFFF
                readbacks.append((addr, data))
                f.write(f"RDBK {addr:04x} {data:08x}\n")

        errors = list(self.errors)
        with open(os.path.join(out, "errors.txt"), "w") as f:
            for line in sorted(errors):
                f.write(line + "\n")

        encoded = self.encode_all(frames if self.exact else self.all_frames(flags))
        if lanes:
            self._write_lanes(os.path.join(out, "lanes.txt"), encoded, readbacks)
        if faults:
            chosen = frames if self.exact else self.all_frames(flags)
            for fault in FAULTS:
                if fault == "bin" and not any(item.ft_bits and not item.ft_either for item in chosen):
                    continue
                faulty = self.encode_all(plant_fault(fault, chosen))
                self._write_lanes(os.path.join(out, f"lanes_{fault}.txt"), faulty, readbacks)

        hits = model.hits
        span = max(1, last - (self.pilots[0] if self.pilots else 0))
        bits = sum(len(bits) for _, bits in encoded)
        self.results.append(("model payload bits", bits))
        self.results.append(("model link load", f"{100.0 * bits / (span * LINK_PAYLOAD):.2f} %"))
        with open(os.path.join(out, "summary.txt"), "w") as f:
            fates = defaultdict(int)
            for hit in hits:
                fates[hit.fate] += 1
            rows = [("case", self.case["name"]), ("mode", "exact" if self.exact else "conservation"),
                    ("last edge", last), ("pixel hits", len(hits)),
                    ("crossings with hits", len(model.by_crossing)), ("readbacks", len(self.reads))]
            rows += [(f"hits {fate}", count) for fate, count in sorted(fates.items())]
            rows += self.results
            rows += [("note", note) for note in model.notes + self.notes]
            for name, value in rows:
                f.write(f"{name:<22}{value}\n")
        return last

    def all_frames(self, flags):
        """Frames as if every hit were sent on time, for the lane file."""
        frames = []
        for crossing in sorted(self.model.by_crossing):
            hits = [h for h in self.model.by_crossing[crossing] if h.fate not in (LOST, PURGE)]
            if not hits:
                continue
            modes = self.model.modes[crossing]
            frames.append(fr.Frame(self.model.count(crossing), self.model.bcid(crossing), flags[crossing][1],
                                   self.model.tot_drop_at(crossing),
                                   fr.split_groups(fr.entries_of_hits([(h.col, h.row, h.tot, h.ft) for h in hits])),
                                   crossing, ft_bits=modes[-1], ft_either=len(modes) > 1))
        return frames

    def encode_all(self, frames):
        """(release crossing, bits) of every frame, with the encoder reset at
        every periphery reset."""
        encoder = fr.FrameEncoder()
        resets = sorted(s.start for s in self.per_spans)
        out = []
        for item in frames:
            # A frame still in the chip at a periphery reset is lost
            if any(item.edge < s.start <= item.edge + SORT_RELEASE + 8 for s in self.per_spans):
                continue
            while resets and resets[0] <= item.edge + SORT_RELEASE:
                resets.pop(0)
                encoder.reset()
            out.append((item.edge + SORT_RELEASE, encoder.encode(item)))
        return out

    def _write_stim(self, out):
        records = []
        for n, domain, length in self.resets:
            records.append((n, 0, f"R {n} {domain} {length}"))
        for (n, col, row, length), ft in self.pulse_bins():
            field = f" {ft}" if self.ft_bits else ""
            records.append((n, 1, f"H {n} {col} {row} {length}{field}"))
        records += self.command_records()
        last = max(r[0] for r in records)
        last = max(last, max(n + length for n, _, _, length in self.pulses) if self.pulses else 0)
        records.append((last, 3, f"E {last}"))
        records.sort(key=lambda r: (r[0], r[1]))
        with open(os.path.join(out, "stim.txt"), "w") as f:
            g = self.geometry
            f.write(f"# case {self.case['name']}, seed {self.case.get('seed', 1)}\n")
            width = f" {g.ft_bits}" if g.ft_bits != params.FT_MAX else ""
            f.write(f"P {g.n_ccol} {g.n_crow} {g.tag_bits}{width}\n")
            for record in records:
                f.write(record[2] + "\n")
        return last

    def _write_lanes(self, path, encoded, readbacks):
        """Lane words of this model's own link, frames offered at their
        release crossing and readbacks at the start."""
        lanes = link.LinkModel(align_period=1024, ctrl_cap=8)
        for addr, data in readbacks:
            lanes.offer_readback(addr, data)
        pending = sorted(encoded)
        t = 0
        tail = self.case.get("lanes_tail", 16)
        with open(path, "w") as f:
            while pending or not lanes.idle() or tail:
                while pending and pending[0][0] <= t:
                    lanes.offer_event(pending.pop(0)[1])
                if not pending and lanes.idle():
                    tail -= 1
                words = lanes.crossing()
                f.write(f"W {t} " + " ".join(f"{w:08x}" for w in words) + "\n")
                t += 1


# -----------------------------------------------------------------------------
# Faults planted in copies of the lane file, which the lane self-test must find
# -----------------------------------------------------------------------------
FAULTS = ("bcid", "split", "order", "missing", "bin")


def plant_fault(fault, frames):
    frames = [fr.Frame(f.crossing, f.bcid, f.flags, f.tot_drop, [list(g) for g in f.groups], f.edge,
                       f.ft_bits, f.ft_either)
              for f in frames]
    middle = len(frames) // 2
    if fault == "bcid":
        frames[middle].bcid = (frames[middle].bcid + 1) % params.BCID_MOD
    elif fault == "split":
        k = next(k for k in range(middle, len(frames) - 1) if sum(map(len, frames[k].groups)) > 1)
        entry = frames[k].groups[-1].pop()
        frames[k + 1].groups[-1].append(entry)
        frames[k + 1].groups[-1].sort(key=lambda e: e.core)
    elif fault == "order":
        frames[middle], frames[middle + 1] = frames[middle + 1], frames[middle]
        frames[middle].edge, frames[middle + 1].edge = frames[middle + 1].edge, frames[middle].edge
    elif fault == "missing":
        del frames[middle]
    elif fault == "bin":
        k = next(k for k in range(middle, len(frames)) if frames[k].ft_bits and not frames[k].ft_either)
        entry = frames[k].groups[0][0]
        p = next(p for p in range(4) if entry.hitmap >> p & 1)
        bins = list(entry.ft)
        bins[p] ^= 1
        frames[k].groups[0][0] = fr.Entry(entry.dc, entry.row, entry.hitmap, entry.tot, tuple(bins))
    return frames


# =============================================================================
# Cases
# =============================================================================
def start(b):
    """Preamble, then the first pilot. Returns the first edge for traffic."""
    edge = preamble(b)
    b.pilot(edge + 8)
    return edge + 40


def periodic_bcr(b, first, last):
    edge = b.bcr_edges[-1] + params.BCR_PERIOD
    while edge < last:
        if edge >= first:
            b.bcr(edge)
        edge += params.BCR_PERIOD


def spread_cluster(b, n, col, row, width, height, lengths):
    k = 0
    for dc in range(width):
        for dr in range(height):
            b.pulse(n, col + dc, row + dr, lengths[k % len(lengths)])
            k += 1


def case_cluster_regions(b):
    edge = start(b)
    g = b.geometry

    # Clusters across region and core borders, every pixel with its own ToT
    lengths = [(1, 12), (3, 14), (2, 9, 15, 5), (7, 1, 20, 4), (15, 3, 8, 11, 2, 13)]
    n = edge + 40
    shapes = [(1, 1, 2, 2), (7, 3, 2, 2), (3, 7, 2, 3), (5, 1, 1, 4), (7, 7, 2, 2), (2, 6, 3, 2)]
    for k in range(b.case.get("clusters", 48)):
        col, row, width, height = shapes[k % len(shapes)]
        col = (col + 4 * (k // len(shapes))) % (g.cols - width)
        row = (row + 2 * (k // len(shapes))) % (g.rows - height)
        spread_cluster(b, n, col, row, width, height, lengths[k % len(lengths)])
        n += 3 + k % 5
    last_hit = n + 30

    # Trigger symbols have no action and no count in STREAM
    for k in range(4):
        b.single(edge + 100 * (k + 1), command.trigger(0xF, k), ("trigger",))

    # Sparse background
    b.random_hits(edge, last_hit, b.case.get("rate_scale", 0.02))
    edge = b.final_reads(last_hit, last_hit)
    for name in ("TRIG_RECEIVED", "TRIG_ACCEPTED", "EVENTS"):
        edge = b.read(edge, name, 0)


def case_bcr_period(b):
    edge = start(b)
    periods = b.case.get("periods", 3)
    last_hit = b.bcr_edges[0] + periods * params.BCR_PERIOD + 200
    periodic_bcr(b, edge, last_hit)

    # Clusters whose ToT runs across each BCR, read out after it
    for bcr in b.bcr_edges[1:]:
        for k, offset in enumerate((-20, -12, -6, -3, -2, -1, 0, 1, 2, 5)):
            col = (5 * k) % (b.geometry.cols - 2)
            row = (3 * k + 1) % (b.geometry.rows - 2)
            spread_cluster(b, bcr + offset, col, row, 2, 2, (15, 6, 20, 2))
    b.random_hits(edge, last_hit, b.case.get("rate_scale", 0.05))
    b.final_reads(last_hit, last_hit)


def case_rate(b):
    edge = start(b)
    span = b.case.get("crossings", 20000)
    last_hit = edge + span
    periodic_bcr(b, edge, last_hit)
    flow = b.geometry.pixels * params.HITS_PER_PIXEL * RATED_SCALE * b.case.get("rate_factor", 1.0)
    b.burst_hits(edge, last_hit, flow, b.case.get("burst_mean", 3.0))
    b.results.append(("pixel hits per crossing", f"{flow:.4f}"))
    b.final_reads(last_hit, last_hit)


def case_output_lag(b):
    edge = start(b)
    g = b.geometry

    # Whole-matrix crossings two apart, so every region holds three entries.
    # The last one takes every other row, which sets the backlog.
    burst = edge + 60
    crossings = b.case.get("burst_crossings", 3)
    encoder = fr.FrameEncoder()
    bits = 0
    for k in range(crossings):
        hits = []
        for col in range(g.cols):
            for row in range(g.rows):
                if (col, row) == b.pilot_pixel() or (k == crossings - 1 and row % 2):
                    continue
                b.pulse(burst + 2 * k, col, row, 1)
                hits.append((col, row, 1))
        bits += len(encoder.encode(fr.Frame(k, k, 0, False, fr.split_groups(fr.entries_of_hits(hits)))))
    b.guard_exempt.append((burst, burst + 2 * crossings))
    b.results.append(("model output backlog", f"{bits / LINK_PAYLOAD:.0f} crossings"))

    # Traffic after the burst keeps frames coming
    b.random_hits(burst + 2 * crossings + 1, burst + 600, b.case.get("rate_scale", 0.1))
    b.final_reads(burst + 600, burst + 600)


def case_overload(b):
    edge = start(b)
    span = b.case.get("crossings", 2000)
    flow = CHIP_HITS_PER_CROSSING * b.case.get("chip_factor", 2.0)
    load_end = edge + 100 + span
    b.flow_hits(edge + 100, load_end, flow)
    b.fate(edge + 100 - 32, load_end + DRAIN_LOAD, DROP)
    b.guard_exempt.append((edge + 100, load_end))
    b.results.append(("pixel hits per crossing", f"{flow:.2f}"))

    # Normal traffic once the chip has drained
    after = load_end + DRAIN_LOAD + 8
    b.pilot(after)
    b.random_hits(after + 40, after + 1500, b.case.get("rate_scale", 0.05))
    b.final_reads(after + 1500, after + 1500)


def case_slice(b):
    edge = start(b)
    span = b.case.get("crossings", 50000)
    warmup = b.case.get("warmup", 0)
    first = edge
    last_hit = first + warmup + span
    periodic_bcr(b, edge, last_hit)
    flow = CHIP_HITS_PER_CROSSING * b.case.get("chip_factor", 1.0)
    b.flow_hits(first, last_hit, flow)
    b.results.append(("hits per crossing", f"{flow:.2f}"))
    b.results.append(("hit rate", f"{slice_rate(b.geometry, flow):.0f} MHz/cm2"))
    b.results.append(("full-chip rate", f"{RATED_MHZ * b.case.get('chip_factor', 1.0):.1f} MHz/cm2"))
    b.results.append(("fine time", f"{b.ft_bits} bits per hit" if b.ft_en() else "off"))
    b.results.append(("warm-up crossings", warmup))
    b.results.append(("measured crossings", span))
    b.results.append(("measured from edge", first + warmup))
    if not b.exact:
        b.fate(first, last_hit + DRAIN_LOAD, DROP)
        b.guard_exempt.append((first, last_hit))
    b.final_reads(last_hit, last_hit)


def slice_rate(geometry, hits_per_crossing):
    """Hit rate in MHz/cm2 of a flow on a matrix of this geometry."""
    return 3000.0 * hits_per_crossing / (geometry.pixels * params.HITS_PER_PIXEL)


def case_storm(b):
    edge = start(b)
    g = b.geometry
    b.random_hits(edge, edge + 1000, b.case.get("rate_scale", 0.1))

    # Checkerboard storm: half of the pixels fire in every crossing
    storm = edge + 1100
    length = b.case.get("storm_crossings", 20)
    for col in range(g.cols):
        for row in range(g.rows):
            if (col, row) == b.pilot_pixel():
                continue
            for n in range(storm + (col + row) % 2, storm + length, 2):
                b.pulse(n, col, row, 1)
    holdoff = b.reg("STORM_HOLDOFF")
    storm_end = storm + length + holdoff + 8
    b.fate(storm, storm_end, PURGE)
    b.guard_exempt.append((storm, storm + length))
    first = sum(1 for col in range(g.cols) for row in range(g.rows)
                if (col + row) % 2 == 0 and (col, row) != b.pilot_pixel())
    b.errors.append(f"ERR STORM {first} *")

    # Traffic after the storm over the whole matrix must still arrive
    after = storm_end + 200
    b.random_hits(after, after + 3000, b.case.get("rate_scale", 0.1))
    b.final_reads(after + 3000, after + 3000)


def case_late64(b):
    edge = late_burst(b, start(b) + 60)
    b.final_reads(edge, edge)


def case_reset_bx(b):
    edge = start(b)
    rate = b.case.get("rate_scale", 0.2)
    n = edge + b.case.get("traffic", 2000)
    length = b.case.get("reset_edges", 4)

    # The reset ends where a symbol slot starts, so a read can sit in the
    # first cycle after it
    n = b.slot_edge(n + length) - length
    end = b.reset_matrix(n, length)
    for k, offset in enumerate((-60, -30, -12, -4, -1, 1)):
        spread_cluster(b, n + offset, (2 + 3 * k) % (b.geometry.cols - 2), 1 + 2 * k, 2, 2, (2, 5, 9, 3))
    b.random_hits(edge, n + length + 4, rate)
    b.pulse(end, 5, 5, 1)
    b.read(end, "CHIP_ID", CHIP_ID_VALUE)
    b.pulse(end + 2, 6, 6, 3)
    b.pulse(end + 4, 9, 2, 3)
    b.random_hits(end + 5, end + 2000, rate)
    b.final_reads(end + 2000, end + 2000)


def case_reset_bx_leaf(b):
    """Matrix reset alone in traffic with a mask write held to its release,
    a read of PIXCFG in the first cycle after it, clusters before it whose
    frames carry hist_lost, one-edge pulses on its last edges and clusters
    from the first edge out of it, whose frames carry no flag. The regions
    apply the mask at edge b + 6."""
    edge = start(b)
    rate = b.case.get("rate_scale", 0.2)
    length = b.case.get("reset_edges", 64)

    # The first edge out of reset starts the free slots of a read frame
    read_slots = len(command.read_frame(STREAM_ADDRESS["PIXCFG"]))
    n = edge + b.case.get("traffic", 2000)
    while True:
        release = n + length + params.BX_RESET_EDGES
        slot = b.stream.slot_at(release)
        if b.stream.edge(slot) == release and all(b.stream.free(slot + k) for k in range(read_slots)):
            break
        n += 1
    b.reset_matrix(n, length)
    b.quiet.append((n, release + 2))
    for k, offset in enumerate((-60, -30, -12, -4, -1)):
        spread_cluster(b, n + offset, (2 + 3 * k) % (b.geometry.cols - 2), 1 + 2 * k, 2, 2, (2, 5, 9, 3))

    # Mask write while the pin is low, then the read of PIXCFG
    col, row = b.case.get("masked_pixel", (5, 6))
    dc, region_row, pixel = col // 2, row // 2, col % 2 + 2 * (row % 2)
    neighbour = (col ^ 1, row)
    b.pixcfg(n + params.NIBBLES, gen.PCFG_WRITE, dc=dc, row=region_row, mask=1 << pixel)
    b.read(release, "PIXCFG", b.pixcfg_word)
    if b.stream.slots.get(slot, (None, ()))[1] != ("read", "PIXCFG"):
        raise CaseError(f"the read of PIXCFG does not start at the release edge {release}")

    # One-edge pulses on the last edges in reset, clusters from the first
    # edge out of it, and the masked pixel and its neighbour once the mask
    # has landed
    ignored = [(release - 3 + k, 4 * k, 1) for k in range(3)]
    for x, pulse_col, pulse_row in ignored:
        b.pulse(x, pulse_col, pulse_row, 1)
    spread_cluster(b, release, 8, 8, 2, 2, (5, 7, 6, 8))
    spread_cluster(b, release + 1, 12, 2, 2, 2, (5, 7, 6, 8))
    spread_cluster(b, release + 2, 0, 12, 2, 2, (5, 7, 6, 8))
    b.pulse(release, *neighbour, 1)
    b.pulse(release + 2, *neighbour, 2)
    b.pulse(release + 2, col, row, 3)

    # Traffic after the release, and the mask read back
    last = release + 2000
    b.random_hits(edge, last, rate)
    edge = b.pixcfg(release + 4 * gen.QUIET_MARGIN, gen.PCFG_READ, dc=dc, row=region_row)
    b.read(edge + 8, "PIXCFG_RDATA", 1 << 31 | 1 << (4 + pixel))
    b.final_reads(last, last)

    def check_release(b, flags):
        hits = {(h.crossing, h.col, h.row): h for h in b.model.hits}
        if any(key in hits for key in ignored) or (release + 2, col, row) in hits:
            raise CaseError("a hit in reset or of the masked pixel is expected")
        for x in (release, release + 1, release + 2):
            certain = [h.fate == SENT for h in b.model.by_crossing[x]]
            if flags[x] != (0, 0) or not all(certain):
                raise CaseError(f"crossing {x} after the release is not predicted exactly")
        if (release, *neighbour) not in hits or (release + 2, *neighbour) not in hits:
            raise CaseError("the neighbour of the masked pixel is missing")

    b.after_model.append(check_release)

def case_reset_per(b):
    edge = start(b)
    rate = b.case.get("rate_scale", 0.2)
    n = edge + b.case.get("traffic", 2000)
    length = b.case.get("reset_edges", 20)
    n = b.slot_edge(n + length) - length
    while (n + length - gen.STREAM_START) % params.NIBBLES:
        n += 1
    end = b.reset_periphery(n, length)
    for k, offset in enumerate((-300, -120, -40, -10, -2, 5, length + 3)):
        spread_cluster(b, n + offset, 2 + 2 * k, 1 + 2 * k, 2, 2, (2, 5, 9, 3))
    b.random_hits(edge, end + 300, rate)
    b.pulse(end, 5, 5, 2)

    # The last edge whose hits are lost and the first recorded one
    spread_cluster(b, end + 1, 12, 2, 2, 1, (4, 7))
    spread_cluster(b, end + 2, 12, 6, 2, 2, (3, 6, 1, 15))

    # A read in the first symbol after the reset must not act, the decoder
    # being unlocked
    slot = b.stream.slot_at(end)
    symbols = command.read_frame(STREAM_ADDRESS["CHIP_ID"])
    if b.stream.edge(slot) != end or not all(b.stream.free(slot + k) for k in range(len(symbols))):
        raise CaseError("the read after the periphery reset meets a sync slot")
    for k, symbol in enumerate(symbols):
        b.stream.slots[slot + k] = (symbol, ("ignored read",))

    # Relock, BCR, the registers again, a register at its reset value
    edge = b.read(b.lock_edge, "STORM_THR", RESET_VALUE["STORM_THR"])
    edge = b.bcr(edge)
    for name, value in b.case.get("registers", {}).items():
        edge = b.write(edge, name, int(value))
    b.pilot(edge + 8)
    b.random_hits(edge + 40, edge + 2500, rate)
    b.final_reads(edge + 2500, edge + 2500)


def case_reset_per_short(b):
    """Periphery resets of several lengths in traffic at the rated flow,
    each followed by the relock and exact counter reads."""
    edge = start(b)
    first = edge
    for length in b.case.get("reset_lengths", range(1, 8)):
        edge = short_reset_segment(b, edge, length)
    b.random_hits(first, edge, RATED_SCALE * b.case.get("rate_factor", 1.0))
    b.final_reads(edge, edge)
    b.after_model.append(check_certain)


def check_certain(b, flags):
    """Refuse a hit that may or may not be sent, or a frame whose flags are
    not certain, so that every frame of the case is predicted."""
    for crossing, hits in b.model.by_crossing.items():
        fates = {h.fate for h in hits}
        if not fates <= {SENT, LOST}:
            raise CaseError(f"crossing {crossing} has hits of fates {sorted(fates)}")
        if SENT in fates and flags[crossing][0] != flags[crossing][1]:
            raise CaseError(f"the flags of crossing {crossing} are not certain")


def short_reset_segment(b, edge, length):
    """One periphery reset of `length` edges. Returns the first edge after
    its counter reads."""
    g = b.geometry
    symbols = command.read_frame(STREAM_ADDRESS["CHIP_ID"])

    # The held reset ends where a read frame can start
    held = max(length, gen.RESET_HOLD)
    n = edge + b.case.get("traffic", 1500)
    while True:
        slot = b.stream.slot_at(n + held)
        if b.stream.edge(slot) == n + held and all(b.stream.free(slot + k) for k in range(len(symbols))):
            break
        n += 1
    end = b.reset_periphery(n, length)
    last = end - 1
    used = []

    # No background where a frame may or may not leave before the reset
    b.quiet.append((n - SORT_RELEASE - WIPE_BAND, n - SORT_RELEASE))

    # One-pixel hits in every crossing from 40 before the reset to e + 4,
    # moving over the DCs, so that every DC bus carries entries when it starts
    per_crossing = b.case.get("bus_hits", 1)
    for j, x in enumerate(range(n - 40, last + 5)):
        for i in range(per_crossing):
            k = j * per_crossing + i
            col = 2 * (k % g.dcs) + (k // g.dcs) % 2
            row = (3 * k + k // 16) % 8
            b.pulse(x, col, row, 1 + k % 4)
            used.append((col, row))

    # Long pulses whose ToT runs through the reset, one in every crossing
    # from 20 before it to e + 2, a pulse held through it and one that
    # starts in it
    for k, x in enumerate(range(n - 20, last + 3)):
        col, row = k % 16, 8 if k < 16 else 15
        if (col, row) != b.pilot_pixel():
            b.pulse(x, col, row, (15, 18, 20, 8, 12)[k % 5])
            used.append((col, row))
    for x, col, row in ((n - 3, 0, 14), (n + length // 2, 1, 14)):
        b.pulse(x, col, row, length + 12)
        used.append((col, row))

    # Clusters on the counter limits e - 5, e - 4 and e - 3, the last lost
    # edge e + 2, the first recorded edge e + 3 and the one after it
    for k, offset in enumerate((-5, -4, -3, 2, 3, 4)):
        col, row = 2 * k + 2, 9 + 2 * (k % 3)
        spread_cluster(b, last + offset, col, row, 2, 2, (2, 5, 9, 3))
        used += [(col + dc, row + dr) for dc in range(2) for dr in range(2)]
    for key in set(used):
        b.reserved.append((key, n - 100, end + 40))

    # A read in the first cycle after the reset must not act, the decoder
    # being unlocked
    for k, symbol in enumerate(symbols):
        b.stream.slots[slot + k] = (symbol, ("ignored read",))

    # A read in the first slot that can act, BCR and the registers again
    edge = b.read(b.lock_edge, "STORM_THR", RESET_VALUE["STORM_THR"])
    relock = b.stream.slot_at(b.lock_edge)
    if b.stream.edge(relock) != b.lock_edge or b.stream.slots[relock][1] != ("read", "STORM_THR"):
        raise CaseError(f"the read after the relock does not start at edge {b.lock_edge}")
    edge = b.bcr(edge)
    for name, value in b.case.get("registers", {}).items():
        edge = b.write(edge, name, int(value))

    # Counters with no hit near the reads. Hits from e - 3 on are accepted
    # after the restart, and those from e - 4 to e + 2 are flushed.
    edge = max(edge, end + b.case.get("count_after", 600))
    b.quiet.append((edge - RESET_QUIET, edge + 60 * params.NIBBLES))
    edge = b.read(edge, "HITS_ACCEPTED", lambda b, read: reset_count(b, last - 3, read))
    edge = b.read(edge, "DROP_FLUSH", lambda b, read: reset_count(b, last - 4, last + 3))
    edge = b.read(edge, "SORT_FRAMES", lambda b, read: len(sent_crossings(b, last + 3, read)))
    for name in ("DROP_FULL", "DROP_ALIAS", "DROP_PURGE", "SORT_LATE", "SORT_DROP_AGE"):
        edge = b.read(edge, name, 0)
    if edge > b.quiet[-1][1]:
        raise CaseError(f"counter reads after the reset at {n} run past their quiet interval")
    return edge + gen.POINT_MARGIN


def reset_count(b, first, stop):
    """Pixel hits sampled at edges first .. stop - 1, all of which the
    regions take without a full drop."""
    hits = [h for h in b.model.hits if first <= h.crossing < stop]
    if any(h.fate in (DROP, MASK, PURGE) for h in hits):
        raise CaseError(f"hits from edge {first} may be dropped, so the count is not known")
    return len(hits)


def sent_crossings(b, first, stop):
    """Crossings from first to stop - 1 with hits, every one of them sent."""
    crossings = {h.crossing for h in b.model.hits if first <= h.crossing < stop}
    if any(h.fate != SENT for c in crossings for h in b.model.by_crossing[c]):
        raise CaseError(f"a frame from edge {first} on may lose hits")
    return crossings


def case_cnt_clear(b):
    """Counters read after traffic, cleared by a CNT_CLEAR write, read again
    at once and after a second burst of traffic."""
    edge = start(b)
    rate = RATED_SCALE * b.case.get("rate_factor", 1.0)
    traffic = b.case.get("traffic", 1500)
    b.random_hits(edge, edge + traffic, rate)
    edge = counter_block(b, edge + traffic + DRAIN_EXACT)

    # Nothing counts between the clear and the reads after it
    clear = b.write(edge, "CNT_CLEAR", 1)
    edge = counter_block(b, clear)

    b.random_hits(edge + 100, edge + 100 + traffic, rate)
    b.final_reads(edge + 100 + traffic, edge + 100 + traffic)


def counter_block(b, edge):
    """Reads of the matrix and sorter counters with no hit near them.
    Returns the first edge after them."""
    first = edge
    names = ("HITS_ACCEPTED", "SORT_FRAMES") + DROP_COUNTERS + (ENTRY_COUNTER, "EOC_OVF", "SORT_LATE",
                                                                "SORT_STALLS")
    for name in names:
        edge = b.read(edge, name, b.counter_value(name))
    b.quiet.append((first - RESET_QUIET, edge))
    return edge


def case_wrap(b):
    edge = start(b)
    last_hit = edge + b.case.get("crossings", 70000)
    periodic_bcr(b, edge, last_hit)
    b.random_hits(edge, last_hit, b.case.get("rate_scale", 0.05))
    b.final_reads(last_hit, last_hit)


def case_noisy_stuck(b):
    edge = start(b)
    rate_thr = b.reg("RATE_THR")
    window = b.reg("GUARD_WINDOW")

    # Noisy pixel: twice RATE_THR one-crossing hits within one guard window,
    # so one window holds RATE_THR of them wherever the strobes fall. A hit
    # after the RATE_THR-th may or may not be masked.
    noisy = (2, 3)
    region = (noisy[0] // 2, noisy[1] // 2)
    n0 = edge + 100
    spacing = max(4, window // (4 * rate_thr))
    times = [n0 + spacing * k for k in range(2 * rate_thr)]
    for n in times:
        b.pulse(n, *noisy, 1)
    b.fate(times[rate_thr], times[-1], MASK, [noisy])
    masked_from = times[-1] + 1
    for k in range(4):
        b.pulse(masked_from + 100 + 20 * k, *noisy, 2)
    b.errors.append(f"ERR HOT {region[0]} {region[1]} 1")

    # Stuck pixel: high across two guard strobes gives one saturated hit
    stuck = (9, 12)
    stuck_region = (stuck[0] // 2, stuck[1] // 2)
    s0 = n0 + 10
    b.pulse(s0, *stuck, 2 * window + 50)
    stuck_end = s0 + 2 * window + 50
    for k in range(3):
        b.pulse(stuck_end + 40 + 20 * k, *stuck, 3)
    b.gone.append((stuck, s0 + params.TOT_SAT))
    b.errors.append(f"ERR STUCK {stuck_region[0]} {stuck_region[1]} 2")
    b.expected_stuck = (stuck_region,)

    # Both regions stay out of the background
    quiet_end = stuck_end + 200
    for area in (region, stuck_region):
        for col in range(2 * area[0], 2 * area[0] + 2):
            for row in range(2 * area[1], 2 * area[1] + 2):
                b.reserved.append(((col, row), edge, quiet_end + 600))
    b.guard_exempt.append((n0 - 1, quiet_end))
    b.random_hits(edge, quiet_end, b.case.get("rate_scale", 0.05))

    # Auto-mask bits of the stuck region, then cleared for the noisy one
    edge = b.pixcfg(quiet_end, gen.PCFG_READ, dc=stuck_region[0], row=stuck_region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", gen.pixcfg_rdata(stuck))
    edge = b.pixcfg(edge, PCFG_CLR_AUTO, dc=region[0], row=region[1])
    b.masked.setdefault(noisy, []).append((masked_from, edge))
    back = edge + 40
    for k in range(3):
        b.pulse(back + 30 * k, *noisy, 3)
    b.final_reads(back + 100, back + 100)


def case_guard_off(b):
    """Rate guard off at GUARD_WINDOW 0: a pixel hit every period crossings
    far past RATE_THR, a pixel held high for many would-be windows and
    background in every other region. Every hit is sent, and no region is
    flagged, counted or auto-masked."""
    edge = start(b)
    cfg = b.case
    rate_thr = b.reg("RATE_THR")
    if b.reg("GUARD_WINDOW") != 0 or not rate_thr:
        raise CaseError("the case needs GUARD_WINDOW 0 and RATE_THR above 0")
    period = cfg.get("hot_period", 15)

    # Hot pixel
    hot = tuple(cfg.get("hot_pixel", (2, 3)))
    region = b.geometry.region(*hot)
    n0 = edge + 100
    times = [n0 + period * k for k in range(cfg.get("hot_pulses", 4 * rate_thr))]
    for n in times:
        b.pulse(n, *hot, 1)

    # Pixel held high, then short pulses
    held = tuple(cfg.get("held_pixel", (9, 12)))
    held_region = b.geometry.region(*held)
    length = cfg.get("held_length", 1000)
    h0 = n0 + 10
    b.pulse(h0, *held, length)
    after = h0 + length + 40
    for k in range(3):
        b.pulse(after + 20 * k, *held, 3)

    # Background everywhere else
    quiet_end = max(times[-1], after + 40) + 100
    for area in (region, held_region):
        for col in range(2 * area[0], 2 * area[0] + 2):
            for row in range(2 * area[1], 2 * area[1] + 2):
                b.reserved.append(((col, row), edge, quiet_end + 600))
    b.random_hits(edge, quiet_end, cfg.get("rate_scale", 0.3))

    # Flags and auto-mask bits of both regions stay clear
    edge = quiet_end
    for area in (region, held_region):
        edge = b.pixcfg(edge, gen.PCFG_READ, dc=area[0], row=area[1])
        edge = b.read(edge + 8, "PIXCFG_RDATA", 1 << 31)
    b.final_reads(edge, quiet_end)


def case_guard_restart(b):
    """A pixel high across the guard strobe that comes GUARD_WINDOW
    crossings after a periphery reset ends at e1, and across the restart
    strobe a few tens of crossings later, which a second periphery reset or
    GUARD_WINDOW written to 0 and back gives. A restart ends no window, so
    the pixel is neither flagged stuck nor auto-masked and its later hits
    are sent. A case that expects STUCK_REGIONS 1 instead raises the pixel
    while the window is off and holds it for more than one window after
    the restart, so the check armed at the restart flags it at the next
    strobe. The offsets of the case file count from e1."""
    cfg = b.case
    edge = start(b)
    pixel = tuple(cfg.get("pixel", (9, 12)))
    region = b.geometry.region(*pixel)
    offset, length = cfg["high"]
    stuck = bool(b.counter_value("STUCK_REGIONS"))
    if (stuck or "window" in cfg) and "window_off" not in cfg:
        raise CaseError("window and a stuck pixel need the restart by a write")

    # Periphery reset of two low edges, the pilot's frame sent before it.
    # It ends where both writes of GUARD_WINDOW can act at their offsets.
    n = edge + 400
    if "window_off" in cfg:
        n = next((k for k in range(n, n + params.NIBBLES * params.SYNC_INTERVAL)
                  if restart_writes_fit(b, k + gen.RESET_HOLD - 1, cfg)), None)
        if n is None:
            raise CaseError("no periphery reset lets both writes of GUARD_WINDOW act at their offsets")
    e1 = b.reset_periphery(n, 2) - 1
    b.pulse(e1 + offset, *pixel, length)

    # Restart by a periphery reset of one low edge
    if "reset_at" in cfg:
        b.reset_periphery(e1 + cfg["reset_at"], 1)

    # Restart by GUARD_WINDOW written to 0 and back, in two frames back to back
    if "window_off" in cfg:
        window = cfg.get("window", b.reg("GUARD_WINDOW"))
        off = b.write(e1 + cfg["window_off"] - WRITE_SPAN, "GUARD_WINDOW", 0)
        on = b.write(off - gen.REG_SETTLE + 1, "GUARD_WINDOW", window)
        if (off, on) != (e1 + cfg["window_off"], e1 + cfg["window_on"]):
            raise CaseError(f"the writes of GUARD_WINDOW act at e1 + {off - e1} and e1 + {on - e1}")

    # Stuck pixel, lost from its saturation on
    if stuck:
        first, last = e1 + offset, e1 + offset + length - 1
        restart = on - gen.REG_SETTLE
        if not off < first < restart:
            raise CaseError("the stuck pixel must rise while the window is off")
        if not on + window + gen.POINT_MARGIN < last < restart + 2 * window - gen.POINT_MARGIN:
            raise CaseError("the stuck pixel must fall between the first and second strobes after the restart")
        b.gone.append((pixel, first + params.TOT_SAT))
        b.errors.append(f"ERR STUCK {region[0]} {region[1]} 2")
        b.expected_stuck = (region,)
        if not b.exact:
            raise CaseError("the later hits of the stuck pixel are checked only on exact frames")

    # Guard counters and the pixel's auto-mask bits after the relock and
    # 200 crossings, when any stuck flag has been reported
    edge = max(b.lock_edge, e1 + offset + length) + 200
    for name in ("STUCK_REGIONS", "BUDGET_USED"):
        edge = b.read(edge, name, b.counter_value(name))
    edge = b.pixcfg(edge, gen.PCFG_READ, dc=region[0], row=region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", gen.pixcfg_rdata(pixel, stuck))

    # Later hits of the pixel
    later = [edge + 40 + 20 * k for k in range(3)]
    for x in later:
        b.pulse(x, *pixel, 3)
    b.final_reads(later[-1], later[-1])

    def check_later(b, flags):
        sent = {h.crossing for h in b.model.hits if (h.col, h.row) == pixel and h.fate == SENT}
        if not sent >= set(later):
            raise CaseError(f"a later hit of pixel {pixel} is not certain to be sent")

    if not stuck:
        b.after_model.append(check_later)


# Edges from the first nibble of a register write frame to its effect
WRITE_SPAN = params.NIBBLES * len(command.write_frame(0, 0)) - 1 + gen.REG_SETTLE


def restart_writes_fit(b, e1, cfg):
    """Both write frames of GUARD_WINDOW start at a slot edge and meet no
    sync slot, so they act at the offsets of the case from e1."""
    first = e1 + cfg["window_off"] - WRITE_SPAN
    slot = b.stream.slot_at(first)
    symbols = 2 * len(command.write_frame(0, 0))
    return b.stream.edge(slot) == first and all(b.stream.free(slot + k) for k in range(symbols))


def case_tot_drop(b):
    edge = start(b)
    rate = b.case.get("rate_scale", 0.1)
    for value in (1, 0, 1):
        last_hit = edge + 1500
        b.random_hits(edge, last_hit, rate)
        edge = b.set_tot_drop(last_hit + TOT_DROP_QUIET, value)
    b.random_hits(edge, edge + 1500, rate)
    edge = b.read(edge + 1500, "CTRL", b.reg("CTRL"))
    for name, value in (("LATENCY", 100), ("WINDOW", 8)):
        edge = b.write(edge, name, value)
        edge = b.read(edge, name, value)
    b.random_hits(edge, edge + 600, rate)
    b.final_reads(edge + 600, edge + 600)


# -----------------------------------------------------------------------------
# Fine time
# -----------------------------------------------------------------------------
FT_DENSE = 100   # crossings either side of an ft_en write with denser traffic


def case_ft_switch(b):
    """CTRL.ft_en set and cleared again in running traffic, denser around
    each write so that several frames fall in the band where either mode is
    allowed. Every frame must be wholly in one mode, and the decoder must
    see both changes."""
    edge = start(b)
    rate = b.case.get("rate_scale", 0.1)
    dense = b.case.get("dense_scale", 0.6)
    span = b.case.get("traffic", 2000)
    writes = []
    n = edge + span
    for value in (CTRL_FT_EN, 0):
        b.write(n, "CTRL", value)
        writes.append(b.reg_log[-1][0])
        n += span
    b.random_hits(edge, n, rate)
    for last in writes:
        b.random_hits(last - FT_DENSE, last + FT_DENSE, dense)
    b.checks.append(f"FT_SWITCHES {len(writes)}")
    edge = b.read(n + 100, "CTRL", 0)
    b.final_reads(edge, edge)


def case_ft_high(b):
    """Hits whose input was already high at the edge before: pixels held
    high through a matrix reset, whose first sample out of it is b + 5,
    and a pixel unmasked while its input is high. Both carry bin 0 whatever
    code the front end drives. Pulses that rise at b + 5 and b + 6 carry
    bin 0 and their own bin."""
    edge = start(b)
    rate = b.case.get("rate_scale", 0.05)

    # Matrix reset with inputs held high through it
    n = edge + 600
    length = b.case.get("reset_edges", 8)
    end = b.reset_matrix(n, length)
    first = end - 1 + params.BX_RESET_EDGES + 1
    held = [(1, 1), (2, 5), (6, 2), (9, 9)]
    for k, (col, row) in enumerate(held):
        b.pulse(n - 20 + k, col, row, 20 + length + 12 + 3 * k, 5 + k % 3)
    b.pulse(n + 2, 3, 12, length + 10, 6)
    b.pulse(first, 12, 3, 4, 7)
    b.pulse(first, 13, 3, 2, 3)
    b.pulse(first + 1, 14, 4, 3, 5)
    b.pulse(first + 1, 4, 14, 6, 1)
    reset_pixels = held + [(3, 12), (12, 3), (13, 3), (14, 4), (4, 14)]
    for key in reset_pixels:
        b.reserved.append((key, n - 300, first + 300))

    # Pixel masked, raised with bin 6, unmasked while high
    col, row = b.case.get("unmask_pixel", (10, 6))
    dc, region_row, pixel = col // 2, row // 2, col % 2 + 2 * (row % 2)
    at = first + 400
    at = b.pixcfg(at, gen.PCFG_WRITE, dc=dc, row=region_row, mask=1 << pixel)
    rise = at + 40
    b.pulse(rise, col, row, 200, 6)
    neighbour = (col ^ 1, row)
    b.pulse(rise, *neighbour, 3, 4)
    unmask = rise + 60
    after = b.pixcfg(unmask, gen.PCFG_WRITE, dc=dc, row=region_row, mask=0)
    last, settle, _ = b.pcfg_requests[-1]
    b.span(last, settle + 2, col, row)
    if rise + 200 - 1 < settle + 2 + params.TOT_SAT:
        raise CaseError("the unmasked pulse does not saturate after the mask lands")
    for key in ((col, row), neighbour):
        b.reserved.append((key, at - 300, after + 400))

    b.random_hits(edge, after + 1500, rate)
    edge = b.read(after + 1500, "CTRL", b.reg("CTRL"))
    b.final_reads(edge, edge)

    def check_bins(b, flags):
        hits = {(h.crossing, h.col, h.row): h for h in b.model.hits}
        for key in held + [(3, 12), (12, 3), (13, 3)]:
            hit = hits.get((first, *key))
            if hit is None or hit.ft != 0 or hit.fate != SENT:
                raise CaseError(f"pixel {key} has no certain bin-0 hit at the first sample {first}")
        for key, value in (((14, 4), 5), ((4, 14), 1)):
            if hits[(first + 1, *key)].ft != value:
                raise CaseError(f"pixel {key} does not keep its bin after the reset")
        if flags[first] != (0, 0):
            raise CaseError(f"the frame of the first sample {first} may carry flags {flags[first]}")
        unmasked = [h for h in b.model.hits if (h.col, h.row) == (col, row)]
        if len(unmasked) != 1 or unmasked[0].ft != 0 or unmasked[0].tot != params.TOT_SAT:
            raise CaseError(f"the unmasked pixel gives {unmasked}")

    b.after_model.append(check_bins)


def case_ft_off(b):
    """A build without fine time in traffic: CTRL.ft_en written 1 reads back
    0, and every frame keeps the release 1.0 format."""
    first = start(b)
    rate = b.case.get("rate_scale", 0.1)
    span = b.case.get("traffic", 2000)
    edge = b.write(first + span, "CTRL", CTRL_FT_EN)
    edge = b.read(edge, "CTRL", 0)
    edge = b.read(edge, "VERSION", VERSION_VALUE)
    b.random_hits(first, edge + span, rate)
    b.final_reads(edge + span, edge + span)


# -----------------------------------------------------------------------------
# Command slips
# -----------------------------------------------------------------------------
SLIP_KINDS = ("trig", "cal", "bcr", "ecr", "reg")
DECODER_COUNTS = {"CMD_INVALID": "invalid", "CMD_CRC": "crc", "CMD_MALFORMED": "malformed",
                  "CMD_LOCK_LOSS": "lock_loss", "CMD_UNLOCKED": "unlocked"}


def slip_interval(b, edge, before=0, after=2):
    """Sync slot of a good sync at or after edge whose interval, with
    `before` slots ahead of it and `after` intervals behind it, holds no
    command yet."""
    good = gen.sync_slot_at(b, edge)
    if any(s in b.stream.slots for s in range(good - before, good + after * params.SYNC_INTERVAL)):
        raise CaseError("the slip interval and its neighbours must hold no other command")
    return good


def slip_reads(b, edge):
    """Command counters and BCID_ERR as the decoder model gives them."""
    for name in ("CMD_LOCK_LOSS", "CMD_INVALID", "CMD_MALFORMED", "CMD_UNLOCKED", "BCID_ERR"):
        edge = b.read(edge, name, lambda b, e, name=name: b.decoder_counts[name])
    return edge


def slip_errors(b, decoder):
    """Error lines of every slip report and BCID mismatch of the decoder
    model, and its counts. The crossing counts are taken once the model
    has run."""
    keep = b.stream.edge(b.sync_end()) - b.nibble_shift
    mismatches = gen.bcid_blocks(decoder, keep)
    for _, _, (_, value, _) in mismatches:
        b.errors.append(f"ERR BCID {value >> 29 & 0x7F} {value >> 22 & 0x7F}")
    b.bcid_times = [t for t, _, _ in mismatches]
    b.decoder_counts = {name: decoder.snapshot[key] for name, key in DECODER_COUNTS.items()}
    b.decoder_counts["BCID_ERR"] = len(mismatches)
    b.notes.append(f"decoder counts {decoder.snapshot}")

    def add(b, flags):
        for slip in decoder.slips:
            acted = sum(1 << (len(SLIP_KINDS) - 1 - k) for k, kind in enumerate(SLIP_KINDS)
                        if kind in slip["kinds"])
            b.errors.append(f"ERR CMD_SLIP {b.model.count(slip['first'])} {slip['span']} "
                            f"{int(slip['loss'])} {acted:02x} {int(slip['held'])}")
    b.after_model.append(add)


def slip_symbol(b, slot):
    """Trigger symbol that the misaligned decoder also reads as a trigger.
    STREAM gives it no action."""
    pattern, trig_id = b.case.get("symbol", (3, 40))
    b.stream.slots[slot] = (command.trigger(pattern, trig_id), ("misaligned", pattern, trig_id))


def case_cmd_slip(b):
    """A lost nibble before a trigger symbol: the misaligned window acts as
    a trigger, the lock moves at the next sync slot with a CMD_SLIP block,
    and every later sync is a BCID mismatch until the next BCR."""
    edge = start(b)
    interval = params.SYNC_INTERVAL
    good = slip_interval(b, edge + 100, before=2)
    slip_symbol(b, good + interval - b.case.get("before_sync", 2))

    # BCR a few syncs after the move, traffic across all of it
    bcr = b.bcr(b.stream.edge(good + (b.case.get("bcr_syncs", 3) + 1) * interval + 4))
    last_hit = bcr + b.case.get("traffic_after", 1500)
    b.random_hits(edge, last_hit, b.case.get("rate_scale", 0.05))
    reads_from = b.final_reads(last_hit, last_hit)
    slip_reads(b, reads_from)

    # One nibble lost in the idle stretch before the symbol
    gen.slip_stream(b, good + b.case.get("drop_after", 8))

    decoder, _ = gen.run_decoder(b, reads_from)
    moves = [s for s in decoder.slips if s["edge"] > b.stream.edge(good)]
    misaligned = [a for a in decoder.acted if a[1] == "trigger" and moves
                  and b.stream.edge(good) < a[0] < moves[0]["edge"]]
    if len(misaligned) != 1 or len(moves) != 1 or len(decoder.slips) != 1 or moves[0]["loss"]:
        raise CaseError(f"expected one misaligned trigger and one move, got {misaligned} and {decoder.slips}")
    b.notes.append(f"misaligned trigger {misaligned[0]}, move {moves[0]}")

    # Later symbols come one edge early, and so does the BCR
    b.bcr_edges = [first for first, kind, _ in decoder.acted if kind == "bcr"]
    slip_errors(b, decoder)
    if not b.bcid_times:
        raise CaseError("the move gives no BCID mismatch before the BCR")


def case_cmd_slip_back(b):
    """A lost and a repeated nibble in one sync interval leave the lock in
    place. A trigger symbol between them is read at the old alignment as
    another trigger, the idle windows around it are invalid, and a BCR
    acted earlier in the interval, so the closing sync sends a held
    CMD_SLIP block."""
    edge = start(b)
    interval = params.SYNC_INTERVAL
    good = slip_interval(b, edge + 100, before=interval) + interval
    drop, symbol, repeat = (good + k for k in b.case["slots"])
    if not good < drop < symbol < repeat < good + interval:
        raise CaseError("the drop, the symbol and the repeat must lie inside the interval")
    bcr = b.bcr(b.stream.edge(good + b.case.get("bcr_slot", 3)))
    if bcr >= b.stream.edge(drop):
        raise CaseError("the BCR must act before the drop")
    slip_symbol(b, symbol)

    last_hit = b.stream.edge(good + 2 * interval) + b.case.get("traffic_after", 1500)
    b.random_hits(edge, last_hit, b.case.get("rate_scale", 0.05))
    reads_from = b.final_reads(last_hit, last_hit)
    slip_reads(b, reads_from)

    # The stream with the nibble lost and repeated
    gen.slip_stream(b, drop, repeat)

    decoder, _ = gen.run_decoder(b, reads_from)
    open_edge, close_edge = b.stream.edge(good), b.stream.edge(good + interval)
    misaligned = [a for a in decoder.acted
                  if a[1] == "trigger" and b.stream.edge(drop) < a[0] < b.stream.edge(repeat)]
    held = [s for s in decoder.slips if s["held"]]
    if decoder.count["lock_loss"] or len(decoder.slips) != 1 or len(held) != 1:
        raise CaseError(f"expected one held report and no move, got {decoder.slips}")
    if len(misaligned) != 1 or held[0]["first"] != open_edge or held[0]["edge"] != close_edge + params.NIBBLES:
        raise CaseError(f"expected one misaligned trigger in the interval, got {misaligned} and {held}")
    if held[0]["kinds"] != {"bcr", "trig"}:
        raise CaseError(f"the held report names {sorted(held[0]['kinds'])}, not the BCR and the trigger")
    b.notes.append(f"misaligned trigger {misaligned[0]}, held report {held[0]}")
    slip_errors(b, decoder)


# -----------------------------------------------------------------------------
# Counter clear after drops
# -----------------------------------------------------------------------------
# Every counter of the register map, all of which CNT_CLEAR clears
CLEARED = ("CMD_INVALID", "CMD_CRC", "CMD_MALFORMED", "CMD_LOCK_LOSS", "CMD_UNLOCKED",
           "TRIG_RECEIVED", "TRIG_ACCEPTED", "TRIG_REJ_SPACE", "TRIG_REJ_CAP", "TRIG_EVQ_OVF",
           "HITS_ACCEPTED", "DROP_FULL", "DROP_ALIAS", "DROP_PURGE", "DROP_FLUSH", "STORMS",
           "HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED", "BCID_ERR", "ERRQ_OVF", "EVENTS",
           "TRUNCATED", "TIMEOUTS", "SEU_CORR", "RDBK_DROP", "BCID_DERR", "SORT_FRAMES", "SORT_LATE",
           "SORT_DROP_AGE", "EOC_OVF", "SORT_STALLS")
SORT_AGE_DROP = 480
LATE_ENTRIES_MAX = 16


def case_cnt_clear_drops(b):
    """Every drop and sorter counter that the stimulus can make certain is
    raised, all counters are read against the model's bounds, CNT_CLEAR is
    written, and every counter must then read 0 and count a second burst
    from the clear alone."""
    edge = start(b)

    # Periphery reset with one hit on every edge from e - 4 to e + 2, which
    # DROP_FLUSH counts after the restart
    n = edge + 300
    end = b.reset_periphery(n, gen.RESET_HOLD)
    last = end - 1
    for k, x in enumerate(range(last - 4, last + 3)):
        b.pulse(x, 2 * k, 3, 1 + k % 4)
    b.restart = last - 3
    b.flushed = (last - 4, last + 3)
    edge = b.bcr(b.lock_edge)
    for name, value in b.case.get("registers", {}).items():
        edge = b.write(edge, name, int(value))

    edge = command_errors(b, edge + 40)
    lost, edge = lock_move(b, edge)
    edge = storm_crossing(b, edge + 200)
    edge = full_burst(b, edge + 300)
    edge = late_burst(b, edge + 400)

    # Counters before the clear, after everything has drained. Every hit
    # not sent is counted in them, so the testbench balances it there.
    edge = clear_block(b, edge + DRAIN_EXACT, drop_bounds)
    b.checks.append(f"BALANCE_AT {len(b.reads)}")
    b.account()
    clear = b.write(edge, "CNT_CLEAR", 1)
    edge = clear_block(b, clear, lambda b, name: 0)

    # A second burst, counted from the clear
    first = edge + 100
    stop = first + b.case.get("traffic", 1500)
    b.random_hits(first, stop, RATED_SCALE * b.case.get("rate_factor", 1.0))
    b.phase = (first, stop)
    b.final_edge = clear_block(b, stop + DRAIN_EXACT, after_clear)
    gen.slip_stream(b, lost)
    command_counts(b)
    b.after_model.append(check_after_clear)


def command_errors(b, edge):
    """An invalid symbol, a stray DATA symbol and a write frame with a bad
    CRC in a sync interval with no command that acts, so no slip report
    follows. Returns the edge after the interval."""
    good = slip_interval(b, edge, after=1)
    b.stream.slots[good + 4] = (command.IDLE ^ 1, ("invalid",))
    b.stream.slots[good + 8] = (command.data_byte(0x5A), ("stray data",))
    frame = command.write_frame(ADDRESS["STATUS_PERIOD"], 0)
    frame[-1] = command.data_byte(command.data_of(frame[-1]) ^ 1)
    for k, symbol in enumerate(frame):
        b.stream.slots[good + 12 + k] = (symbol, ("bad crc",))
    return b.stream.edge(good + params.SYNC_INTERVAL + 1)


def lock_move(b, edge):
    """The cmd_slip pattern: a trigger symbol two slots before a sync, read
    misaligned after a nibble lost earlier in the interval, and a BCR three
    syncs after the move. Returns the slot of the lost nibble and the edge
    after the BCR."""
    interval = params.SYNC_INTERVAL
    good = slip_interval(b, edge, before=2)
    slip_symbol(b, good + interval - 2)
    bcr = b.bcr(b.stream.edge(good + 4 * interval + 4))
    return good + 8, bcr + 40


def command_counts(b):
    """Decoder model counts from the periphery reset to the first counter
    reads, the move and its BCID mismatches."""
    start_counts = gen.run_decoder(b, b.per_spans[0].start)[0].snapshot
    reads = min(edge for edge, addr, _ in b.reads if addr == STREAM_ADDRESS["CMD_INVALID"])
    decoder = gen.run_decoder(b, reads)[0]
    if len(decoder.slips) != 1 or decoder.slips[0]["loss"] or decoder.slips[0]["held"]:
        raise CaseError(f"expected one move of the lock, got {decoder.slips}")
    b.bcr_edges = [first for first, kind, _ in decoder.acted if kind == "bcr"]
    slip_errors(b, decoder)
    b.decoder_delta = {key: decoder.snapshot[key] - start_counts[key] for key in decoder.snapshot}
    if not all(b.decoder_delta[key] for key in ("invalid", "crc", "malformed", "lock_loss")):
        raise CaseError(f"the command errors do not all count: {b.decoder_delta}")
    b.notes.append(f"decoder counts since the periphery reset {b.decoder_delta}, move {decoder.slips[0]}")
    b.unlocked = unlocked_range(b, b.per_spans[0])


def storm_crossing(b, edge):
    """One crossing of half the matrix, above STORM_THR, so every hit of it
    is purged. Returns the edge after its hold-off."""
    g = b.geometry
    pixels = [(col, row) for col in range(g.cols) for row in range(g.rows)
              if (col + row) % 2 and (col, row) != b.pilot_pixel()]
    if len(pixels) < b.reg("STORM_THR"):
        raise CaseError("the storm crossing does not reach STORM_THR")
    for col, row in pixels:
        b.pulse(edge, col, row, 1)
    b.fate(edge, edge, PURGE)
    b.guard_exempt.append((edge, edge))
    b.errors.append(f"ERR STORM {len(pixels)} *")
    b.storm_hits = len(pixels)
    return edge + b.reg("STORM_HOLDOFF") + 16


def full_burst(b, edge):
    """Every region takes a one-pixel group in each of four crossings and a
    fifth group one crossing later, when the DC bus can have freed an entry
    in only a few of its regions. Returns the edge of the fifth group."""
    g = b.geometry
    fifth = edge + 4
    for dc in range(g.dcs):
        for region_row in range(g.rows // 2):
            pixels = [(2 * dc + p % 2, 2 * region_row + p // 2) for p in range(4)]
            if b.pilot_pixel() in pixels:
                continue
            for k, (col, row) in enumerate(pixels):
                b.pulse(edge + k, col, row, 1)
            b.pulse(fifth, *pixels[0], 1)
    if b.reg("STORM_THR") <= g.pixels // 4:
        raise CaseError("the full burst would make storm crossings")
    b.full = (edge, fifth)
    return fifth


def late_burst(b, edge):
    """Every region of the first core column takes one saturated hit in
    each of four crossings, so its DCs hold 4 * N_CROW * 4 entries at once
    and send some more than SORT_RELEASE crossings late. Frames of later
    crossings from the other core column keep the order visible. Returns
    the edge after them."""
    g = b.geometry
    for k in range(4):
        for dc in range(4):
            for region_row in range(g.rows // 2):
                p = (k + region_row) % 4
                b.pulse(edge + k, 2 * dc + p % 2, 2 * region_row + p // 2, 15 + k)
    for dc in range(4):
        b.late_groups.append([(edge + k, dc, r) for k in range(4) for r in range(g.rows // 2)])
    for x in range(edge + 4, edge + 200):
        col, row = 8 + x % 8, (3 * x) % g.rows
        if (col, row) != b.pilot_pixel():
            b.pulse(x, col, row, 1 + x % 4)
    return edge + 200


def clear_block(b, edge, predict):
    """Reads of every counter with no hit near them. Returns the edge after
    them."""
    first = edge
    for name in CLEARED:
        edge = b.read(edge, name, predict(b, name))
    b.quiet.append((first - RESET_QUIET, edge))
    return edge


def drop_bounds(b, name):
    """Counter before the clear, exact or as the model's (low, high)."""
    if name == "CMD_UNLOCKED":
        return lambda b, edge: b.unlocked
    if name in DECODER_COUNTS:
        return lambda b, edge: b.decoder_delta[DECODER_COUNTS[name]]
    exact = {"DROP_FLUSH": lambda b, edge: b.hits_in(*b.flushed),
             "DROP_PURGE": lambda b, edge: b.storm_hits, "STORMS": 1,
             "BCID_ERR": lambda b, edge: len(b.bcid_times)}
    ranges = {"HITS_ACCEPTED": accepted_range, "DROP_FULL": full_range, "SORT_FRAMES": frames_range,
              "SORT_LATE": late_range, "SORT_STALLS": lambda b, edge: (0, len(entries_from(b, b.restart, edge)))}
    return exact.get(name) or ranges.get(name) or 0


def after_clear(b, name):
    counts = {"HITS_ACCEPTED": lambda b, edge: b.hits_in(*b.phase),
              "SORT_FRAMES": lambda b, edge: len({h.crossing for h in b.model.hits
                                                  if b.phase[0] <= h.crossing < b.phase[1]})}
    return counts.get(name, 0)


def entries_from(b, first, stop):
    return [key for key in b.model.entries() if first <= key[0] < stop]


def full_range(b, edge):
    """Full drops at the fifth group: a region drops it unless one of its
    four entries has been granted by then. The DC bus grants one entry per
    crossing, each no earlier than the edge after its ToT, so at most that
    many regions of a DC can have a free entry. Every hit the model lets
    drop is the upper bound."""
    first, fifth = b.full
    entries = b.model.entries()
    low = 0
    for dc in range(b.geometry.dcs):
        keys = [key for key in entries if key[1] == dc and first <= key[0] < fifth]
        ready = sorted(key[0] + max(min(h.length, params.TOT_SAT) for h in entries[key]) for key in keys)
        grants, grant = 0, None
        for t in ready:
            grant = t if grant is None else max(t, grant + 1)
            grants += grant <= fifth
        full = [key for key in entries if key[1] == dc and key[0] == fifth
                and sum(1 for k in keys if k[2] == key[2]) == STR_ENTRIES]
        low += max(0, len(full) - grants)
    high = sum(1 for h in b.model.hits if b.restart <= h.crossing < edge and h.fate == DROP)
    if low < 1:
        raise CaseError("no full drop is certain")
    return low, high


def accepted_range(b, edge):
    low, high = full_range(b, edge)
    total = b.hits_in(b.restart, edge)
    return total - high, total - low


def late_bounds(b, edge):
    """Late entries: the certain ones of the late groups and every entry
    whose latest arrival passes SORT_RELEASE."""
    low = sum(b.model.min_late_entries(group) for group in b.late_groups)
    _, bounds = b.model.arrival_bounds()
    high = sum(1 for key, (_, latest) in bounds.items()
               if b.restart <= key[0] < edge and latest >= key[0] + SORT_RELEASE)
    return low, high


def late_range(b, edge):
    low, high = late_bounds(b, edge)
    if low < 1:
        raise CaseError("no late frame is certain")
    return -(-low // LATE_ENTRIES_MAX), high


def frames_range(b, edge):
    """Crossings with a hit certain to be sent, up to every crossing with a
    hit that may be sent plus a late frame for every entry that may be late."""
    sure = {h.crossing for h in b.model.hits if b.restart + 6 <= h.crossing < edge and h.fate == SENT}
    maybe = {h.crossing for h in b.model.hits
             if b.restart + 6 <= h.crossing < edge and h.fate in (SENT, DROP, WIPE, MASK)}
    return len(sure), len(maybe) + late_bounds(b, edge)[1]


def check_after_clear(b, flags):
    """The clear reads need no entry near either age limit and a second
    burst sent in full."""
    _, bounds = b.model.arrival_bounds()
    oldest = max(latest - key[0] for key, (_, latest) in bounds.items())
    if oldest >= min(STR_AGE_MAX, SORT_AGE_DROP):
        raise CaseError(f"an entry may reach erc_sort {oldest} crossings after its crossing")
    if any(h.fate != SENT for h in b.model.hits if h.crossing >= b.phase[0]):
        raise CaseError("a hit after the clear may be dropped")


def unlocked_range(b, span):
    """Symbols dropped while the decoder relocks after a periphery reset,
    for each of the four alignments it may restart at. The specification
    gives alignment 0 at the decoder's first nibble, but not the edge of
    that nibble at the ports, so the read may be any of them."""
    played, _ = b.played_nibbles()
    counts = []
    for align in range(params.NIBBLES):
        decoder = command.Decoder()
        decoder.align = (span.end + align) % params.NIBBLES
        relock = [(edge, value) for edge, value in played if span.end <= edge < b.lock_edge]
        counts.append(decoder.run(relock).count["unlocked"])
    return min(counts), max(counts)


CASES = {
    "cluster_regions": case_cluster_regions,
    "bcr_period":      case_bcr_period,
    "rate":            case_rate,
    "output_lag":      case_output_lag,
    "overload":        case_overload,
    "storm":           case_storm,
    "slice":           case_slice,
    "late64":          case_late64,
    "reset_bx":        case_reset_bx,
    "reset_bx_leaf":   case_reset_bx_leaf,
    "reset_per":       case_reset_per,
    "reset_per_short": case_reset_per_short,
    "cnt_clear":       case_cnt_clear,
    "wrap":            case_wrap,
    "noisy_stuck":     case_noisy_stuck,
    "guard_off":       case_guard_off,
    "guard_restart":   case_guard_restart,
    "tot_drop":        case_tot_drop,
    "cmd_slip":        case_cmd_slip,
    "cmd_slip_back":   case_cmd_slip_back,
    "cnt_clear_drops": case_cnt_clear_drops,
    "ft_switch":       case_ft_switch,
    "ft_high":         case_ft_high,
    "ft_off":          case_ft_off,
}


# =============================================================================
# Full-chip link load
# =============================================================================
LOAD_BUDGET = 0.85
RATED_MHZ = 80.0


def chip_load(crossings=4000, seed=1, n_ccol=50, n_crow=48, ft_bits=0, rate=RATED_MHZ):
    """Payload load of the link at a hit rate in MHz/cm2 on the reference
    model, with frames only for crossings with hits and markers every 1,024
    blocks. With ft_bits set every frame carries fine time."""
    geometry = params.Geometry(n_ccol, n_crow)
    rng = np.random.default_rng(seed)
    ft_rng = stimulus.ft_rng(seed)
    pulses = stimulus.draw_clusters(rng, geometry, 0, crossings - 1, RATED_SCALE * rate / RATED_MHZ)
    waveforms = defaultdict(list)
    for n, col, row, length in pulses:
        waveforms[(col, row)].append((n, n + length - 1))
    by_crossing = defaultdict(list)
    found = pixel_hits(waveforms, {}, [])
    bins = stimulus.draw_bins(ft_rng, len(found), ft_bits)
    for hit, ft in zip(found, bins):
        by_crossing[hit.crossing].append((hit.col, hit.row, hit.tot, ft))
    encoder = fr.FrameEncoder()
    bits = 0
    hits = 0
    for crossing in sorted(by_crossing):
        item = fr.Frame(crossing, crossing % params.BCID_MOD, 0, False,
                        fr.split_groups(fr.entries_of_hits(by_crossing[crossing])), ft_bits=ft_bits)
        bits += len(encoder.encode(item))
        hits += len(by_crossing[crossing])
    marker_share = 1.0 / 1024
    load = bits / (crossings * LINK_PAYLOAD * (1 - marker_share))
    return {"rate MHz/cm2": rate, "fine-time bits": ft_bits, "crossings": crossings, "pixel hits": hits,
            "frames": len(by_crossing), "payload bits": bits, "bits per hit": bits / max(1, hits), "load": load}


def highest_rate(ft_bits, limit, crossings=4000, seed=1, step=0.5):
    """Highest rate in MHz/cm2, on a grid of step, whose full-chip load stays
    within limit, found by bisection on the same seed."""
    low, high = 0.0, 2 * RATED_MHZ
    while high - low > step:
        middle = round((low + high) / 2 / step) * step
        if middle in (low, high):
            break
        if chip_load(crossings, seed, ft_bits=ft_bits, rate=middle)["load"] <= limit:
            low = middle
        else:
            high = middle
    return low


# =============================================================================
# Command line
# =============================================================================
def generate(case, out, lanes=False, faults=False, reset_edges=gen.RESET_EDGES):
    builder = StreamBuilder(case, reset_edges)
    CASES[case.get("kind", case["name"])](builder)
    gen.refuse_unpredicted_slips(builder)
    frames, flags = builder.run_stream()
    last = builder.write_stream_files(out, frames, flags, lanes, faults)
    return builder, frames, last


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one STREAM case")
    parser.add_argument("--case")
    parser.add_argument("--out")
    parser.add_argument("--seed", type=int)
    parser.add_argument("--crossings", type=int, help="crossings of traffic, for cases that take it")
    parser.add_argument("--warmup", type=int, help="crossings of traffic ahead of them, not measured")
    parser.add_argument("--lanes", action="store_true", help="also write lanes.txt")
    parser.add_argument("--faults", action="store_true", help="also write lane files with planted faults")
    parser.add_argument("--chip-load", action="store_true", help="full-chip link load at 80 MHz/cm2")
    parser.add_argument("--ft-bits", type=int, default=0,
                        help="fine-time bits of every hit for --chip-load and --ft-rates (default 0)")
    parser.add_argument("--rate", type=float,
                        help="hit rate in MHz/cm2: of --chip-load, or the full chip's flow of a slice case")
    parser.add_argument("--ft-rates", action="store_true",
                        help="highest full-chip rates within the load budget and within the link")
    parser.add_argument("--ft-en", action="store_true", help="set CTRL.ft_en with the case's registers")
    parser.add_argument("--reset-edges", type=int, default=gen.RESET_EDGES,
                        help=f"edges of the initial reset of both domains (default {gen.RESET_EDGES})")
    args = parser.parse_args(argv)
    if args.ft_rates:
        load = chip_load(ft_bits=args.ft_bits)
        print(f"FT_BITS {args.ft_bits}: {100 * load['load']:.1f} % of the link at {RATED_MHZ:.0f} MHz/cm2 "
              f"({load['bits per hit']:.2f} bits per pixel hit)")
        for limit in (LOAD_BUDGET, 1.0):
            rate = highest_rate(args.ft_bits, limit)
            load = chip_load(ft_bits=args.ft_bits, rate=rate)
            print(f"FT_BITS {args.ft_bits}: {rate:.1f} MHz/cm2 within {100 * limit:.0f} % of the link "
                  f"({100 * load['load']:.1f} %, {load['bits per hit']:.2f} bits per pixel hit)")
        return 0
    if args.chip_load:
        result = chip_load(ft_bits=args.ft_bits, rate=args.rate or RATED_MHZ)
        for name, value in result.items():
            print(f"{name:<16}{value:.4f}" if isinstance(value, float) else f"{name:<16}{value}")
        if result["load"] > LOAD_BUDGET:
            print(f"FAIL chip load {100 * result['load']:.1f} % over {100 * LOAD_BUDGET:.0f} %")
            return 1
        print(f"PASS chip load {100 * result['load']:.1f} %")
        return 0
    if not args.case or not args.out:
        parser.error("--case and --out are needed")
    with open(args.case) as f:
        case = yaml.safe_load(f)
    if args.seed is not None:
        case["seed"] = args.seed
    if args.crossings is not None:
        case["crossings"] = args.crossings
    if args.warmup is not None:
        case["warmup"] = args.warmup
    if args.rate is not None:
        case["chip_factor"] = args.rate / RATED_MHZ
    if args.ft_en:
        registers = case.setdefault("registers", {})
        registers["CTRL"] = int(registers.get("CTRL", 0)) | CTRL_FT_EN
    try:
        builder, frames, last = generate(case, args.out, args.lanes, args.faults, args.reset_edges)
    except (CaseError, Unpredictable) as error:
        print(f"FAIL case {case.get('name')}: {error}", file=sys.stderr)
        return 1
    model = builder.model
    print(f"case {case['name']}: {len(model.hits)} pixel hits in {len(model.by_crossing)} crossings, "
          f"{len(frames)} exact frames, {len(builder.reads)} readbacks, last edge {last}, "
          f"files in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
