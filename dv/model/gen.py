#!/usr/bin/env python3
# =============================================================================
# gen.py : stimulus and expected files for one top-level case
# =============================================================================

import argparse
import os
import sys
from collections import defaultdict

import numpy as np
import yaml

import command
import event as ev
import link
import params
import stimulus
from registers import ADDRESS, CHIP_ID_VALUE, VERSION_VALUE
from trig import (DRAIN, FLAG_NAMES, RESET_LOST_SLACK, HistoryPoint, Trigger, TrigModel, Unpredictable, Wipe,
                  check_stuck, pixel_hits)

# -----------------------------------------------------------------------------
# Timing constants of the stimulus
# -----------------------------------------------------------------------------
RESET_EDGES   = 8     # initial reset of both domains, edges 0..7
RESET_HOLD    = 8     # edges a periphery reset lasts inside at least
RESET_GAP     = 2     # high edges the pin needs between periphery resets
STREAM_START  = 16    # first nibble of symbol slot 0
LOCK_SYNCS    = 3     # syncs sent before the first command
REG_SETTLE    = 8     # crossings from a frame's last nibble to its effect
POINT_MARGIN  = 8     # uncertainty of a history-lost point or flush
QUIET_MARGIN  = 16    # pulse-free edges around a reset or mask change

# Sync intervals of the kept stream that the decoder model runs past K
TAIL_INTERVALS = 4

# Crossings a hit may take to reach the chip counters, and the edges before
# the end e of a periphery reset whose hits are counted after it
COUNT_SETTLE  = 32
RESET_COUNTED = 3

# Edges before the end e of a periphery reset whose freed hits are
# counted in DROP_FLUSH after it
RESET_FLUSHED = 4

# Crossings from a leading edge to its status word at the column foot, and
# the hold of a double column after the guard takes one of its regions
STATUS_LAT    = 6
CLR_HOLD      = STATUS_LAT + 4

PCFG_WRITE    = 0
PCFG_READ     = 1

# Error block kinds and flag kinds
ERR_HOT       = 1
ERR_STUCK     = 2
ERR_BUDGET    = 3
ERR_EVQ_OVF   = 5
ERR_STORM     = 6
ERR_BCID      = 4
ERR_ERRQ_OVF  = 7
ERR_CMD_SLIP  = 8
FLAG_HOT      = 1
FLAG_STUCK    = 2


# Command slips are reported once the event format carries their flag
CMD_SLIP_REPORTS = "cmd_slip" in FLAG_NAMES


class CaseError(Exception):
    pass


RESET_REGS = {"LATENCY": 500, "WINDOW": 1, "SPACING": 1}
GUARD_RESET = {"RATE_THR": 128, "GUARD_WINDOW": 4096, "AUTOMASK_BUDGET": 32}

WIDTH = {"CTRL": 1, "LATENCY": 9, "WINDOW": 4, "SPACING": 8, "HIT_LIMIT": 16, "COL_LIMIT": 14,
         "EVB_TIMEOUT": 16, "STORM_THR": 16, "STORM_HOLDOFF": 8, "RATE_THR": 8, "GUARD_WINDOW": 16,
         "AUTOMASK_BUDGET": 8, "FLUSH_TIMEOUT": 8, "CTRL_CAP": 4, "ALIGN_PERIOD": 16,
         "STATUS_PERIOD": 16}
LEGAL = {"LATENCY": (24, 511), "WINDOW": (1, 8), "CTRL_CAP": (1, 15)}


def stored_value(name, value, ft_bits=params.FT_MAX):
    """Value a global register holds after a write. CTRL keeps ft_en only in
    a build with fine time."""
    if name == "CTRL":
        return value & (3 if ft_bits else 1)
    if name not in WIDTH:
        return value
    low, high = LEGAL.get(name, (0, (1 << WIDTH[name]) - 1))
    return min(max(value, low), high)


def held_length(n, length):
    """Edges from n to the end e of a periphery reset whose pin is low from
    edge n for length edges. A shorter reset is held to edge n + 7. The
    power-up reset at edge 0 is taken to end at its last low edge, because
    the hold flops wake up in no known state and may release it there."""
    if n == 0:
        return length
    return max(length, RESET_HOLD)


class Builder:
    def __init__(self, case, reset_edges=RESET_EDGES):
        self.case = case
        self.reset_edges = reset_edges
        geometry = case.get("geometry", {})
        self.geometry = params.Geometry(geometry.get("n_ccol", 2), geometry.get("n_crow", 2),
                                        geometry.get("tag_bits", 6), geometry.get("ft_bits", params.FT_MAX))
        self.ft_bits = self.geometry.ft_bits
        self.rng = np.random.default_rng(case.get("seed", 1))
        self.ft_rng = stimulus.ft_rng(case.get("seed", 1))
        self.chosen_bins = {}
        self.bins = None
        self.regs = {"LATENCY": 500}
        self.stream = command.CommandStream(STREAM_START)
        self.lock_edge = self._lock_after(0)
        self.pulses = []
        self.resets = [(0, "per", reset_edges), (0, "bx", reset_edges)]
        self.reads = []
        self.triggers = []
        self.wipes = []
        self.history = [HistoryPoint(0, reset_edges, reset_edges + params.BX_RESET_EDGES + POINT_MARGIN)]
        self.ignored = [(0, reset_edges - 1 + params.BX_RESET_EDGES)]
        self.quiet = [(0, self.lock_edge)]
        self.masked = {}
        self.mask_state = {}
        self.inj_state = {}
        self.injections = []
        self.bcr_edges = []
        self.ecr_edges = []
        self.reg_log = [(0, reset_edges + params.RESET_SYNC_EDGES, "LATENCY", 500)]
        self.latency_changes = []
        self.trig_id = 0
        self.notes = []
        self.pixel_quiet = []
        self.access = []
        self.per_resets = []
        self.region_cfg = {}
        self.pixcfg_word = 0
        self.pcfg_requests = []
        self.reserved = []
        self.held = []
        self.mask_sets = []
        self.blocks = []
        self.relations = []
        self.expected_hot = ()
        self.expected_stuck = ()
        self.guard_window = None
        self.recovery = None
        self.loss_everywhere = ()
        self.drain = case.get("drain", DRAIN)
        self.nibble_override = None
        self.nibble_shift = 0
        self.decoder_counts = {}
        self.decoder_run = False
        self.after_run = []
        self.floating = []

    # -------------------------------------------------------------------------
    # Command stream
    # -------------------------------------------------------------------------
    def _lock_after(self, edge, syncs=LOCK_SYNCS):
        """First edge at which a command can act, `syncs` syncs after edge."""
        slot = self.stream.slot_at(edge)
        while not self.stream.is_sync_slot(slot):
            slot += 1
        slot += (syncs - 1) * params.SYNC_INTERVAL + 1
        return self.stream.edge(slot)

    def relock_after(self, end):
        """First edge at which a command can act after a periphery reset
        ending at end. A case with relock_syncs 2 takes the earliest one that
        the command document allows, the slot after the confirming sync."""
        return self._lock_after(end + params.RESET_SYNC_EDGES, self.case.get("relock_syncs", LOCK_SYNCS))

    def _check_locked(self, edge):
        if edge < self.lock_edge:
            raise CaseError(f"command at edge {edge} before the decoder can be locked ({self.lock_edge})")

    def frame(self, edge, symbols, what):
        self._check_locked(edge)
        slots = self.stream.place(edge, symbols, what)
        return self.stream.edge(slots[0]), self.stream.edge(slots[-1], 3)

    def write(self, edge, name, value):
        """Write of the value as given. The chip stores its legal value."""
        sent = value & 0xFFFFFFFF
        value = stored_value(name, value, self.ft_bits)
        first, last = self.frame(edge, command.write_frame(ADDRESS[name], sent), ("write", name, value))
        act = last + REG_SETTLE
        self.reg_log.append((last, act, name, value))
        if name in ("LATENCY", "WINDOW"):
            self.wipes.append(Wipe(last, act + POINT_MARGIN, "flush_wait"))
            self.history.append(HistoryPoint(first, last, act + POINT_MARGIN, flush=True))
        if name == "LATENCY":
            self.latency_changes.append((act, value))
        self.regs[name] = value
        return act

    def read(self, edge, name, value):
        """Read that must return value (an int, or a function of the model run)."""
        first, last = self.frame(edge, command.read_frame(ADDRESS[name]), ("read", name))
        self.reads.append((last, ADDRESS[name], value))
        return last + REG_SETTLE

    def single(self, edge, symbol, what):
        first, _ = self.frame(edge, [symbol], what)
        return first

    def bcr(self, edge):
        first = self.single(edge, command.BCR, ("bcr",))
        self.bcr_edges.append(first)
        return first

    def ecr(self, edge):
        first = self.single(edge, command.ECR, ("ecr",))
        self.ecr_edges.append(first)
        return first

    def reg_at(self, name, edge):
        value = None
        for last, act, reg, new in sorted(self.reg_log, key=lambda entry: entry[1]):
            if reg not in (name, "*"):
                continue
            if act <= edge:
                value = new
            elif last <= edge:
                raise CaseError(f"{name} is changing at edge {edge}")
        if value is None:
            raise CaseError(f"{name} has not been written before edge {edge}")
        return value

    def trigger(self, crossing, required=True):
        """Trigger one crossing. Returns the Trigger, or None if its slot is taken."""
        latency = self.reg_at("LATENCY", crossing + self.regs["LATENCY"] - params.DEC_PIPE)
        arrival = crossing + latency - params.DEC_PIPE
        self._check_locked(arrival)
        placed = self.stream.place_trigger(crossing, latency, self.trig_id)
        if placed is None:
            if required:
                raise CaseError(f"no trigger slot free for crossing {crossing}")
            return None
        slot, bit = placed
        _, what = self.stream.slots[slot]
        trig_id = what[2]
        if trig_id == self.trig_id:
            self.trig_id = (self.trig_id + 1) % 64
        trigger = Trigger(arrival=arrival, crossing=crossing, trig_id=trig_id, bit=bit,
                          window=self.reg_at("WINDOW", arrival), spacing=self.reg_at("SPACING", arrival))
        self.triggers.append(trigger)
        return trigger

    def trigger_slot_free(self, crossing):
        edge = crossing + self.regs["LATENCY"] - params.DEC_PIPE
        slot = (edge - STREAM_START) // params.NIBBLES
        if self.stream.is_sync_slot(slot):
            return False
        return slot not in self.stream.slots or self.stream.slots[slot][1][0] == "trigger"

    def free_crossing(self, crossing):
        """First crossing at or after this one whose trigger can be sent."""
        while not self.trigger_slot_free(crossing):
            crossing += 1
        return crossing

    def cal_triggered(self, edge):
        """Calibration whose injected crossing can be triggered, and its trigger."""
        for delay in range(16):
            first = self.stream.edge(self.stream.slot_at(edge))
            crossing = first + 3 + delay + 4
            if self.stream.free(self.stream.slot_at(edge)) and self.trigger_slot_free(crossing):
                strobe = self.cal(edge, delay)
                if strobe + 1 != crossing:
                    raise CaseError("calibration slot moved")
                self.trigger(crossing)
                return strobe
        raise CaseError(f"no calibration delay near edge {edge} can be triggered")

    def cal(self, edge, delay=0):
        """Calibration symbol. Returns the edge at which o_cal is sampled high."""
        first = self.single(edge, command.cal(delay), ("cal", delay))
        strobe = first + 3 + delay + 3
        self.injections.append(strobe)
        return strobe

    # -------------------------------------------------------------------------
    # Pixels
    # -------------------------------------------------------------------------
    def pulse(self, n, col, row, length, bin=None):
        """Pulse of one pixel. A bin given here replaces the drawn one."""
        if not (0 <= col < self.geometry.cols and 0 <= row < self.geometry.rows and length >= 1):
            raise CaseError(f"bad pulse {n} {col} {row} {length}")
        self.pulses.append((n, col, row, length))
        if bin is not None:
            if not 0 <= bin < 1 << self.ft_bits:
                raise CaseError(f"bin {bin} of the pulse at {n} does not fit FT_BITS {self.ft_bits}")
            self.chosen_bins[(n, col, row, length)] = bin

    def floating_pulse(self, n, col, row, length, bin, lo, hi):
        """Pulse left out of the model, whose one hit falls at some crossing
        in lo..hi that the stimulus does not fix. The case triggers every
        crossing of lo..hi, and the hit must show in exactly one event."""
        self.pulse(n, col, row, length, bin)
        self.floating.append(((n, col, row, length), lo, hi))

    def pulse_bins(self):
        """Bin of every pulse in stimulus order, drawn once for the case."""
        if self.bins is None:
            ordered = sorted(self.pulses)
            drawn = stimulus.draw_bins(self.ft_rng, len(ordered), self.ft_bits)
            self.bins = [(pulse, self.chosen_bins.get(pulse, bin)) for pulse, bin in zip(ordered, drawn)]
        return self.bins

    def leading_bins(self, injections):
        """{(col, row): {edge: bin}} of every pulse start. Where a pulse of
        the stimulus and an injection start at one edge, the stimulus bin
        is the one driven, and of two stimulus pulses the first record's."""
        starts = defaultdict(dict)
        for n, col, row, _ in injections:
            starts[(col, row)][n] = stimulus.injection_bin(col, row, self.ft_bits)
        stim = defaultdict(dict)
        for (n, col, row, _), bin in self.pulse_bins():
            stim[(col, row)].setdefault(n, bin)
        for pixel, bins in stim.items():
            starts[pixel].update(bins)
        return starts

    def random_hits(self, first, last, scale):
        longest = params.TOT_SAT + 6
        quiet = [(lo - longest, hi) for lo, hi in self.quiet]
        busy = {}
        for key, lo, hi in self.pixel_quiet + self.reserved:
            busy.setdefault(key, []).append((lo, hi))
        for n, col, row, length in stimulus.draw_clusters(self.rng, self.geometry, first, last, scale, quiet):
            if any(n <= hi and n + length - 1 >= lo for lo, hi in busy.get((col, row), ())):
                continue
            self.pulses.append((n, col, row, length))

    def set_mask(self, lo, hi, col, row, masked, margin=QUIET_MARGIN):
        """Mask change of one pixel that takes effect at some edge in lo..hi."""
        key = (col, row)
        state = self.mask_state.get(key)
        if masked and state is None:
            self.mask_state[key] = (lo, hi)
        elif not masked and state is not None:
            self.masked.setdefault(key, []).append((state[0], lo))
            del self.mask_state[key]
        quiet = self.quiet_pixel(key, lo, hi, margin)
        if masked:
            self.mask_sets.append(quiet)

    def quiet_pixel(self, key, lo, hi, margin=QUIET_MARGIN):
        quiet = (key, lo - margin, hi + margin)
        self.pixel_quiet.append(quiet)
        return quiet

    def held_pulse(self, n, col, row, length):
        """Pulse allowed to run through a mask set of its pixel. It must
        saturate before the quiet interval and stay high past it, so its ToT
        is 15 wherever in the interval the mask lands."""
        self.pulse(n, col, row, length)
        self.held.append((n, col, row, length))

    def set_injection(self, lo, hi, col, row, enabled):
        self.inj_state.setdefault((col, row), []).append((lo, hi, enabled))

    def pixcfg(self, edge, op, dc=0, row=0, mask=0, inj=0, dc_all=False, row_all=False):
        """PIXCFG request. A write reaches the regions at some edge in
        last..settle. A matrix reset holds a request sent while its pin is
        low, the column registers take it at the first edge out of reset and
        the regions apply it at the edge after, exactly."""
        word = (op << 26 | int(dc_all) << 25 | dc << 17 | int(row_all) << 16 | row << 8
                | mask << 4 | inj)
        first, last = self.frame(edge, command.write_frame(ADDRESS["PIXCFG"], word), ("pixcfg", word))
        self.pixcfg_word = word
        settle = last + REG_SETTLE + QUIET_MARGIN
        margin = QUIET_MARGIN
        release = self.matrix_hold(last, settle)
        self.pcfg_requests.append((last, settle, release))
        if release is not None:
            last = settle = release + 1
            margin = 0
        if op == PCFG_WRITE:
            dcs = range(self.geometry.dcs) if dc_all else [dc]
            rows = range(self.geometry.rows // 2) if row_all else [row]
            for d in dcs:
                for r in rows:
                    old_mask, old_inj = self.region_cfg.get((d, r), (0, 0))
                    for p in range(4):
                        col, pixel_row = 2 * d + p % 2, 2 * r + p // 2
                        if (old_mask ^ mask) >> p & 1:
                            self.set_mask(last, settle, col, pixel_row, bool(mask >> p & 1), margin)
                        if (old_inj ^ inj) >> p & 1:
                            self.set_injection(last, settle, col, pixel_row, bool(inj >> p & 1))
                    self.region_cfg[(d, r)] = (mask, inj)
        return settle + QUIET_MARGIN + 1

    def matrix_hold(self, last, settle):
        """First edge out of a matrix reset that holds a pixel configuration
        request whose frame ends at last, or None if no reset meets it. The
        request must reach erc_cfg while the pin is still low and a slot
        after the reset starts. A later request would replace it."""
        for n, domain, length in self.resets:
            if domain != "bx" or n == 0:
                continue
            release = n + length + params.BX_RESET_EDGES
            if settle < n - QUIET_MARGIN or last > release + QUIET_MARGIN:
                continue
            if not (n + params.NIBBLES <= last and last + REG_SETTLE < n + length):
                raise CaseError(f"pixel configuration request ending at {last} meets the matrix reset at {n}")
            if any(held == release for _, _, held in self.pcfg_requests):
                raise CaseError(f"second pixel configuration request held by the matrix reset at {n}")
            return release
        return None

    # -------------------------------------------------------------------------
    # Resets
    # -------------------------------------------------------------------------
    def reset_bx(self, n, length, exact=False):
        """Matrix reset at edges n .. n + length - 1. The matrix leaves reset
        after edge b + 4, b = n + length - 1. An exact reset lets pulses
        start right after b + 4, where a case checks the release itself. The
        flush at the release then frees the entries of edge b + 5, and the
        history-lost point is b + 6."""
        end = n + length
        release = end + params.BX_RESET_EDGES
        self.clear_pixel_config(n, release)
        self.resets.append((n, "bx", length))
        self.ignored.append((n, release - 1))
        if exact:
            self.wipes.append(Wipe(n, release, "reset_bx_exact"))
            self.history.append(HistoryPoint(n, release + 1, release + 1))
            self.quiet.append((n - QUIET_MARGIN, release - 1))
        else:
            self.wipes.append(Wipe(n, release + POINT_MARGIN, "reset_bx"))
            self.history.append(HistoryPoint(n, end, release + POINT_MARGIN))
            self.quiet.append((n - QUIET_MARGIN, release + QUIET_MARGIN))
        return end

    def clear_pixel_config(self, n, release):
        """Masks and injection enables return to 0 in a matrix reset from
        edge n. A request sent before it must have landed by then."""
        if any(settle >= n - QUIET_MARGIN and last <= release + QUIET_MARGIN
               for last, settle, _ in self.pcfg_requests):
            raise CaseError(f"matrix reset at {n} meets a pixel configuration request sent before it")
        for key in list(self.mask_state):
            self.set_mask(n, release, key[0], key[1], False)
        for (d, r), (_, inj) in self.region_cfg.items():
            for p in range(4):
                if inj >> p & 1:
                    self.set_injection(n, release, 2 * d + p % 2, 2 * r + p // 2, False)
        self.region_cfg = {}

    def reset_per(self, n, length):
        """Periphery reset at edges n .. n + length - 1. Every entry of a hit
        sampled before the history-lost point is freed, and hits from it on
        are recorded."""
        self.check_not_held(n)
        end = n + held_length(n, length)
        first = self.first_recorded(end)
        self.resets.append((n, "per", length))
        self.wipes.append(Wipe(n, first - 1, "reset_per"))
        self.history.append(HistoryPoint(n, first, first))
        self.lock_edge = self.relock_after(end)
        self.reg_log.append((n, end + params.RESET_SYNC_EDGES, "*", None))
        for name, value in RESET_REGS.items():
            self.reg_log.append((n, end + params.RESET_SYNC_EDGES, name, value))
        self.latency_changes.append((n, RESET_REGS["LATENCY"]))
        for name in list(self.regs):
            self.regs[name] = None
        self.regs.update(RESET_REGS)
        self.per_resets.append((n, end))
        return end

    def check_not_held(self, n):
        held = [start for start, domain, length in self.resets
                if domain == "per" and start < n < start + held_length(start, length)]
        if held:
            raise CaseError(f"periphery reset at {n} starts while the one at {held[0]} is held")
        close = [start for start, domain, length in self.resets
                 if domain == "per" and start < n < start + length + RESET_GAP]
        if close:
            raise CaseError(f"periphery reset at {n} follows the one at {close[0]} "
                            f"after fewer than {RESET_GAP} high edges")

    @staticmethod
    def first_recorded(end):
        """First edge whose hits survive a periphery reset that ends at end.
        The count restarts at edge end + 2 (e + 3), which takes the flush,
        and the history-lost point lies two crossings later."""
        return end + params.RESET_SYNC_EDGES + 1 + params.EDGE_PIPE

    def epochs(self):
        """(first edge, offset) of the crossing count after every periphery
        reset, C(n) = n + offset."""
        spans = sorted(self.resets)
        per = [(n, n + held_length(n, length) - 1) for n, domain, length in spans if domain == "per"]
        bx = [(n, n + length - 1) for n, domain, length in spans if domain == "bx"]
        epochs = []
        for start, last in per:
            both = [b for n, b in bx if n <= last + 2 and b + params.BX_RESET_EDGES - 1 >= start]
            if both:
                # The matrix timestamp restarts at 0 after edge b + 4, and
                # the count takes it over unless the matrix pin was still low
                # at the periphery's last edge
                bx_last = max(both)
                first = 1
                if bx_last < last:
                    first = (last + 2 - bx_last - params.BX_RESET_EDGES) % 512 + 1
                epochs.append((last + 3, first - (last + 3)))
                continue
            if not epochs:
                raise CaseError("the first periphery reset must come with a matrix reset")
            before = (last + 3 + epochs[-1][1]) % params.BX_MOD
            after = (before - 1) % 512 + 1
            epochs.append((last + 3, after - (last + 3)))
        return epochs

    # -------------------------------------------------------------------------
    # Rate guard
    # -------------------------------------------------------------------------
    def guard_on(self, edge, window):
        """Write GUARD_WINDOW from 0 to window. The write ends a guard window
        at some edge from its last nibble to its effect, and the next one
        ends window crossings later. Keeps the edges between which a
        decision certainly counts in the window it opens."""
        if self.regs.get("GUARD_WINDOW") != 0 or not window:
            raise CaseError("a guard window is opened by a write from GUARD_WINDOW 0 to a value above 0")
        act = self.write(edge, "GUARD_WINDOW", window)
        self.guard_window = (act + POINT_MARGIN, act - REG_SETTLE + window - POINT_MARGIN)
        return act

    def guard_off_spans(self, names=("GUARD_WINDOW", "RATE_THR")):
        """Edges at which GUARD_WINDOW or RATE_THR is certainly 0, so the
        guard flags nothing. A write of 0 holds from its effect to the
        last nibble of the next write of that register, or to the start of
        a periphery reset, which restores the reset value."""
        spans = []
        for name in names:
            since = None
            for last, act, reg, value in sorted(self.reg_log, key=lambda entry: entry[0]):
                if reg not in (name, "*"):
                    continue
                if since is not None:
                    spans.append((since, last))
                    since = None
                if reg == name and value == 0:
                    since = act
            if since is not None:
                spans.append((since, 1 << 40))
        return spans

    def stuck_off_spans(self):
        """Edges between which no pair of window strobes can flag a stuck
        pixel: GUARD_WINDOW 0, and every periphery reset from the edge by
        which the guard is certainly held in it. The first strobe after
        either is a restart."""
        spans = self.guard_off_spans(("GUARD_WINDOW",))
        for n, end in self.per_resets:
            spans.append((n + POINT_MARGIN, end))
        return spans

    def stuck_window(self):
        """Shortest GUARD_WINDOW above 0 in force, the reset value included."""
        return min([4096] + [v for _, _, name, v in self.reg_log if name == "GUARD_WINDOW" and v])

    def guard_off_crossings(self):
        """Crossings whose decisions certainly fall where the guard is off,
        the decision of crossing c lying within POINT_MARGIN of c + LATENCY
        for any LATENCY that may be in effect in the span."""
        crossings = []
        for lo, hi in self.guard_off_spans():
            latencies = set()
            current = None
            for last, act, name, value in sorted(self.reg_log, key=lambda entry: entry[1]):
                if name != "LATENCY":
                    continue
                if act <= lo:
                    current = value
                elif last <= hi:
                    latencies.add(value)
            latencies.add(current)
            crossings.append((lo - min(latencies) + POINT_MARGIN, hi - max(latencies) - POINT_MARGIN))
        return crossings

    # -------------------------------------------------------------------------
    # Model
    # -------------------------------------------------------------------------
    def injection_pulses(self):
        pulses = []
        for strobe in self.injections:
            for (col, row), changes in self.inj_state.items():
                enabled = False
                for lo, hi, state in changes:
                    if lo <= strobe <= hi:
                        raise CaseError(f"injection of {col},{row} changes at the strobe {strobe}")
                    if hi < strobe:
                        enabled = state
                if enabled:
                    pulses.append((strobe + 1, col, row, params.INJ_EDGES))
        return pulses

    def run_model(self):
        left_out = {pulse for pulse, _, _ in self.floating}
        for key, lo, hi in self.pixel_quiet:
            for n, col, row, length in [p for p in self.pulses if p not in left_out] + self.injection_pulses():
                if (col, row) == key and n <= hi and n + length - 1 >= lo:
                    if ((n, col, row, length) in self.held and (key, lo, hi) in self.mask_sets
                            and n + params.TOT_SAT <= lo and n + length - 1 > hi):
                        continue
                    raise CaseError(f"pulse of {col},{row} at {n} meets its mask change at {lo}..{hi}")
        for lo, hi in self.quiet:
            for n, col, row, length in self.pulses:
                if n <= hi and n + length - 1 >= lo and (n, col, row) not in self.access:
                    raise CaseError(f"pulse of {col},{row} at {n} meets a quiet interval {lo}..{hi}")

        waveforms = {}
        injections = self.injection_pulses()
        left_out = {pulse for pulse, _, _ in self.floating}
        for n, col, row, length in [p for p in self.pulses if p not in left_out] + injections:
            waveforms.setdefault((col, row), []).append((n, n + length - 1))
        masked = {key: list(v) for key, v in self.masked.items()}
        for key, (lo, hi) in self.mask_state.items():
            masked.setdefault(key, []).append((lo, 1 << 40))

        model = TrigModel(self.geometry, self.final_regs(), self.drain)
        model.hits = pixel_hits(waveforms, masked, self.ignored, self.leading_bins(injections))
        model.triggers = self.triggers
        model.wipes = self.wipes
        model.history = self.history
        model.bcr_edges = self.bcr_edges
        model.ecr_edges = self.ecr_edges
        model.latency_changes = self.latency_changes
        model.periphery_resets = self.per_resets
        model.epochs = self.epochs()
        model.reset_loss = self.case.get("reset_loss", False)
        self.model = model
        events = model.run()

        self.pairs = list(zip(sorted(self.triggers, key=lambda t: t.arrival), events))
        kept = {t.crossing + f for t, e in self.pairs if e.accepted for f in range(t.window)}
        model.check_occupancy(kept)
        model.check_guard(self.expected_hot, self.guard_off_crossings())
        check_stuck(self.pulses + injections, self.geometry, self.stuck_window(), self.expected_stuck,
                    self.stuck_off_spans())
        for region in self.expected_hot:
            if any(self.geometry.region(h.col, h.row) == region for c in model.risk
                   for h in model.by_crossing[c]):
                raise CaseError(f"hot region {region} may overflow, so its count is not known")
        self.mark_losses(events)
        self.fine_time_modes()
        self.storm_blocks()
        for step in self.after_run:
            step(self)
        if self.recovery is not None:
            recovered = [e for t, e in self.pairs if self.recovery <= t.crossing <= self.recovery + 8]
            if not recovered or any(e.loss or e.flags["storm"] or e.flags["hits_lost"] for e in recovered):
                raise CaseError(f"events after the recovery bound {self.recovery} are not all exact")
            self.notes.append(f"{len(recovered)} exact events from the recovery bound {self.recovery}")
        if self.varied and (model.storm or any(e.flags["trunc"] or e.flags["col_ovf"] for e in events)):
            raise CaseError(f"{', '.join(self.varied)} changes during the case and acts")
        lost = [trig for trig, event in self.pairs if event.queue == "lost"]
        for lo, hi in self.per_resets:
            for trig in self.triggers:
                leaves = (trig.crossing + trig.window - 1 + self.reg_at("LATENCY", trig.arrival)
                          + self.drain)
                if leaves >= lo and trig.arrival <= hi and trig not in lost:
                    raise CaseError(f"trigger at {trig.arrival} may be in flight at a periphery reset")
        return events

    def mark_losses(self, events):
        """Events whose window holds a crossing at risk of region overflow are
        compared in conservation mode, and so is every accepted event of a
        case whose timeouts depend on readout timing."""
        for trig, event in self.pairs:
            if not event.accepted or event.queue == "lost":
                continue
            window = range(trig.crossing, trig.crossing + trig.window)
            overflow = any(c in self.model.risk for c in window)
            certain = any(c in self.model.certain_drop and self.model.flag_collected(
                c, c + self.reg_at("LATENCY", trig.arrival)) for c in window)
            event.flags["hits_lost"] = event.flags["hits_lost"] or certain
            lost = "hits_lost!" if certain else "hits_lost"
            event.loss = tuple(event.loss) + (lost,) * overflow + self.loss_everywhere
            if not overflow:
                continue
            if event.flags["storm"]:
                event.drain = event.dropped
                event.dropped = "*"
            elif event.flags["col_ovf"] or event.flags["trunc"]:
                raise CaseError(f"limits act on event {event.label} whose hits may be lost")

    def ft_en_changes(self):
        """(first, settled, ft_en) of every CTRL write and periphery reset,
        the new value in effect from some edge in first..settled."""
        changes = []
        for last, act, name, value in sorted(self.reg_log, key=lambda entry: entry[1]):
            if name == "CTRL":
                changes.append((last, act, bool(value & 2)))
            elif name == "*":
                changes.append((last, act, False))
        return changes

    def fine_time_modes(self):
        """Fine-time mode of every event. erc_enc takes ft_en at the start
        item, which comes after the trigger's arrival and before the event
        leaves, at the latest drain crossings after its last decision. An
        event whose span meets a change may take either value, and its
        expected lines carry fine time, with the other mode allowed."""
        changes = self.ft_en_changes()
        for trig, event in self.pairs:
            if not self.ft_bits:
                continue
            lo = trig.arrival
            hi = max(lo, trig.crossing + trig.window - 1 + self.model._latency_at(lo)) + self.drain
            before = False
            for first, settled, value in changes:
                if settled <= lo:
                    before = value
            moving = [value for first, settled, value in changes if settled > lo and first <= hi]
            values = [before] + moving
            flips = sum(a != b for a, b in zip(values, values[1:]))
            if flips > 1:
                raise CaseError(f"ft_en changes twice while event {event.label} at {lo} may start")
            event.ft_bits = self.ft_bits if values[-1] else 0
            if flips:
                event.ft_other = self.ft_bits - event.ft_bits

    def storm_blocks(self):
        for crossing, total in self.model.storm_starts:
            self.blocks.append(("ERR", ERR_STORM << 52 | min(total, 0xFFFF) << 20,
                                0xF << 52 | 0xFFFF << 20))

    def at_risk(self):
        return bool(self.model.risk)

    def final_regs(self):
        """Guard settings for the bounds, the tightest of reset and written
        values. A GUARD_WINDOW of 0 turns the guard off, and the hits it
        leaves uncounted are taken out in check_guard."""
        values = {"STORM_THR": [2048], "RATE_THR": [128], "GUARD_WINDOW": [4096]}
        for _, _, name, value in self.reg_log:
            if name in values and value is not None:
                values[name].append(value)
        # The longest window in effect. A periphery reset restores 4096.
        windows = [v for v in values["GUARD_WINDOW"][1:] if v]
        if not windows or self.per_resets:
            windows.append(4096)

        # A threshold of 0 turns its check off
        def tightest(name):
            active = [v for v in values[name] if v]
            return min(active) if active else 1 << 30

        # Settings the model predicts from must not change during the case
        # A case that changes one of them gets the tightest value, and must
        # then not reach it (checked after the run).
        settings = {}
        self.varied = []
        for name, default in (("STORM_THR", 2048), ("STORM_HOLDOFF", 16), ("HIT_LIMIT", 0xFFFF),
                              ("COL_LIMIT", 0x3FFF)):
            written = {v for _, _, n, v in self.reg_log if n == name and v is not None}
            if len(written) > 1:
                self.varied.append(name)
            active = [v for v in written if v or name != "STORM_THR"]
            settings[name] = min(active) if active else default
        return dict(settings, **{
            "LATENCY":      max([500] + [v for _, _, n, v in self.reg_log if n == "LATENCY" and v]),
            "RATE_THR":     tightest("RATE_THR"),
            "GUARD_WINDOW": max(windows),
        })

    # -------------------------------------------------------------------------
    # Files
    # -------------------------------------------------------------------------
    def sync_end(self):
        """First sync slot after every placed command."""
        slot = self.stream.last_slot() + 1
        return ((slot + params.SYNC_INTERVAL) // params.SYNC_INTERVAL) * params.SYNC_INTERVAL

    def played_stream(self):
        """Nibbles up to a sync slot and the edge of K, from which the player
        sends SYNC and IDLE to the end of the run. A stream that stopped
        there would make the decoder declare a loss of its own. A played
        stream that lost n nibbles net (nibble_shift) reaches that sync slot
        n edges early."""
        keep = self.stream.edge(self.sync_end()) - self.nibble_shift
        nibbles = self.nibble_override or self.stream.nibble_stream(self.sync_end())
        return [(edge, nibble) for edge, nibble in nibbles if edge < keep], keep

    def command_records(self):
        nibbles, keep = self.played_stream()
        return [(edge, 2, f"C {edge} {nibble:x}") for edge, nibble in nibbles] + [(keep, 2, f"K {keep}")]

    def played_nibbles(self, intervals=TAIL_INTERVALS):
        """Every nibble the player sends from the reset release, with the
        kept stream for some sync intervals past K, for the decoder model."""
        played, keep = self.played_stream()
        lead = [(e, 0) for e in range(self.reset_edges + params.RESET_SYNC_EDGES, played[0][0])]
        tail = []
        for k in range(intervals * params.SYNC_INTERVAL):
            symbol = command.SYNC if k % params.SYNC_INTERVAL == 0 else command.IDLE
            tail += [(keep + params.NIBBLES * k + j, v) for j, v in enumerate(command.nibbles(symbol))]
        return lead + played + tail, keep

    def write_files(self, out, events, tot_drop=False):
        os.makedirs(out, exist_ok=True)
        records = []
        for n, domain, length in self.resets:
            records.append((n, 0, f"R {n} {domain} {length}"))
        for (n, col, row, length), bin in self.pulse_bins():
            field = f" {bin}" if self.ft_bits else ""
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

        with open(os.path.join(out, "events.txt"), "w") as f:
            for event in events:
                if event.queue == "lost":
                    continue
                if event.queue == "maybe":
                    f.write("OPTIONAL\n")
                if event.loss:
                    f.write(f"LOSS {event.crossing} {' '.join(event.loss)}\n")
                if event.drain is not None:
                    f.write(f"DRAIN {event.drain}\n")
                for group, col, row, tot, ft in event.may_hits:
                    f.write(f"MAYHIT {group} {col} {row} {'-' if tot_drop else tot} {ft}\n")
                ft_bits = event.ft_bits
                if event.ft_other is not None:
                    f.write(f"EITHER {int(bool(event.ft_bits))}\n")
                    ft_bits = max(event.ft_bits, event.ft_other)
                for line in ev.text(event, tot_drop, ft_bits):
                    f.write(line + "\n")

        blocks = list(self.blocks)
        with open(os.path.join(out, "blocks.txt"), "w") as f:
            for kind, value, care in blocks:
                value = value(self) if callable(value) else value
                f.write(f"{kind} {value:014x} {care:014x}\n")


        readbacks = []
        with open(os.path.join(out, "ctrl.txt"), "w") as f:
            for edge, addr, value in sorted(self.reads, key=lambda r: r[0]):
                data = value(self, edge) if callable(value) else value
                if data is None:
                    readbacks.append((addr, 0))
                    f.write(f"RDBK {addr:04x} *\n")
                    continue
                data &= 0xFFFFFFFF
                readbacks.append((addr, data))
                f.write(f"RDBK {addr:04x} {data:08x}\n")

        with open(os.path.join(out, "relations.txt"), "w") as f:
            for relation in dict.fromkeys(self.relations):
                f.write(relation + "\n")

        # Lane words of the expected output from this model's own link encoder
        with open(os.path.join(out, "lanes.txt"), "w") as f:
            encoded = [ev.encode(event, tot_drop) for event in events if event.queue == "kept"]
            for n, words in enumerate(link.lane_words(encoded, readbacks)):
                f.write(f"W {n} " + " ".join(f"{w:08x}" for w in words) + "\n")

        hits = len(self.model.hits)
        shown = sum(e.hits for e in events)
        lost = sum(e.queue == "lost" for e in events)
        with open(os.path.join(out, "summary.txt"), "w") as f:
            rows = [("case", self.case["name"]), ("last edge", last), ("pixel hits", hits),
                    ("triggers", len(self.triggers)), ("events", len(events)),
                    ("accepted", sum(e.accepted for e in events)), ("hits in events", shown),
                    ("readbacks", len(self.reads))]
            if lost:
                rows.append(("lost in reset", lost))
            rows += [("note", note) for note in self.model.notes + self.notes]
            for name, value in rows:
                f.write(f"{name:<16}{value}\n")
        return last


# =============================================================================
# Cases
# =============================================================================
def preamble(b):
    """BCR and the case's register writes. Returns the edge from which they hold."""
    edge = b.bcr(b.lock_edge)
    act = edge
    for name, value in b.case.get("registers", {}).items():
        act = max(act, b.write(edge, name, int(value)))
    return act + 2 * POINT_MARGIN


def periodic_bcr(b, first, last):
    edge = b.bcr_edges[0] + params.BCR_PERIOD
    while edge < last:
        if edge >= first:
            b.bcr(edge)
        edge += params.BCR_PERIOD


def poisson_triggers(b, first, last, rate):
    placed = 0
    for crossing in stimulus.draw_trigger_crossings(b.rng, first, last, rate):
        if b.trigger(crossing, required=False) is not None:
            placed += 1
    return placed


def counter_reads(b, edge, names):
    for name in names:
        edge = b.read(edge, name, COUNTERS[name])
    return edge


def _since_reset(b, edge):
    """Triggers and events counted by the periphery at a read at edge."""
    begin = max([end for _, end in b.per_resets if end <= edge], default=0)
    return [(t, e) for t, e in b.pairs if begin <= t.arrival < edge]


def _last_reset(b, edge):
    return max([end for _, end in b.per_resets if end <= edge], default=0)


def _hits_since_reset(b, edge):
    """Hits counted since the last periphery reset, which restarts the
    counters. Hits sampled from three edges before its end e on
    reach them after the restart."""
    begin = _last_reset(b, edge)
    if begin:
        begin -= 1 + RESET_COUNTED
    if any(edge - COUNT_SETTLE <= h.crossing <= edge for h in b.model.hits):
        raise CaseError(f"hits near the counter read at edge {edge} may or may not be counted")
    return sum(1 for h in b.model.hits if begin <= h.crossing < edge)


def _flushed(b, edge):
    """DROP_FLUSH at a read at edge. Of the hits that a periphery reset frees,
    those sampled from four edges before its end e on are counted
    after it. A later latency or window write frees and counts every hit
    still waiting for its decision whose crossing is before the write's
    history-lost point."""
    end = _last_reset(b, edge)
    for n, domain, length in b.resets:
        if domain == "bx" and n > 0 and n + length > end and n < edge:
            raise CaseError("DROP_FLUSH is not predicted across a matrix reset")
    first = b.first_recorded(end) if end else 0
    hits = [h for h in b.model.hits if h.crossing < edge]
    counted = []
    if end:
        counted = [h for h in hits if end - 1 - RESET_FLUSHED <= h.crossing < first]
    waiting = [h for h in hits if h.crossing >= first]
    for point in b.history:
        if not point.flush or point.start < end or point.lo >= edge:
            continue
        if point.hi + COUNT_SETTLE > edge:
            raise CaseError(f"flush at {point.lo}..{point.hi} too close to the counter read at {edge}")
        latency = b.model._latency_at(point.start)
        left = []
        for h in waiting:
            decided = h.crossing + latency
            if point.lo <= h.crossing <= point.hi or point.lo - 2 <= decided <= point.hi + 2:
                raise CaseError(f"hit at {h.crossing} may or may not be flushed at {point.lo}..{point.hi}")
            if h.crossing < point.lo and decided > point.hi:
                counted.append(h)
            elif h.crossing > point.hi:
                left.append(h)
        waiting = left
    if any(h.crossing in b.model.risk for h in counted):
        return None
    return len(counted)


def _intake(b, edge, name):
    """HITS_ACCEPTED and DROP_FULL are exact without overflow. With it, their
    sum is the model's hits and DROP_FULL covers every hit lost to it."""
    total = _hits_since_reset(b, edge)
    if not b.at_risk():
        return total if name == "HITS_ACCEPTED" else 0
    if any(addr == ADDRESS[name] and last > edge for last, addr, _ in b.reads):
        raise CaseError(f"{name} is read again after edge {edge}, and a relation takes the last read only")
    b.relations.append(f"CHECK EQ {total} +R{ADDRESS['HITS_ACCEPTED']:04x} +R{ADDRESS['DROP_FULL']:04x}")
    b.relations.append(f"CHECK GE 0 +R{ADDRESS['DROP_FULL']:04x} -Uhits_lost")
    return None


def _queued(b, edge, count):
    """A counter over the triggers kept in the event queue, unknown while
    some trigger may or may not have been lost to it."""
    pairs = _since_reset(b, edge)
    if any(e.queue == "maybe" for _, e in pairs):
        return None
    return count([e for _, e in pairs if e.queue == "kept"])


def _ctrl(b, edge):
    value = 0
    for last, act, name, written in sorted(b.reg_log, key=lambda entry: entry[1]):
        if act <= edge and name in ("CTRL", "*"):
            value = written or 0
        elif last <= edge and name == "CTRL":
            raise CaseError(f"CTRL is changing at the read at edge {edge}")
    return value


COUNTERS = {
    "CTRL":           _ctrl,
    "CHIP_ID":        lambda b, edge: CHIP_ID_VALUE,
    "VERSION":        lambda b, edge: VERSION_VALUE,
    "TRIG_RECEIVED":  lambda b, edge: len(_since_reset(b, edge)),
    "TRIG_ACCEPTED":  lambda b, edge: sum(e.accepted for _, e in _since_reset(b, edge)),
    "TRIG_REJ_SPACE": lambda b, edge: _queued(b, edge, lambda kept: sum(e.flags["rej_spacing"] for e in kept)),
    "TRIG_REJ_CAP":   lambda b, edge: _queued(b, edge, lambda kept: sum(e.flags["rej_capacity"] for e in kept)),
    "TRIG_EVQ_OVF":   lambda b, edge: _queued(b, edge, lambda kept: 0),
    "HITS_ACCEPTED":  lambda b, edge: _intake(b, edge, "HITS_ACCEPTED"),
    "DROP_FULL":      lambda b, edge: _intake(b, edge, "DROP_FULL"),
    "STORMS":         lambda b, edge: len([c for c, _ in b.model.storm_starts
                                       if _last_reset(b, edge) <= c < edge]),
    "TRUNCATED":      lambda b, edge: sum(e.flags["trunc"] for _, e in _since_reset(b, edge)),
    "HOT_REGIONS":    lambda b, edge: len(b.expected_hot),
    "STUCK_REGIONS":  lambda b, edge: len(b.expected_stuck),
    "BUDGET_USED":    lambda b, edge: len(b.expected_hot) + len(b.expected_stuck),
    "EVENTS":         lambda b, edge: _queued(b, edge, len),
    "TIMEOUTS":       lambda b, edge: None,
    "BCID_ERR":       lambda b, edge: 0,
    "BCID_DERR":      lambda b, edge: 0,
    "DROP_PURGE":     lambda b, edge: None if "timeout" in b.loss_everywhere else 0,
    "DROP_FLUSH":     _flushed,
    "DROP_ALIAS":     lambda b, edge: 0,
}


def case_nominal(b):
    start = preamble(b)
    cfg = b.case
    span = cfg.get("crossings", 18000)
    latency = b.regs["LATENCY"]
    last_hit = start + span
    periodic_bcr(b, start, last_hit + latency)
    if cfg.get("ecr_at"):
        b.ecr(start + cfg["ecr_at"])
    b.random_hits(start, last_hit, cfg.get("rate_scale", 1.0))
    poisson_triggers(b, start + 1, last_hit, cfg.get("trigger_rate", params.TRIGGER_RATE))
    edge = last_hit + latency + DRAIN
    counter_reads(b, edge, cfg.get("reads", ["CHIP_ID", "TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED",
                                              "DROP_FULL", "DROP_ALIAS", "DROP_PURGE"]))


def cluster(b, n, col, row, width=2, height=2, length=5):
    for dc in range(width):
        for dr in range(height):
            b.pulse(n, col + dc, row + dr, length + dc + 2 * dr)


def after_events(b):
    """First edge at which every event so far has certainly left."""
    leaves = [t.crossing + t.window - 1 + b.reg_at("LATENCY", t.arrival) + b.drain for t in b.triggers]
    return max(leaves, default=0) + POINT_MARGIN


def trigger_edge(b, crossing):
    return crossing + b.regs["LATENCY"] - params.DEC_PIPE


def sync_slot_at(b, edge):
    """First sync slot whose first nibble is at or after edge."""
    slot = b.stream.slot_at(edge)
    while not b.stream.is_sync_slot(slot):
        slot += 1
    return slot


def crossing_after_sync(b, edge):
    """Crossing whose trigger nibble is the first nibble after a sync slot at or after edge."""
    slot = b.stream.slot_at(edge)
    while not b.stream.is_sync_slot(slot):
        slot += 1
    return b.stream.edge(slot + 1) - b.regs["LATENCY"] + params.DEC_PIPE


def case_overlap(b):
    start = preamble(b)
    cfg = b.case
    edge = start
    for window in cfg.get("windows", range(2, 9)):
        act = b.write(edge, "WINDOW", window)
        first = act + 2 * POINT_MARGIN
        b.random_hits(first, first + 2 * window + 12, cfg.get("rate_scale", 8.0))
        x = crossing_after_sync(b, trigger_edge(b, first + 2))
        b.random_hits(x, x + 3 * window, cfg.get("rate_scale", 8.0))
        for k in range(window + 1):
            b.trigger(x + k)
        b.trigger(x + 2 * window - 1)
        edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def case_spacing_capacity(b):
    start = preamble(b)
    latency = b.regs["LATENCY"]

    # Spacing
    act = b.write(start, "SPACING", 4)
    first = act + 2 * POINT_MARGIN
    b.random_hits(first, first + 40, 6.0)
    x = crossing_after_sync(b, trigger_edge(b, first + 4))
    for offset in (0, 1, 3, 4, 6, 9, 12, 13, 17, 18):
        b.trigger(x + offset)
    edge = after_events(b)

    # Capacity: eight crossings that fill every region of DC 0, each swept
    # by up to eight tags, hold the first tag for at least 64 crossings
    b.write(edge, "SPACING", 1)
    act = b.write(edge, "WINDOW", 8)
    x = crossing_after_sync(b, act + 2 * POINT_MARGIN + latency)
    for f in range(8):
        p = f % 4
        for region_row in range(b.geometry.rows // 2):
            b.pulse(x + f, p % 2, 2 * region_row + p // 2, 1)
    for k in range(b.case.get("burst", 70)):
        b.trigger(x + k)
    edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "TRIG_REJ_SPACE", "TRIG_REJ_CAP",
                            "HITS_ACCEPTED", "DROP_FULL"])


def case_reset_bx(b):
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    rate = cfg.get("rate_scale", 0.5)
    trig_rate = cfg.get("trigger_rate", params.TRIGGER_RATE)
    length = cfg.get("reset_edges", 2)
    window = b.regs["WINDOW"]

    # Traffic before the reset, events out before it starts. The tag in
    # flight is taken at the first reset edge, so that its last window
    # crossing is decided after the latest history-lost point.
    n = start + cfg.get("traffic", 3000) + latency + DRAIN
    while b.stream.is_sync_slot((n - STREAM_START) // params.NIBBLES):
        n += params.NIBBLES
    x_inflight = n - latency + params.DEC_PIPE
    b.quiet.append((x_inflight - QUIET_MARGIN, x_inflight + window + QUIET_MARGIN))
    end = b.reset_bx(n, length)
    b.random_hits(start, n - QUIET_MARGIN, rate)
    poisson_triggers(b, start + 1, n - latency - DRAIN - 2 * WIN_LAST, trig_rate)

    # In flight across the reset, triggered after it, and the first cycle after it
    b.trigger(x_inflight)
    x_later = n - 100
    cluster(b, x_later, 4, 4)
    b.trigger(x_later)
    b.access.append((end, 3, 3))
    b.pulse(end, 3, 3, 1)
    b.trigger(end - 1)

    # Traffic after the reset
    after = end + params.BX_RESET_EDGES + POINT_MARGIN + QUIET_MARGIN + 1
    cluster(b, after + 4, 8, 8)
    b.trigger(after + 4)
    last = after + cfg.get("traffic", 3000)
    b.random_hits(after + 12, last, rate)
    poisson_triggers(b, after + 12, last, trig_rate)
    edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def case_reset_per(b):
    """Periphery reset alone in mid-traffic. Hits arrive before, during and
    right after it, and window-1 triggers after the relock cover crossings
    on both sides of the first recorded edge, before and after the first
    BCR. LATENCY and WINDOW keep their reset values, because a write of
    either would flush the hits that wait after the reset."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    rate = cfg.get("rate_scale", 0.5)
    trig_rate = cfg.get("trigger_rate", params.TRIGGER_RATE)
    length = cfg.get("reset_edges", 20)
    for name in ("LATENCY", "WINDOW", "SPACING"):
        if cfg["registers"].get(name, RESET_REGS[name]) != RESET_REGS[name]:
            raise CaseError(f"{name} must keep its reset value across the periphery reset")

    # Traffic before the reset, events out before it starts
    traffic_end = start + cfg.get("traffic", 3000)
    poisson_triggers(b, start + 1, traffic_end - latency, trig_rate)
    offsets = cfg.get("cluster_offsets", (-60, -4, -1, 0, 2, length - 5, length - 4, length - 1, length,
                                          length + 1, length + 2, length + 3, length + 4, length + 5,
                                          length + 8))

    # The reset starts where the slots of the reset's end and of every
    # triggered crossing below are free
    n = after_events(b) + 200
    while ((n + length - STREAM_START) % params.NIBBLES
           or not all(b.trigger_slot_free(x) for x in range(n + length - 1, n + length + 10))
           or not all(b.trigger_slot_free(n + offset) for offset in (*offsets, -3, 5))):
        n += 1
    end = b.reset_per(n, length)
    first = b.first_recorded(end)

    # Clusters from before the reset to just after its first recorded edge,
    # a pulse held through the reset and one that starts in it
    crossings = [n + offset for offset in offsets]
    for k, x in enumerate(crossings):
        cluster(b, x, 2 * (k % 7), 1 + 5 * (k // 7))
    b.pulse(n - 3, 14, 14, length + 12)
    b.pulse(n + 5, 15, 13, length + 4)

    # A trigger symbol in the first cycle after the reset must not act
    slot = b.stream.slot_at(end)
    if not b.stream.free(slot):
        raise CaseError("first slot after the periphery reset is a sync slot")
    b.stream.slots[slot] = (command.trigger(0xF, 63), ("ignored trigger",))

    # Triggers after the relock, for the clusters and Poisson crossings up
    # to the first BCR
    for x in crossings:
        b.trigger(x)
    b.trigger(n - 3)
    b.trigger(n + 5)
    taken = {t.crossing for t in b.triggers}
    for x in stimulus.draw_trigger_crossings(b.rng, first, b.lock_edge, cfg.get("reset_trigger_rate", 0.1)):
        if x not in taken:
            b.trigger(x, required=False)

    # Relock, a read at the reset value, BCR, then the case's other registers
    edge = b.read(b.lock_edge, "LATENCY", RESET_REGS["LATENCY"])
    edge = b.bcr(b.lock_edge)
    for name, value in cfg["registers"].items():
        if name not in RESET_REGS:
            edge = b.write(edge, name, int(value))

    # Traffic through the reset and after it
    after = max(edge, b.bcr_edges[-1]) + 2 * POINT_MARGIN
    b.random_hits(start, after + cfg.get("traffic", 3000), rate)
    poisson_triggers(b, after + 1, after + cfg.get("traffic", 3000), trig_rate)
    edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def reset_window_segment(b, edge, window, cfg):
    """One periphery reset with window-`window` triggers on both sides of it.
    Returns the first edge after the segment's counter reads."""
    latency = RESET_REGS["LATENCY"]
    pin = cfg.get("reset_edges", 20)

    # Offsets count from the first edge of the held reset to its end
    length = max(pin, RESET_HOLD)
    traffic = cfg.get("traffic", 2000)
    trig_rate = cfg.get("trigger_rate", params.TRIGGER_RATE)
    region_rows = b.geometry.rows // 2

    # Window in force, then traffic whose events leave before the reset
    b.write(edge, "WINDOW", window)
    point = b.history[-1]
    first = point.hi + 2 * POINT_MARGIN
    poisson_triggers(b, first, first + traffic, trig_rate)

    # The reset ends on a slot boundary, two tags are in flight when it
    # starts, the directed crossings after it can be triggered, and the
    # relock leaves time for the window write before their symbols. The
    # crossing one timestamp period after edge e + 4 is triggered too, so
    # that an entry of e + 4 left waiting by the reset would be read with it.
    offsets = {-window - 1, -window + 2, 6, length - window + 2, length - window + 5, length, length + 3,
               length + 4, length + 8}
    if cfg.get("wrap_trigger", True):
        offsets.add(length + 3 + (1 << params.TS_W))
    offsets = sorted(offsets)
    clusters = (-12, -window - 1, -4, -1, 0, 2, 6, length - 6, length - 5, length - 4, length - 1,
                length, length + 1, length + 2, length + 3, length + 4, length + 5, length + 8)
    n = after_events(b) + 2 * POINT_MARGIN
    while True:
        n += 1
        if (n + length - STREAM_START) % params.NIBBLES:
            continue
        if length % params.NIBBLES == 0 and (n - STREAM_START) % params.NIBBLES:
            continue

        # The earliest tag whose last window crossing is decided after the
        # reset starts, whose first ones are decided before it for a wide
        # window, and the latest tag whose symbol is taken before it
        lost = (n + RESET_LOST_SLACK - window - params.DEC_PIPE + 1, n - params.NIBBLES - 1)
        lock = b.relock_after(n + length)
        if (all(b.trigger_slot_free(a - latency + params.DEC_PIPE) for a in lost)
                and b.stream.free(b.stream.slot_at(n + length))
                and not b.stream.is_sync_slot(b.stream.slot_at(n + length) + 1)
                and lock + 24 * params.NIBBLES < n + min(offsets) + latency - params.DEC_PIPE
                and all(b.trigger_slot_free(n + offset) for offset in offsets)):
            break
    for k, arrival in enumerate(lost):
        x = arrival - latency + params.DEC_PIPE
        for f in range(window):
            b.pulse(x + f, 2 * ((f + 3 * k) % b.geometry.dcs), 2 * (f % region_rows) + 1, 2 + f)
        b.trigger(x)
    end = b.reset_per(n, pin)

    # Clusters from before the reset to past its first recorded edge, a
    # pulse held through it and one that starts in it
    for k, offset in enumerate(clusters):
        cluster(b, n + offset, 2 * (k % 7), 1 + 5 * (k // 7) % (b.geometry.rows - 2))
    b.pulse(n - 3, 14, 14, length + 12)
    b.pulse(n + 5, 15, 13, length + 4)

    # A trigger symbol in the first cycle after the reset must not act
    slot = b.stream.slot_at(end)
    b.stream.slots[slot] = (command.trigger(0xF, 63), ("ignored trigger",))

    # Relock, the window first unless it is the reset value, and a read of
    # LATENCY at its reset value, the first of them from the first edge at
    # which a command can act. Then triggers across the reset, BCR and the
    # case's other registers
    act = after = b.lock_edge
    if window != RESET_REGS["WINDOW"]:
        act = b.write(b.lock_edge, "WINDOW", window)
        point = b.history[-1]
        b.quiet.append((point.lo, point.hi + 2))
        after = point.hi + 2 * POINT_MARGIN
    relock = b.read(act, "LATENCY", RESET_REGS["LATENCY"])
    slot = b.stream.slot_at(b.lock_edge)
    _, what = b.stream.slots.get(slot, (None, ("none",)))
    if b.stream.edge(slot) != b.lock_edge or what[0] not in ("write", "read"):
        raise CaseError(f"the register access after the relock does not start at edge {b.lock_edge}")
    for offset in offsets:
        b.trigger(n + offset)
    taken = {n + offset for offset in offsets}
    for x in stimulus.draw_trigger_crossings(b.rng, after, after + traffic, trig_rate):
        if x not in taken:
            b.trigger(x, required=False)
    edge = b.bcr(relock)
    for name, value in cfg["registers"].items():
        if name not in RESET_REGS:
            edge = b.write(edge, name, int(value))

    # Counters once every event has left, with no hit close to the reads
    edge = after_events(b)
    names = ["TRIG_RECEIVED", "TRIG_ACCEPTED", "EVENTS", "HITS_ACCEPTED", "DROP_FULL", "DROP_ALIAS",
             "DROP_PURGE", "DROP_FLUSH"]
    done = counter_reads(b, edge, names)
    b.quiet.append((edge - 2 * COUNT_SETTLE, done + POINT_MARGIN))
    return done + POINT_MARGIN


def case_reset_per_windows(b):
    """Periphery resets alone with windows of several crossings. Before
    each reset window-W events leave in traffic, and two window-W tags are
    in flight when it starts, with their last window crossings decided after
    it, so their events are lost. After the relock WINDOW is written again, which flushes the hits
    that wait, and window-W triggers cover crossings from before the reset
    to past its first recorded edge. The counters are read after each
    reset, DROP_FLUSH included."""
    start = preamble(b)
    cfg = b.case
    for name in ("LATENCY", "SPACING"):
        if cfg["registers"].get(name, RESET_REGS[name]) != RESET_REGS[name]:
            raise CaseError(f"{name} must keep its reset value across the periphery reset")
    edge = start
    windows = cfg.get("windows", (8, 4))
    lengths = cfg.get("reset_lengths", [cfg.get("reset_edges", 20)] * len(windows))
    if len(lengths) != len(windows):
        raise CaseError("reset_lengths and windows differ in length")
    for window, length in zip(windows, lengths):
        edge = reset_window_segment(b, edge, window, dict(cfg, reset_edges=length))
    b.random_hits(start, edge, cfg.get("rate_scale", 0.5))


def case_flush_wrap(b):
    """Hits in every crossing around the history-lost point of each LATENCY
    or WINDOW write, none of them triggered, and triggers for every crossing
    one timestamp period later. Each of those hits is flushed or decided
    without a keep wherever the point lands, so the later events hold only
    the hits of their own crossings."""
    start = preamble(b)
    cfg = b.case
    edge = start + 200
    period = 1 << params.TS_W
    for name, value in cfg["changes"]:
        value = stored_value(name, int(value))
        latency = value if name == "LATENCY" else b.regs["LATENCY"]
        symbols = len(command.write_frame(ADDRESS[name], value))

        # The write starts where no trigger of the band falls in a sync slot
        while True:
            slot = b.stream.slot_at(edge)
            placed = 0
            while placed < symbols:
                placed += b.stream.free(slot)
                slot += 1
            last = b.stream.edge(slot - 1, params.NIBBLES - 1)
            band = range(last - 2 * POINT_MARGIN, last + REG_SETTLE + 3 * POINT_MARGIN)
            if all(b.stream.free(b.stream.slot_at(c + period + latency - params.DEC_PIPE + 1) - 1)
                   for c in band):
                break
            edge += params.NIBBLES
        b.write(edge, name, value)
        point = b.history[-1]
        if point.lo != last:
            raise CaseError(f"{name} frame ends at {point.lo}, not {last}")
        for k, c in enumerate(band):
            b.pulse(c, k % b.geometry.cols, 2 * (k // b.geometry.cols), 2)
            b.trigger(c + period)
        edge = after_events(b)
    b.random_hits(start, edge - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.2))
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def case_reset_bx_wrap(b):
    """Matrix resets alone with a hit in every crossing from the reset's
    last edges to 40 crossings after it, none of them triggered, and
    triggers for every crossing one timestamp period later, which must hold
    only their own hits."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    period = 1 << params.TS_W
    edge = start + 200
    for length in cfg.get("reset_edges", (2, 4)):
        n = edge
        while not all(b.trigger_slot_free(c + period) for c in range(n + length - 4, n + length + 40)):
            n += 1
        end = b.reset_bx(n, length)
        for k, c in enumerate(range(end - 4, end + 40)):
            col, row = k % b.geometry.cols, 2 * (k // b.geometry.cols) + 1
            b.pulse(c, col, row, 2)
            b.access.append((c, col, row))
            b.trigger(c + period)
        edge = after_events(b) + latency
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED"])


def case_reset_bx_leaf(b):
    """Matrix reset alone in traffic, predicted exactly at its release after
    edge b + 4. A mask write sent while the pin is low is held, the regions
    apply it at edge b + 6, and PIXCFG is read in the first cycle after the
    release. Triggers cover the crossings from b + 1 to b + 7 over one-edge
    pulses on b + 2 to b + 4 and clusters on b + 5 to b + 7. The hits of
    b + 5 are freed by the flush at the release."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    rate = cfg.get("rate_scale", 0.5)
    trig_rate = cfg.get("trigger_rate", params.TRIGGER_RATE)
    length = cfg.get("reset_edges", 64)
    offsets = range(-4, 3)
    if b.regs["WINDOW"] < 2:
        raise CaseError("reset_bx_leaf needs WINDOW 2 or more")

    # The first edge out of reset starts the free slots of a read frame, and
    # the crossings around it can be triggered
    read_slots = len(command.read_frame(ADDRESS["PIXCFG"]))
    n = start + cfg.get("traffic", 3000) + latency + DRAIN
    while True:
        release = n + length + params.BX_RESET_EDGES
        slot = b.stream.slot_at(release)
        if (b.stream.edge(slot) == release and all(b.stream.free(slot + k) for k in range(read_slots))
                and all(b.trigger_slot_free(release + k) for k in offsets)):
            break
        n += 1
    b.reset_bx(n, length, exact=True)
    b.random_hits(start, n - QUIET_MARGIN, rate)
    poisson_triggers(b, start + 1, n - latency - DRAIN - 2 * WIN_LAST, trig_rate)

    # Mask write while the pin is low, then the read of PIXCFG
    col, row = cfg.get("masked_pixel", (5, 6))
    dc, region_row, pixel = col // 2, row // 2, col % 2 + 2 * (row % 2)
    neighbour = (col ^ 1, row)
    b.pixcfg(n + params.NIBBLES, PCFG_WRITE, dc=dc, row=region_row, mask=1 << pixel)
    b.read(release, "PIXCFG", b.pixcfg_word)
    if b.stream.slots.get(slot, (None, ()))[1] != ("read", "PIXCFG"):
        raise CaseError(f"the read of PIXCFG does not start at the release edge {release}")

    # One-edge pulses on the last edges in reset, clusters from the first
    # edge out of it, and the masked pixel and its neighbour once the mask
    # has landed
    for k in range(3):
        x, key = release - 3 + k, (4 * k, 1)
        b.pulse(x, *key, 1)
        b.access.append((x, *key))
    cluster(b, release, 8, 8)
    cluster(b, release + 1, 12, 2)
    cluster(b, release + 2, 0, 12)
    b.pulse(release, *neighbour, 1)
    b.pulse(release + 2, *neighbour, 2)
    b.pulse(release + 2, col, row, 3)
    for offset in offsets:
        b.trigger(release + offset)

    # Traffic after the release, and the mask read back
    last = release + cfg.get("traffic", 3000)
    b.random_hits(release + 3, last, rate)
    poisson_triggers(b, release + 3, last, trig_rate)
    edge = b.pixcfg(release + 4 * QUIET_MARGIN, PCFG_READ, dc=dc, row=region_row)
    b.read(edge + 8, "PIXCFG_RDATA", 1 << 31 | 1 << (4 + pixel))
    counter_reads(b, after_events(b), ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])

    def check_release(b):
        for trig, event in b.pairs:
            if trig.crossing - release not in offsets:
                continue
            if event.loss or event.queue != "kept" or not event.accepted:
                raise CaseError(f"event of crossing {trig.crossing} is not predicted exactly")
            if event.flags["hist_lost"] != (trig.crossing <= release):
                raise CaseError(f"event of crossing {trig.crossing} has hist_lost {event.flags['hist_lost']}")
            for f, hits in enumerate(event.frames):
                x = trig.crossing + f
                shown = {(h.col, h.row) for h in hits}
                if x <= release and hits:
                    raise CaseError(f"event of crossing {trig.crossing} holds hits of edge {x}")
                if x > release and len(hits) != len(b.model.by_crossing.get(x, ())):
                    raise CaseError(f"event of crossing {trig.crossing} misses hits of edge {x}")
                if x == release + 2 and (shown & {(col, row), neighbour}) != {neighbour}:
                    raise CaseError(f"event of crossing {trig.crossing} does not show the mask")

    b.after_run.append(check_release)


def case_reset_bx_idle(b):
    """Matrix resets alone while no tag is in flight, exact at the release.
    In every round but one the first sweep after the reset reads a crossing
    with hits, and the next triggered crossing holds hits of other regions.
    The other round triggers crossings from before the reset to the first
    one whose hits survive it (b + 6)."""
    start = preamble(b)
    cfg = b.case
    rate = cfg.get("rate_scale", 0.5)
    trig_rate = cfg.get("trigger_rate", params.TRIGGER_RATE)
    traffic = cfg.get("traffic", 800)
    lengths = cfg.get("reset_edges", [10, 3, 10, 64])
    lost_round = cfg.get("lost_round", 2)
    rows = b.geometry.rows

    # First swept crossings, as offsets from the last low edge b, with the
    # pulses (col, row, length) of each
    every_dc = [(2 * d + d % 2, 5 * d % rows, 1 + d % 4) for d in range(b.geometry.dcs)]
    plans = iter([
        {20: [(5, 6, 2)], 23: [(10, 9, 3)]},
        {6: [(7, 7, 5), (8, 7, 6), (7, 8, 7), (8, 8, 8)], 9: [(0, 1, 4)]},
        {12: every_dc, 13: [(b.geometry.cols - 1, rows - 1, 2)]},
    ])

    # Crossings of the other round, from 36 before the first low edge n to
    # b + 7. Inputs are ignored up to b + 4, the flush at the release frees
    # the hits of b + 5, and the hits of b + 6 on are kept.
    def lost_plan(length):
        before = -(length - 1)
        return {before - 36: [(2, 12, 5), (3, 12, 6), (2, 13, 7), (3, 13, 8)],
                before - 24: [(13, 3, 3)],
                before + 1: [],
                0: [],
                2: [(1, 14, 1)],
                3: [(5, 14, 1)],
                4: [(9, 14, 1)],
                5: [(9, 4, 5), (10, 4, 6)],
                6: [(12, 10, 2), (13, 10, 3), (12, 11, 4)],
                7: [(3, 2, 4)]}

    rounds = []
    poisson_triggers(b, start + 1, start + traffic, trig_rate)
    begin = start
    for index, length in enumerate(lengths):
        lost = index == lost_round
        plan = lost_plan(length) if lost else next(plans)
        triggered = sorted(plan)

        # Every event so far has left, and the planned crossings can be triggered
        n = after_events(b)
        while not all(b.trigger_slot_free(n + length - 1 + k) for k in triggered):
            n += 1
        b.reset_bx(n, length, exact=True)
        last = n + length - 1
        b.random_hits(begin, n - QUIET_MARGIN, rate)

        for k, pulses in plan.items():
            for col, row, width in pulses:
                b.pulse(last + k, col, row, width)
                if 0 < k <= params.BX_RESET_EDGES:
                    b.access.append((last + k, col, row))
        for k in triggered:
            b.trigger(last + k)
        rounds.append((n, last, lost, plan, triggered))

        # Background traffic once the planned crossings have passed
        begin = last + max(plan) + QUIET_MARGIN
        poisson_triggers(b, begin, begin + traffic, trig_rate)
    b.random_hits(begin, begin + traffic, rate)
    counter_reads(b, after_events(b), ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "CTRL"])

    def check_rounds(b):
        events = {trig.crossing: (trig, event) for trig, event in b.pairs}
        for n, last, lost, plan, triggered in rounds:
            busy = [t for t, e in b.pairs if t.arrival < n and e.accepted
                    and t.crossing + t.window - 1 + b.reg_at("LATENCY", t.arrival) + b.drain >= n]
            if busy:
                raise CaseError(f"a tag may be in flight at the matrix reset at {n}")
            after = [t for t, e in b.pairs if t.arrival >= n and e.accepted]
            if not after or after[0].crossing != last + triggered[0]:
                raise CaseError(f"the first sweep after the matrix reset at {n} is not a planned one")
            for k in triggered:
                trig, event = events[last + k]
                if event.loss or event.queue != "kept" or not event.accepted or trig.window != 1:
                    raise CaseError(f"event of crossing {trig.crossing} is not predicted exactly")
                wanted = {(col, row, min(width, params.TOT_SAT)) for col, row, width in plan[k]}
                if lost and k <= params.BX_RESET_EDGES + 1:
                    ignored = 0 < k <= params.BX_RESET_EDGES
                    stored = len(b.model.by_crossing.get(last + k, ())) >= len(wanted)
                    if not event.flags["hist_lost"] or event.hits or not (ignored or stored):
                        raise CaseError(f"event of crossing {trig.crossing} does not show the reset")
                    continue
                shown = {(h.col, h.row, h.tot) for h in event.frames[0]}
                if any(event.flags.values()) or not wanted or shown != wanted:
                    raise CaseError(f"event of crossing {trig.crossing} does not hold exactly its planned hits")

    b.after_run.append(check_rounds)


def relock(b):
    """After a periphery reset: a read of LATENCY at its reset value, then
    BCR and the case's registers once the decoder has locked again."""
    b.read(b.lock_edge, "LATENCY", RESET_REGS["LATENCY"])
    return preamble(b)


def spread_hits(b, shift):
    """One pixel in every DC, in rows that move with shift"""
    rows = b.geometry.rows
    return [(2 * d + (d + shift) % 2, (5 * d + 3 * shift) % rows, 1 + (d + shift) % 4)
            for d in range(b.geometry.dcs)]


def corner_hits(b, shift):
    """A 2 x 2 cluster in core column 1 and one pixel in core column 0"""
    col, row = b.geometry.cols - 2 - 2 * (shift % 3), 2 + 2 * (shift % 5)
    return [(col, row, 2), (col + 1, row, 5), (col, row + 1, 3), (col + 1, row + 1, 7),
            (1 + 2 * (shift % 4), b.geometry.rows - 1 - shift % 4, 6)]


def case_reset_both(b):
    """Both resets held together after exactly one sweep since the last
    periphery reset. The periphery broadcasts flush_all with sequence 0
    while the columns are in matrix reset, and the feet must take it, so
    that the first sweep after the resets, numbered 1 again, reads its hits.
    Rounds vary the overlap of the two pins, and some restart the sequence
    with a periphery reset alone first. A window-8 tag at EVB_TIMEOUT 1
    whose sweeps all fall in a long matrix reset alone ends the case, so
    that its sweeps are aborted while every column is in reset."""
    start = preamble(b)
    cfg = b.case
    rate = cfg.get("rate_scale", 0.5)
    quiet_tail = params.TOT_SAT + 6 + POINT_MARGIN
    reads = ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "EVENTS"]
    plans = {}
    rounds = []

    def planned(x, pulses):
        for col, row, length in pulses:
            b.pulse(x, col, row, length)
        plans[x] = pulses
        return b.trigger(x)

    def close_epoch(first):
        """Background hits, then the counters once every event has left.
        Returns the first edge free for a reset."""
        edge = after_events(b)
        b.random_hits(first, edge - COUNT_SETTLE - quiet_tail, rate)
        return counter_reads(b, edge, reads) + 4 * QUIET_MARGIN

    # One sweep since the power-up reset
    x = b.free_crossing(start)
    seed = planned(x, spread_hits(b, 0))
    previous = 1
    for index, plan in enumerate(cfg["rounds"]):
        n = close_epoch(x + quiet_tail)

        # A periphery reset alone restarts the sequence, then one sweep
        restart = plan.get("restart")
        if restart:
            end = b.reset_per(n, restart)
            edge = relock(b)
            x = b.free_crossing(max(edge, b.first_recorded(end) + QUIET_MARGIN))
            seed = planned(x, corner_hits(b, index))
            n = close_epoch(x + quiet_tail)
        elif previous != 1:
            raise CaseError(f"round {index} follows {previous} sweeps since the last periphery reset")

        # Both resets, each pin at its offset from n
        bx_offset, bx_length = plan["bx"]
        per_offset, per_length = plan["per"]
        release = b.reset_bx(n + bx_offset, bx_length) + params.BX_RESET_EDGES
        end = b.reset_per(n + per_offset, per_length)

        # First sweeps after them at the reset registers, before the first
        # BCR, so that the BCIDs show the new count
        b.read(b.lock_edge, "LATENCY", RESET_REGS["LATENCY"])
        b.bcr(b.lock_edge)
        x = b.free_crossing(max(release + QUIET_MARGIN, b.first_recorded(end)) + POINT_MARGIN)
        checks = [planned(x, spread_hits(b, index + 1))]
        for k in range(1, plan.get("checks", 1)):
            checks.append(planned(b.free_crossing(checks[-1].crossing + 8), corner_hits(b, index + k)))
        if checks[-1].crossing >= b.bcr_edges[-1]:
            raise CaseError(f"round {index} triggers crossings after the BCR at {b.bcr_edges[-1]}")
        rounds.append((n, seed, checks))
        seed = checks[0]
        x = checks[-1].crossing
        previous = len(checks)

    edge = close_epoch(x + quiet_tail)
    release = edge
    tag = None

    # Window-8 tag whose last window crossing is decided eight crossings
    # into a matrix reset alone, at EVB_TIMEOUT 1
    abort = cfg.get("abort")
    if abort is not None:
        act = max(b.write(edge, "WINDOW", abort.get("window", 8)),
                  b.write(edge, "EVB_TIMEOUT", abort.get("timeout", 1)))
        latency = b.regs["LATENCY"]
        x = b.free_crossing(act + 2 * POINT_MARGIN)
        tag = b.trigger(x)
        n = x + tag.window - 1 + latency - POINT_MARGIN
        release = b.reset_bx(n, abort.get("reset_edges", 200)) + params.BX_RESET_EDGES
        b.relations += [f"CHECK EQ 0 +R{ADDRESS['TIMEOUTS']:04x} -Ftimeout", "CHECK GE 1 +Ftimeout"]
        edge = after_events(b)

    # A sweep must still read its hits after it
    act = max(b.write(edge, "WINDOW", 1), b.write(edge, "EVB_TIMEOUT", 0xFFFF))
    last = planned(b.free_crossing(max(act, release + QUIET_MARGIN) + 2 * POINT_MARGIN),
                   spread_hits(b, len(rounds) + 1))
    edge = after_events(b)
    b.random_hits(last.crossing + quiet_tail, edge - COUNT_SETTLE - quiet_tail, rate)
    counter_reads(b, edge, reads + (["TIMEOUTS"] if tag is not None else []))

    def exact(trig, event):
        wanted = {(col, row, min(length, params.TOT_SAT)) for col, row, length in plans[trig.crossing]}
        shown = {(h.col, h.row, h.tot) for h in event.frames[0]}
        if (event.loss or event.queue != "kept" or not event.accepted or trig.window != 1
                or any(event.flags.values()) or shown != wanted or event.hits != len(wanted)):
            raise CaseError(f"event of crossing {trig.crossing} does not hold exactly its planned hits")

    def check_rounds(b):
        events = {id(trig): event for trig, event in b.pairs}
        accepted = [t for t, e in b.pairs if e.accepted]
        for n, seed, checks in rounds:
            begin = max([end for _, end in b.per_resets if end <= n], default=0)
            swept = [t for t in accepted if begin <= t.arrival < n]
            if swept != [seed] or seed.window != 1:
                raise CaseError(f"the resets at {n} do not follow exactly one sweep")
            after = [t for t in accepted if t.arrival >= n]
            if after[:len(checks)] != checks:
                raise CaseError(f"the first sweeps after the resets at {n} are not the planned ones")
            for trig in [seed] + checks:
                exact(trig, events[id(trig)])
        exact(last, events[id(last)])

        # The aborted tag reads nothing and carries hist_lost, and the
        # timeout flag too, which the relations check
        if tag is not None:
            event = events[id(tag)]
            if not event.accepted or tag.window < 2 or event.hits or event.loss != ("hist_lost",):
                raise CaseError(f"event of crossing {tag.crossing} is not the aborted tag")
            event.loss = event.loss + ("timeout",)
        lossy = [t.crossing for t, e in b.pairs if e.loss and t is not tag]
        if lossy:
            raise CaseError(f"events of crossings {lossy} are compared in conservation mode")

    b.after_run.append(check_rounds)


def case_pixcfg(b):
    start = preamble(b)
    cfg = b.case
    geometry = b.geometry
    latency = b.regs["LATENCY"]

    # Injection enables and their readback
    edge = b.pixcfg(start, PCFG_WRITE, dc=1, row=2, inj=0b1001)
    edge = b.pixcfg(edge, PCFG_WRITE, dc=5, row=6, inj=0b0110)
    edge = b.pixcfg(edge, PCFG_READ, dc=1, row=2)
    edge = b.read(edge + 8, "PIXCFG_RDATA", 1 << 31 | 0b1001)
    edge = b.read(edge, "PIXCFG", b.pixcfg_word)
    background = edge

    # Calibration injection, triggered
    strobe = b.cal_triggered(edge + 20)
    edge = strobe + latency + 16

    # A pixel masked while its hit waits keeps that hit, later hits are masked
    col, row = 10, 5
    d, r, p = col // 2, row // 2, (col % 2) + 2 * (row % 2)
    other = (col ^ 1, row)
    c1 = b.free_crossing(edge + 40)
    b.pulse(c1, col, row, 3)
    b.pulse(c1, *other, 2)
    edge = b.pixcfg(c1 + 30, PCFG_WRITE, dc=d, row=r, mask=1 << p)
    b.trigger(c1)
    c2 = b.free_crossing(edge + 4)
    b.pulse(c2, col, row, 5)
    b.pulse(c2, *other, 6)
    b.trigger(c2)
    edge = b.pixcfg(c2 + 30, PCFG_WRITE, dc=d, row=r, mask=0)
    c3 = b.free_crossing(edge + 4)
    b.pulse(c3, col, row, 7)
    b.trigger(c3)

    # Every pixel masked by broadcast, then cleared
    edge = b.pixcfg(c3 + 30, PCFG_WRITE, dc_all=True, row_all=True, mask=0xF)
    c4 = b.free_crossing(edge + 4)
    for x in range(0, geometry.cols, 3):
        b.pulse(c4, x, (3 * x) % geometry.rows, 4)
    b.trigger(c4)
    edge = b.pixcfg(c4 + 30, PCFG_WRITE, dc_all=True, row_all=True, mask=0, inj=0)
    edge = b.pixcfg(edge, PCFG_READ, dc=5, row=6)
    edge = b.read(edge + 8, "PIXCFG_RDATA", 1 << 31)

    # Calibration with every injection enable clear gives no hit
    strobe = b.cal_triggered(edge + 20)
    edge = strobe + latency + 16

    # Sparse background away from the configured pixels
    b.random_hits(background, edge, cfg.get("rate_scale", 0.2))
    edge = max(edge + COUNT_SETTLE, after_events(b))
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def case_regs(b):
    start = preamble(b)
    edge = b.read(start, "CHIP_ID", CHIP_ID_VALUE)
    for name, value in b.case.get("checks", {}).items():
        edge = b.write(edge, name, int(value))
        edge = b.read(edge, name, int(value))

    # Values outside the legal range are limited
    for name, value, stored in (("LATENCY", 10, 24), ("LATENCY", 0xFFFFFFFF, 511), ("WINDOW", 0, 1),
                                ("WINDOW", 12, 8), ("SPACING", 0x1FF, 0xFF),
                                ("CTRL", 0xFFFFFFFE, stored_value("CTRL", 0xFFFFFFFE, b.ft_bits)),
                                ("CTRL_CAP", 0, 1), ("COL_LIMIT", 0xFFFF, 0x3FFF)):
        edge = b.write(edge, name, value)
        edge = b.read(edge, name, stored)
    b.write(edge, "CHIP_ID", 0x12345678)
    edge = b.read(edge, "CHIP_ID", CHIP_ID_VALUE)
    b.write(edge, "VERSION", 0x00000200)
    edge = b.read(edge, "VERSION", VERSION_VALUE)
    edge = b.read(edge, "UNLISTED", 0)
    edge = b.read(edge, "CMD_STATUS", 1)

    # Sorter counters of the STREAM build, and no upset corrected or found
    for name in ("SORT_FRAMES", "SORT_LATE", "SORT_DROP_AGE", "EOC_OVF", "SORT_STALLS", "SEU_CORR",
                 "BCID_DERR"):
        edge = b.read(edge, name, 0)

    # Write and read in back-to-back frames
    last_write = b.stream.slot_at(edge)
    b.write(edge, "SPACING", 3)
    edge = b.read(b.stream.edge(last_write + 9), "SPACING", 3)

    # A frame with a bad CRC does not act and is counted
    symbols = command.write_frame(ADDRESS["SPACING"], 7)
    symbols[-1] = command.data_byte((command.data_of(symbols[-1]) & 0xFF) ^ 0x01)
    _, last = b.frame(edge, symbols, ("bad crc",))
    edge = b.read(last + 1, "SPACING", 3)
    edge = b.read(edge, "CMD_CRC", 1)

    # A stray DATA symbol and a non-codeword
    edge = b.single(edge, command.data_byte(0x5A), ("stray data",)) + 4
    edge = b.read(edge, "CMD_MALFORMED", 1)
    edge = b.single(edge, command.IDLE ^ 0x0100, ("invalid",)) + 4
    edge = b.read(edge, "CMD_INVALID", 1)

    # Counter clear
    edge = b.write(edge, "CNT_CLEAR", 1)
    for name in ("CMD_CRC", "CMD_MALFORMED", "CMD_INVALID"):
        edge = b.read(edge, name, 0)
    edge = b.read(edge, "CHIP_ID", CHIP_ID_VALUE)

    # The non-codeword marks its interval, so the frames that act in it give
    # a held lock report at the next sync
    decoder, _ = run_decoder(b)
    b.blocks += [block for _, _, block in sorted(slip_reports(b, decoder), key=lambda t: t[:2])]


def expiry_crossing(b, first, bit):
    """First crossing from first whose trigger takes pattern bit `bit`, with
    the triggers of its neighbours on both sides free to send."""
    latency = b.regs["LATENCY"]
    h = first
    while True:
        edge = h + latency - params.DEC_PIPE
        if (edge - STREAM_START) % params.NIBBLES == bit and all(
                b.trigger_slot_free(h + k) for k in (-1, 0, 1)):
            return h
        h += 1


def expiry_group(b, h, dc, region_row):
    """Hits on both sides of crossing h in one region, triggers h-1..h+1, and
    hits of the same region in the crossing that decides h and the next."""
    latency = b.regs["LATENCY"]
    pixel = [(2 * dc + p % 2, 2 * region_row + p // 2) for p in range(4)]
    far = (b.geometry.cols - 1 - pixel[2][0], b.geometry.rows - 1 - pixel[2][1])

    # Neighbour crossings
    for offset, p, length in ((-2, 0, 2), (-1, 1, 3), (0, 2, 4), (1, 3, 5), (2, 0, 6)):
        b.pulse(h + offset, *pixel[p], length)
    b.pulse(h, *far, 7)
    for k in (-1, 0, 1):
        b.trigger(h + k)

    # New entries in the crossing that decides h. At LATENCY 511 the second
    # one takes the timestamp of h, whose entry was decided one crossing earlier.
    b.pulse(h + latency, *pixel[2], 3)
    b.pulse(h + latency + 1, *pixel[1], 2)
    b.trigger(h + latency)

    for key in pixel + [far]:
        b.reserved.append((key, h - 32, h + latency + 32))


def case_expiry_trigger(b):
    start = preamble(b)
    cfg = b.case
    edge = start
    group = 0

    # Latency limits, every pattern bit on the expiring crossing
    for latency in cfg.get("latencies", (params.LATENCY_MIN, params.LATENCY_MAX)):
        for window in cfg.get("windows", (1, 2)):
            b.write(edge, "LATENCY", latency)
            act = b.write(edge, "WINDOW", window)
            x = act + 2 * POINT_MARGIN + 4
            for bit in range(params.NIBBLES):
                h = expiry_crossing(b, x, bit)
                expiry_group(b, h, group % b.geometry.dcs, group // b.geometry.dcs)
                group += 1
                x = h + params.LATENCY_MIN + 16
            edge = after_events(b)

    # Sparse background away from the group pixels
    b.random_hits(start, edge - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.2))
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def case_mask_wait(b):
    start = preamble(b)
    cfg = b.case
    col, row = cfg.get("pixel", (6, 9))
    d, r, p = col // 2, row // 2, col % 2 + 2 * (row % 2)
    other = (col ^ 1, row)

    # Two hits waiting when the mask lands
    c1 = b.free_crossing(start + 40)
    b.pulse(c1, col, row, 3)
    b.pulse(c1, *other, 2)
    b.trigger(c1)
    c2 = b.free_crossing(c1 + 10)
    b.pulse(c2, col, row, 5)
    b.trigger(c2)
    edge = b.pixcfg(c2 + 30, PCFG_WRITE, dc=d, row=r, mask=1 << p)

    # The crossing at which the mask lands is not given at the ports, so the
    # pulse in progress saturates before the earliest landing and stays high
    # past the latest. Its hit keeps ToT 15 and its masked tail gives none.
    _, quiet_lo, quiet_hi = b.mask_sets[-1]
    held = quiet_lo - params.TOT_SAT - 4
    while not b.trigger_slot_free(held):
        held -= 1
    b.held_pulse(held, col, row, quiet_hi + 8 - held + 1)
    b.trigger(held)
    during = b.free_crossing(quiet_hi + 2)
    b.pulse(during, *other, 2)
    b.trigger(during)

    # Hits after the mask
    c3 = b.free_crossing(quiet_hi + 12)
    b.pulse(c3, col, row, 4)
    b.pulse(c3, *other, 3)
    b.trigger(c3)
    edge = b.pixcfg(max(edge, c3 + 20), PCFG_READ, dc=d, row=r)
    edge = b.read(edge + 8, "PIXCFG_RDATA", 1 << 31 | (1 << p) << 4)

    # Unmasked again
    edge = b.pixcfg(edge, PCFG_WRITE, dc=d, row=r, mask=0)
    c4 = b.free_crossing(edge + 4)
    b.pulse(c4, col, row, 6)
    b.pulse(c4, *other, 1)
    b.trigger(c4)

    # Sparse background away from the pixel and its neighbour
    edge = after_events(b)
    for key in ((col, row), other):
        b.reserved.append((key, start, edge))
    b.random_hits(start, edge - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.2))
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def long_sweep_tag(b, x, dc, rows):
    """Trigger for x over hits in `rows` region rows of one DC in every window
    crossing, so the tag's sweeps take at least WINDOW * rows crossings."""
    window = b.regs["WINDOW"]
    region_rows = b.geometry.rows // 2
    for f in range(window):
        p = f % 4
        for k in range(rows):
            b.pulse(x + f, 2 * dc + p % 2, 2 * ((f + k) % region_rows) + p // 2, 1 + (f + k) % 3)
    b.trigger(x)


def flushed_crossings(b, low, high, count):
    """Up to count crossings in low..high whose triggers can be sent."""
    found = []
    x = low
    while len(found) < count:
        x = b.free_crossing(x)
        if x > high:
            break
        found.append(x)
        x += max(1, (high - low) // count)
    if not found:
        raise CaseError(f"no trigger can be sent for the flushed crossings {low}..{high}")
    return found


def flush_phase(b, edge, name, value, dc, others):
    """Write LATENCY or WINDOW with a tag in flight, then trigger crossings
    flushed by the write and crossings after its history-lost point."""
    latency = b.regs["LATENCY"]
    window = b.regs["WINDOW"]

    # Tag decided before the write and still sweeping after it. The crossing
    # at which the flush acts is known only to within the history point, so
    # no window is decided partly before and partly after the write, and no
    # hit or trigger symbol falls between the frame's last nibble and the
    # point. A tag freed near the write is avoided for the same reason.
    x = b.free_crossing(edge - latency + params.DEC_PIPE)
    long_sweep_tag(b, x, dc, 6)
    arrival = x + latency - params.DEC_PIPE
    first = b.stream.edge(b.stream.slot_at(arrival + 1))
    act = b.write(first, name, value)
    point = b.history[-1]
    b.quiet.append((point.lo, point.hi))

    # Crossings flushed while waiting, triggered under the new settings
    new_latency = b.regs["LATENCY"]
    new_window = b.regs["WINDOW"]
    low = max(x + window + 2, act - new_latency + params.DEC_PIPE + 1, point.hi + 2 - new_latency)
    for k, crossing in enumerate(flushed_crossings(b, low, point.lo - new_window, 2)):
        for f in range(new_window):
            col, row = 2 * others[(k + f) % len(others)], 1 + 2 * f
            if crossing + 2 * f + 2 <= point.lo:
                b.pulse(crossing + f, col, row, 2 + f)
        b.trigger(crossing)

    # Crossings after the history-lost point
    after = b.free_crossing(point.hi + 2 * POINT_MARGIN)
    for k in range(3):
        crossing = b.free_crossing(after + k * (new_window + 3))
        for f in range(new_window):
            col, row = 2 * others[(k + 2 * f) % len(others)] + 1, 2 * k + f % 2
            b.pulse(crossing + f, col, row, 1 + (k + f) % 5)
        b.trigger(crossing)

    # Keep background out of the DC of the held tag
    end = after_events(b)
    for col in (2 * dc, 2 * dc + 1):
        for row in range(b.geometry.rows):
            b.reserved.append(((col, row), x - latency - DRAIN, end))
    return end


def case_latency_change(b):
    start = preamble(b)
    cfg = b.case
    edge = start + 200

    # Each held tag has a DC of its own, and the other hits stay out of them
    changes = cfg["changes"]
    others = list(range(len(changes), b.geometry.dcs))
    if not others:
        raise CaseError("more changes than DCs")
    for k, (name, value) in enumerate(changes):
        edge = flush_phase(b, edge, name, int(value), k, others)

    # Traffic under the final settings
    latency = b.regs["LATENCY"]
    span = cfg.get("traffic", 2000)
    b.random_hits(start, edge + span, cfg.get("rate_scale", 0.3))
    poisson_triggers(b, edge + 1, edge + span - latency, cfg.get("trigger_rate", params.TRIGGER_RATE))
    edge = max(after_events(b), edge + span + COUNT_SETTLE)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"])


def storm_pulses(b, first, crossings, hole=None):
    """Every pixel of the matrix high for one edge in every other crossing,
    none in the hole (lo, hi) around a reset."""
    for k in range(0, crossings, 2):
        if hole and hole[0] <= first + k <= hole[1]:
            continue
        for col in range(b.geometry.cols):
            for row in range(b.geometry.rows):
                b.pulse(first + k, col, row, 1)
                b.access.append((first + k, col, row))
    return first + crossings - 1


def case_storm(b):
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    holdoff = b.regs["STORM_HOLDOFF"]
    rate = cfg.get("rate_scale", 0.5)
    span = cfg.get("crossings", 4000)
    reset = cfg.get("reset")
    storm_crossings = cfg.get("storm_crossings", 20)
    window = b.regs["WINDOW"]

    # Storm in the middle of Poisson traffic, with a reset of one domain. No
    # background hit comes within a latency of the storm, so its regions
    # certainly fill and the crossings that drop are known.
    s = start + span // 3
    b.quiet.append((s - latency - 60, s - 1))
    band = None
    if reset == "bx":
        n, length = s + cfg.get("reset_at", 8), cfg.get("reset_edges", 3)
        end = b.reset_bx(n, length)
        band = (n - 12, end + 24)

        # The reset clears the status pipeline, so crossings up to STATUS_LAT
        # before it may go uncounted. The storm leaves them out.
        last = storm_pulses(b, s, storm_crossings, (n - STATUS_LAT - 3, end + 5))

        # A pulse in the first cycle after the reset is ignored
        b.access.append((end, b.geometry.cols - 1, 1))
        b.pulse(end, b.geometry.cols - 1, 1, 1)
    elif reset == "per":
        last = storm_pulses(b, s, storm_crossings)
        n, length = s + cfg.get("reset_at", 36), cfg.get("reset_edges", 20)
        while (n + length - STREAM_START) % params.NIBBLES:
            n += 1
    else:
        last = storm_pulses(b, s, storm_crossings)
    last_high = last - 1
    periodic_bcr(b, start, n - 100 if reset == "per" else start + span + latency)

    # Triggers on storm, holdoff, drop and recovered crossings, then 1 MHz.
    # Crossings decided close to a matrix reset are left out, because their
    # storm flag may or may not be collected.
    def allowed(x):
        if band and (band[0] <= x <= band[1] or band[0] <= x + latency <= band[1]):
            return False
        if reset == "per":
            return x + window + latency + b.drain < n
        return True

    directed = [s - 3, s, s + 1, s + 16, last_high, last_high + holdoff,
                last_high + holdoff + 1, last_high + holdoff + 4, last_high + latency // 2,
                last_high + latency - 2, last_high + latency + 1, last_high + latency + 3]
    for k, x in enumerate(directed):
        if not allowed(x):
            continue
        if x > last_high + holdoff:
            cluster(b, x, (5 * k) % (b.geometry.cols - 1), (3 * k) % (b.geometry.rows - 1))
        b.trigger(x, required=False)
    if reset != "per":
        b.recovery = last_high + max(latency, holdoff) + 1
    taken = {t.crossing for t in b.triggers}
    last_trigger = start + span
    if reset == "per":
        last_trigger = n - 1
    for x in stimulus.draw_trigger_crossings(b.rng, start + 1, last_trigger,
                                             cfg.get("trigger_rate", params.TRIGGER_RATE)):
        if allowed(x) and all(abs(x - y) > 1 for y in taken):
            b.trigger(x, required=False)

    if reset == "per":
        # A trigger symbol in the first cycle after the reset must not act,
        # then relock, settings and a trigger for a crossing before the reset
        end = b.reset_per(n, length)
        slot = b.stream.slot_at(end)
        if not b.stream.free(slot):
            raise CaseError("first slot after the periphery reset is a sync slot")
        b.stream.slots[slot] = (command.trigger(0xF, 63), ("ignored trigger",))
        b.write(b.lock_edge, "WINDOW", cfg["registers"]["WINDOW"])
        act = b.write(b.lock_edge, "SPACING", cfg["registers"]["SPACING"])
        b.trigger(n - 6)
        edge = b.bcr(act + 8)
        # LATENCY keeps its reset value, so no flush meets the trigger above
        for name, value in cfg["registers"].items():
            if name not in ("WINDOW", "SPACING", "LATENCY"):
                edge = b.write(edge, name, int(value))
        after = max(edge, b.bcr_edges[-1]) + 2 * POINT_MARGIN
        for k, x in enumerate((n + 3, end - 1, end + 1, end + 4, end + 6)):
            b.pulse(x, 1 + 3 * k, 2 + 2 * k, 2 + k)
        b.random_hits(start, after + span // 2, rate)
        poisson_triggers(b, after + 1, after + span // 2, cfg.get("trigger_rate", params.TRIGGER_RATE))
    else:
        b.random_hits(start, start + span, rate)

    edge = after_events(b)
    names = ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "STORMS", "HOT_REGIONS",
             "STUCK_REGIONS", "BUDGET_USED", "DROP_ALIAS", "DROP_PURGE", "EVENTS"]
    if not reset:
        names.append("DROP_FLUSH")
    counter_reads(b, edge, names)


def slice_entries(b, x, density):
    """At most one region of every DC slice of every core hit in crossing x,
    so the entries of x reach the limits in a known order."""
    rng = b.rng
    for dc in range(b.geometry.dcs):
        for crow in range(b.geometry.n_crow):
            if rng.random() >= density:
                continue
            region_row = 4 * crow + int(rng.integers(4))
            pixels = int(rng.integers(1, 16))
            for p in range(4):
                if pixels >> p & 1:
                    b.pulse(x, 2 * dc + p % 2, 2 * region_row + p // 2, int(rng.integers(1, 15)))


def case_limits(b):
    start = preamble(b)
    cfg = b.case
    window = b.regs["WINDOW"]
    x = start + 40
    for k in range(cfg.get("events", 40)):
        x = b.free_crossing(x)
        for f in range(window):
            slice_entries(b, x + f, cfg.get("density", 0.7) if k % 4 else 0.1)
        b.trigger(x)
        x += window + cfg.get("gap", 30)
    edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "TRUNCATED",
                            "EVENTS"])


def pixcfg_rdata(pixel, auto=True):
    """PIXCFG_RDATA of a region read back, valid, with the auto-mask bit of
    the pixel set when auto is true."""
    bit = pixel[0] % 2 + 2 * (pixel[1] % 2)
    return 1 << 31 | int(auto) << (8 + bit)


def guard_block(kind, dc, region_row, flag):
    value = kind << 52 | dc << 28 | region_row << 20 | flag << 18
    return ("ERR", value, 0xF << 52 | 0xFF << 28 | 0xFF << 20 | 0x3 << 18)


def hot_pixel(b, pixel, pulses, others=()):
    """Pulses of a hot pixel, counted with the hits of its region at the
    crossings in others. Every hit up to the one that reaches RATE_THR must
    be decided in the guard window that b.guard_on opened, so the region
    counts them all, and that hit masks the pixels of its entry at its
    decision. Returns the crossing of that hit."""
    if b.guard_window is None:
        raise CaseError(f"the hot pixel {pixel} needs a guard window opened from GUARD_WINDOW 0")
    total = 0
    counted = []
    for crossing in sorted(list(pulses) + list(others)):
        total += 1
        counted.append(crossing)
        if total >= b.regs["RATE_THR"]:
            decided = crossing
            break
    else:
        raise CaseError(f"the hot pixel {pixel} never reaches RATE_THR")
    if decided not in pulses or decided in others:
        raise CaseError(f"the entry that reaches RATE_THR is not the hot pixel's {pixel} alone")
    lo, hi = b.guard_window
    if counted[0] + b.regs["LATENCY"] - 2 < lo or decided + b.regs["LATENCY"] + 3 > hi:
        raise CaseError(f"the hits of the hot pixel {pixel} are not all decided in one guard window {lo}..{hi}")
    lands = decided + b.regs["LATENCY"]
    b.set_mask(lands - 2, lands + 3, pixel[0], pixel[1], True)
    _, quiet_lo, quiet_hi = b.mask_sets[-1]
    for c in pulses:
        if not quiet_lo - 3 <= c <= quiet_hi:
            b.pulse(c, *pixel, 2)
    return decided


def case_noisy_stuck(b):
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]

    # Hot pixel and a neighbour in its region, counted in the window that
    # opens at a write from GUARD_WINDOW 0
    on = b.guard_on(start, cfg.get("hot_window", 0xFFFF))
    hot = tuple(cfg.get("hot_pixel", (5, 6)))
    neighbour = (hot[0] ^ 1, hot[1])
    region = b.geometry.region(*hot)
    period = cfg.get("hot_period", 20)
    t0 = b.free_crossing(on + 2 * POINT_MARGIN + 40)
    hot_pulses = [t0 + period * k for k in range(cfg.get("hot_pulses", 40))]
    neighbour_pulses = [t0 + 7, t0 + 150, t0 + 260]
    decided = hot_pixel(b, hot, hot_pulses, neighbour_pulses)
    lands = decided + latency
    for c in neighbour_pulses + [lands + 40, lands + 90]:
        b.pulse(c, *neighbour, 3)
    for c in [t0, decided, lands + 30, lands + 40, lands + 70,
              lands + 90]:
        c = b.free_crossing(c)
        b.trigger(c)
    b.blocks.append(guard_block(ERR_HOT, region[0], region[1], FLAG_HOT))
    b.expected_hot = (region,)
    edge = b.pixcfg(lands + 120, PCFG_READ, dc=region[0], row=region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", pixcfg_rdata(hot))

    # Stuck pixel, found at two window strobes with no low level between.
    # The window is turned off first, so the short one starts at its write.
    window = cfg.get("stuck_window", 64)
    edge = b.write(edge, "GUARD_WINDOW", 0)
    edge = b.write(edge, "GUARD_WINDOW", window)
    stuck = tuple(cfg.get("stuck_pixel", (11, 2)))
    stuck_region = b.geometry.region(*stuck)
    other = (stuck[0], stuck[1] ^ 1)
    s0 = b.free_crossing(edge + 2 * POINT_MARGIN)
    b.set_mask(s0 + window - 2, s0 + 2 * window + 4, stuck[0], stuck[1], True)
    _, _, held_hi = b.mask_sets[-1]
    b.held_pulse(s0, *stuck, held_hi + 40 - s0)
    b.trigger(s0)
    for k, c in enumerate((s0 + 30, held_hi + 10, held_hi + 60, held_hi + 120)):
        b.pulse(c, *other, 2 + k)
        b.pulse(c + 3, *stuck, 2)
        b.trigger(b.free_crossing(c))
    b.blocks.append(guard_block(ERR_STUCK, stuck_region[0], stuck_region[1], FLAG_STUCK))
    b.expected_stuck = (stuck_region,)

    # A budget of two is used up by the stuck region, after its own block
    budget = b.regs.get("AUTOMASK_BUDGET", 32)
    if budget < 2:
        raise CaseError("both regions must be auto-masked, so AUTOMASK_BUDGET is at least 2")
    if budget == 2:
        b.blocks.append(("ERR", ERR_BUDGET << 52 | budget << 28, 0xF << 52 | 0xFF << 28))
    edge = b.pixcfg(held_hi + 160, PCFG_READ, dc=stuck_region[0], row=stuck_region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", pixcfg_rdata(stuck))

    # Sparse background away from both regions
    end = after_events(b)
    for r in (region, stuck_region):
        for p in range(4):
            b.reserved.append(((2 * r[0] + p % 2, 2 * r[1] + p // 2), start, end))
    b.random_hits(start, end - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.1))
    edge = counter_reads(b, max(edge, end), ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL",
                                             "HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"])

    # Status blocks in the quiet tail. Their number depends on the phase of
    # the period, and every one carries the final counts.
    period = cfg.get("status_period", 100)
    edge = b.write(edge, "STATUS_PERIOD", period)
    b.write(edge + 4 * period, "STATUS_PERIOD", 0)
    b.blocks.append(("STAT+", lambda b, edge=edge: (_hits_since_reset(b, edge) & 0xFFFF) << 24 | 2,
                     0xFFFF << 24 | 0xFFFF << 8 | 0xFF))


def case_clear_hold(b):
    """Two hot regions of one double column, the upper one flagged offset
    crossings after the lower one is taken. An offset of CLR_HOLD flags it
    as the hold of the double column ends. Each region must be counted and
    reported once, and each hot pixel masked."""
    start = preamble(b)
    cfg = b.case
    on = b.guard_on(start, cfg.get("hot_window", 0xFFFF))
    offset = CLR_HOLD + cfg.get("offset", 0)
    lower = tuple(cfg.get("lower_pixel", (4, 2)))
    upper = tuple(cfg.get("upper_pixel", (4, 10)))
    if lower[0] // 2 != upper[0] // 2 or lower[1] // 2 >= upper[1] // 2:
        raise CaseError("the two pixels must be in one double column, the lower one first")
    period = cfg.get("hot_period", 24)
    t0 = b.free_crossing(on + 2 * POINT_MARGIN + 40)
    count = b.regs["RATE_THR"] + 4
    hot_pixel(b, lower, [t0 + period * k for k in range(count)])
    hot_pixel(b, upper, [t0 + offset + period * k for k in range(count)])
    edge = t0 + period * count + b.regs["LATENCY"] + 4 * POINT_MARGIN
    for pixel in (lower, upper):
        region = b.geometry.region(*pixel)
        b.blocks.append(guard_block(ERR_HOT, region[0], region[1], FLAG_HOT))
        edge = b.pixcfg(edge, PCFG_READ, dc=region[0], row=region[1])
        edge = b.read(edge + 8, "PIXCFG_RDATA", pixcfg_rdata(pixel))
    b.expected_hot = (b.geometry.region(*lower), b.geometry.region(*upper))
    counter_reads(b, edge, ["HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"])


def case_guard_off(b):
    """Rate guard off at GUARD_WINDOW 0: a pixel hit every period crossings
    far past RATE_THR, a pixel held high for many would-be windows and
    background in every other region, none flagged or auto-masked. Then a
    write of a short window from 0, and a second pixel of the first one's
    region that reaches RATE_THR in the window the write opens."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    rate_thr = b.regs["RATE_THR"]
    if b.regs.get("GUARD_WINDOW") != 0 or not rate_thr:
        raise CaseError("the case needs GUARD_WINDOW 0 and RATE_THR above 0")
    period = cfg.get("hot_period", 15)

    # Hot pixel with the guard off, every hit triggered
    hot = tuple(cfg.get("hot_pixel", (5, 6)))
    region = b.geometry.region(*hot)
    crossing = b.free_crossing(start + 40)
    off_pulses = []
    for _ in range(cfg.get("off_pulses", 4 * rate_thr)):
        off_pulses.append(crossing)
        b.pulse(crossing, *hot, 1)
        b.trigger(crossing)
        crossing = b.free_crossing(crossing + period)

    # Pixel held high, then one short pulse to show it is not masked
    held = tuple(cfg.get("held_pixel", (11, 2)))
    held_region = b.geometry.region(*held)
    length = cfg.get("held_length", 1000)
    h0 = b.free_crossing(off_pulses[0] + 5)
    b.pulse(h0, *held, length)
    b.trigger(h0)
    h1 = b.free_crossing(h0 + length + 40)
    b.pulse(h1, *held, 3)
    b.trigger(h1)

    # Background everywhere else while the guard is off
    off_end = max(off_pulses[-1], h1)
    end = off_end + latency + COUNT_SETTLE
    for r in (region, held_region):
        for p in range(4):
            b.reserved.append(((2 * r[0] + p % 2, 2 * r[1] + p // 2), start, 1 << 40))
    b.random_hits(start, off_end, cfg.get("rate_scale", 1.0))

    # Nothing flagged, counted or masked
    edge = end
    for name in ("HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"):
        edge = b.read(edge, name, 0)
    for r in (region, held_region):
        edge = b.pixcfg(edge, PCFG_READ, dc=r[0], row=r[1])
        edge = b.read(edge + 8, "PIXCFG_RDATA", 1 << 31)

    # Guard on again. The second pixel takes the region to exactly RATE_THR
    # from the first decision that certainly counts in the new window, so
    # a count carried from the time off or a window that starts late
    # leaves it unflagged. Its later hits, one per window, are masked.
    window = cfg.get("window", 128)
    b.guard_on(edge, window)
    first, _ = b.guard_window
    second = (hot[0] ^ 1, hot[1])
    crossing = b.free_crossing(first - latency + 2)
    on_pulses = []
    for _ in range(rate_thr):
        on_pulses.append(crossing)
        crossing = b.free_crossing(crossing + period)
    crossing = b.free_crossing(on_pulses[-1] + latency + 2 * QUIET_MARGIN + 8)
    for _ in range(cfg.get("masked_pulses", 3)):
        on_pulses.append(crossing)
        crossing = b.free_crossing(crossing + window + period)
    hot_pixel(b, second, on_pulses)
    for c in on_pulses:
        b.trigger(c)
    b.blocks.append(guard_block(ERR_HOT, region[0], region[1], FLAG_HOT))
    b.expected_hot = (region,)
    edge = on_pulses[-1] + latency + COUNT_SETTLE
    edge = b.pixcfg(edge, PCFG_READ, dc=region[0], row=region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", pixcfg_rdata(second))
    counter_reads(b, edge, ["HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"])


def restart_start(b, first, write_off):
    """First edge n of a periphery reset whose pin is low for two edges, from
    which a GUARD_WINDOW write acts exactly write_off edges after its end e
    and the next one a frame later, with no sync slot in either frame."""
    frame = len(command.write_frame(ADDRESS["GUARD_WINDOW"], 0))
    n = first
    while True:
        n += 1
        e = n + held_length(n, 2) - 1
        last = e + write_off - REG_SETTLE
        slot, nibble = divmod(last - STREAM_START, params.NIBBLES)
        if nibble == params.NIBBLES - 1 and not any(b.stream.is_sync_slot(s)
                                                    for s in range(slot - frame + 1, slot + frame + 1)):
            return n


def case_guard_restart(b):
    """A pixel high across the window strobe that restarts the windows after
    a periphery reset, or after a write of GUARD_WINDOW from 0, for far
    fewer crossings than a window. The restart ends no window, so nothing
    is flagged stuck, and later hits of the pixel are sent. With stuck set,
    the pixel rises while the window is off and stays high for more than
    one window after the restart, so the check armed at the restart flags
    it at the next strobe. Offsets count from the end e of a periphery reset
    whose pin is low for two edges."""
    cfg = b.case
    kind = cfg["restart"]
    for name, value in cfg.get("registers", {}).items():
        if value != GUARD_RESET[name]:
            raise CaseError(f"{name} keeps its reset value {GUARD_RESET[name]} in this case")
    if kind not in ("reset", "write"):
        raise CaseError(f"restart {kind} is neither reset nor write")
    pixel = tuple(cfg.get("pixel", (5, 6)))
    region = b.geometry.region(*pixel)
    high = cfg["pulse_start"]
    length = cfg["pulse_length"]
    write_off, write_on = cfg.get("write_at", (4140, 4176))
    window = cfg.get("window", GUARD_RESET["GUARD_WINDOW"])
    stuck = cfg.get("stuck", False)
    if kind == "reset" and (stuck or "window" in cfg):
        raise CaseError("window and stuck need the restart by a write")

    # Periphery reset, relock and the guard settings in force
    n = restart_start(b, b.lock_edge + 4 * QUIET_MARGIN, write_off)
    e = b.reset_per(n, 2) - 1
    edge = b.bcr(b.lock_edge)
    for name, value in GUARD_RESET.items():
        edge = b.read(edge, name, value)
    if edge + 4 * QUIET_MARGIN > e + min(high, write_off) - REG_SETTLE:
        raise CaseError("the relock and reads run into the pulse")

    # Pixel high across a strobe and the restart that follows it
    pulse_end = e + high + length - 1
    if stuck:
        restart = e + write_on - REG_SETTLE
        if not e + write_off < e + high < restart:
            raise CaseError("the stuck pixel must rise while the window is off")
        if pulse_end >= restart + 2 * window - POINT_MARGIN:
            raise CaseError("the stuck pixel must fall before the second strobe after the restart")
        b.set_mask(restart + window - POINT_MARGIN, e + write_on + window + POINT_MARGIN, *pixel, True)
        b.held_pulse(e + high, *pixel, length)
        b.blocks.append(guard_block(ERR_STUCK, region[0], region[1], FLAG_STUCK))
        b.expected_stuck = (region,)
    else:
        b.pulse(e + high, *pixel, length)
    if kind == "reset":
        b.reset_per(e + cfg.get("reset_at", 4103), 1)
    else:
        frame = len(command.write_frame(ADDRESS["GUARD_WINDOW"], 0))
        for offset, value in ((write_off, 0), (write_on, window)):
            act = b.write(e + offset - REG_SETTLE - params.NIBBLES * frame + 1, "GUARD_WINDOW", value)
            if act != e + offset:
                raise CaseError(f"GUARD_WINDOW write of {value} acts at e + {act - e}, not e + {offset}")

    # A later hit of the pixel is sent, nothing is flagged or auto-masked,
    # and one more hit is sent after the reads. A stuck pixel loses both.
    after = b.free_crossing(pulse_end + 20)
    b.pulse(after, *pixel, 3)
    b.trigger(after)
    edge = max(b.lock_edge, pulse_end) + cfg.get("settle", 200)
    edge = counter_reads(b, edge, ["HOT_REGIONS", "STUCK_REGIONS", "BUDGET_USED"])
    if kind == "write":
        edge = b.read(edge, "GUARD_WINDOW", window)
    edge = b.pixcfg(edge, PCFG_READ, dc=region[0], row=region[1])
    edge = b.read(edge + 8, "PIXCFG_RDATA", pixcfg_rdata(pixel, stuck))
    last = b.free_crossing(edge + 20)
    b.pulse(last, *pixel, 4)
    b.trigger(last)


def case_timeout(b):
    """Overlapping windows over long sweeps with a short EVB_TIMEOUT. Which
    sweeps time out depends on readout timing, so every accepted event may
    lose hits to a purge, and an event without the timeout flag must hold
    every hit, including those shared with a timed-out neighbour."""
    start = preamble(b)
    cfg = b.case
    window = b.regs["WINDOW"]
    edge = start
    # EVB_TIMEOUT changes between groups, while no event is in flight, so
    # that some groups time out on the first tag only
    timeouts = cfg.get("timeouts", [b.regs["EVB_TIMEOUT"]])
    for group in range(cfg.get("groups", 10)):
        edge = b.write(edge, "EVB_TIMEOUT", timeouts[group % len(timeouts)])
        x = crossing_after_sync(b, trigger_edge(b, edge + 20))
        b.random_hits(x - 2, x + 2 * window + 2, cfg.get("rate_scale", 8.0))
        dc = group % b.geometry.dcs
        for region_row in range(b.geometry.rows // 2):
            p = region_row % 4
            b.pulse(x + 1, 2 * dc + p % 2, 2 * region_row + p // 2, 1 + region_row % 5)
        for k in range(window + 1):
            b.trigger(x + k)
        edge = after_events(b)
    b.loss_everywhere = ("timeout",)
    b.relations += [f"CHECK EQ 0 +R{ADDRESS['TIMEOUTS']:04x} -Ftimeout",
                    f"CHECK EQ 0 +R{ADDRESS['DROP_PURGE']:04x} -Stimeout",
                    "CHECK GE 1 +Stimeout",
                    "CHECK GE 1 +Ntimeout"]
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "EVENTS",
                            "TIMEOUTS", "DROP_PURGE"])


def case_sweep_lag(b):
    """A storm on core column 0 triggered at every crossing with window 8.
    Its drain sweeps hold the sweeps of later tags back by more than 512
    crossings, while core column 1 takes hits 512 crossings apart in one
    region, both triggered. Each must be read by its own tag only."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    holdoff = b.regs["STORM_HOLDOFF"]
    window = b.regs["WINDOW"]
    half = b.geometry.cols // 2

    # Storm on the left half, one trigger per crossing across it
    s = b.free_crossing(start + 100)
    length = cfg.get("storm_crossings", 20)
    for k in range(0, length, 2):
        for col in range(half):
            for row in range(b.geometry.rows):
                b.pulse(s + k, col, row, 1)
    storm_end = s + length - 2 + holdoff
    for x in range(s - window + 1, s + length):
        b.trigger(x, required=False)

    # Hits of one right-half region 512 crossings apart, all triggered, and
    # an untriggered hit of the same region at the same timestamp
    lag = [b.free_crossing(storm_end + window + 20 + 9 * k) for k in range(cfg.get("pairs", 4))]
    for k, x in enumerate(lag):
        col, row = half + 2 * k, 2 * k
        b.pulse(x, col, row, 3 + k)
        b.pulse(x, col + 1, row + 1, 2)
        b.trigger(x)
        later = b.free_crossing(x + 512)
        if later != x + 512:
            raise CaseError(f"no trigger slot for crossing {x + 512}")
        b.pulse(later, col + 1, row, 4)
        b.trigger(later)
        b.pulse(x + 1024, col, row + 1, 5)

    # Sparse 1 MHz traffic on the right half
    last = lag[-1] + 1024 + latency
    for x in stimulus.draw_trigger_crossings(b.rng, storm_end + window + 60, last,
                                             cfg.get("trigger_rate", 0.01)):
        if all(abs(x - t.crossing) > window for t in b.triggers):
            b.trigger(x, required=False)
    end = after_events(b)
    for col in range(half):
        for row in range(b.geometry.rows):
            b.reserved.append(((col, row), s - 40, end))
    for k in range(len(lag)):
        for col in (half + 2 * k, half + 2 * k + 1):
            for row in (2 * k, 2 * k + 1):
                b.reserved.append(((col, row), lag[0] - 40, end))
    b.random_hits(start, last, cfg.get("rate_scale", 0.5))
    counter_reads(b, end, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "DROP_ALIAS",
                           "DROP_PURGE", "DROP_FLUSH", "STORMS", "EVENTS"])


def case_lanes_reset_bx(b):
    """Large window-8 events, each followed by a matrix reset at a different
    distance, so that the reset finds one event in its sweeps, one on the
    lanes and one already sent. Events that may be in flight at the reset
    may lose hits, and then carry hist_lost."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    window = b.regs["WINDOW"]
    length = cfg.get("reset_edges", 2)
    edge = start + 40
    for delay in cfg.get("reset_delays", (5, 15, 25, 35, 50)):
        x = b.free_crossing(edge)
        for f in range(window):
            slice_entries(b, x + f, cfg.get("density", 1.0))
        b.trigger(x)
        n = x + latency + window + delay
        end = b.reset_bx(n, length)

        # A trigger after the reset for a crossing before it, and a pulse in
        # the first cycle after it, which is ignored
        b.trigger(b.free_crossing(n - 60))
        b.access.append((end, 2 * b.geometry.dcs - 1, 0))
        b.pulse(end, 2 * b.geometry.dcs - 1, 0, 1)
        after = end + params.BX_RESET_EDGES + POINT_MARGIN + QUIET_MARGIN + 1
        y = b.free_crossing(after + 4)
        cluster(b, y, 6, 6)
        b.trigger(y)
        edge = after_events(b)
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "EVENTS"])


def case_bcr_burst(b):
    """BCR symbols in up to every free slot around triggered crossings, so
    four or more BCRs fall within one latency of each trigger, and BCRs on
    the triggered crossing itself."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    edge = start + 40
    for group, density in enumerate(cfg.get("densities", (0.3, 0.6, 1.0, 1.0, 0.5))):
        # A BCR whose first nibble is on the first triggered crossing
        slot = b.stream.slot_at(edge + latency)
        while not (b.stream.free(slot) and b.trigger_slot_free(b.stream.edge(slot))):
            slot += 1
        first = b.stream.edge(slot)
        crossings = [first] + [b.free_crossing(first + 5 + 9 * k) for k in range(cfg.get("triggers", 6))]
        for k, x in enumerate(crossings):
            col = (3 * k + group) % (b.geometry.cols - 1)
            cluster(b, x, col, (5 * k + 2 * group) % (b.geometry.rows - 1))
            b.trigger(x)
        b.bcr(first)
        for slot in range(b.stream.slot_at(first - latency // 2), b.stream.slot_at(crossings[-1] + latency)):
            if b.stream.free(slot) and b.rng.random() < density:
                b.bcr(b.stream.edge(slot))
        edge = after_events(b)
    for trig in b.triggers:
        between = [e for e in b.bcr_edges if trig.crossing < e <= trig.arrival]
        if len(between) < 4:
            raise CaseError(f"trigger of crossing {trig.crossing} sees {len(between)} BCRs in its latency")
    b.notes.append(f"fewest BCRs between a crossing and its trigger: "
                   f"{min(sum(t.crossing < e <= t.arrival for e in b.bcr_edges) for t in b.triggers)}")
    b.random_hits(start, edge - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.3))
    counter_reads(b, edge, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL", "BCID_ERR"])


def flip(nibbles, index, mask):
    edge, value = nibbles[index]
    nibbles[index] = (edge, value ^ mask)


def case_cmd_errors(b):
    """Bit errors at the specification's rate, a lost and a repeated nibble
    and a burst over two syncs on the command input. The decoder model of
    the command document decides which symbols act, and the testbench plays
    the corrupted nibbles."""
    start = preamble(b)
    cfg = b.case
    rng = b.rng
    span = cfg.get("crossings", 20000)
    window_lo, window_hi = start + 100, start + 100 + span
    interval = params.SYNC_INTERVAL * params.NIBBLES

    # Poisson triggers, and every other slot around the burst
    poisson_triggers(b, window_lo - b.regs["LATENCY"], window_hi - b.regs["LATENCY"],
                     cfg.get("trigger_rate", params.TRIGGER_RATE))
    burst_slot = b.stream.slot_at(window_lo + int(0.75 * span))
    while not b.stream.is_sync_slot(burst_slot):
        burst_slot += 1
    dense_lo = b.stream.edge(burst_slot) - interval // 4
    dense_hi = b.stream.edge(burst_slot) + 4 * interval
    for slot in range(b.stream.slot_at(dense_lo), b.stream.slot_at(dense_hi), 2):
        edge = b.stream.edge(slot)
        if b.stream.free(slot):
            b.trigger(edge - b.regs["LATENCY"] + params.DEC_PIPE, required=False)
    b.random_hits(start, window_hi + 200, cfg.get("rate_scale", 0.3))

    # Frames that must not act: a write with a bad CRC, one with a flipped bit
    edge = window_hi + 100
    symbols = command.write_frame(ADDRESS["SPACING"], 7)
    symbols[-1] = command.data_byte((command.data_of(symbols[-1]) & 0xFF) ^ 0x01)
    _, last = b.frame(edge, symbols, ("bad crc",))
    symbols = command.write_frame(ADDRESS["SPACING"], 5)
    symbols[3] ^= 0x0100
    _, last = b.frame(last + 1, symbols, ("flipped data",))
    reads_from = last + 1
    edge = b.read(reads_from, "SPACING", b.regs["SPACING"])
    names = ["CMD_INVALID", "CMD_CRC", "CMD_MALFORMED", "CMD_LOCK_LOSS", "CMD_UNLOCKED", "CMD_STATUS",
             "BCID_ERR", "TRIG_RECEIVED", "TRIG_ACCEPTED", "HITS_ACCEPTED", "DROP_FULL"]
    end = after_events(b)
    for name in names:
        end = b.read(max(end, edge), name, lambda b, e, name=name: b.decoder_counts[name]
                     if name in b.decoder_counts else COUNTERS[name](b, e))

    # Corrupt the clean stream
    clean = list(b.stream.nibble_stream(b.sync_end()))
    first_edge = clean[0][0]
    nibbles = list(clean)
    flips = 0
    for i, (e, _) in enumerate(nibbles):
        if window_lo <= e < window_hi:
            for bit in range(4):
                if rng.random() < cfg.get("ber", 1e-4):
                    flip(nibbles, i, 1 << bit)
                    flips += 1

    # Burst over two consecutive syncs
    for k in range(2):
        sync_first = b.stream.edge(burst_slot + k * params.SYNC_INTERVAL) - first_edge
        flip(nibbles, sync_first + 1, 0b0110)
        flip(nibbles, sync_first + 2, 0b1000)

    # A lost nibble, then a repeated one, each in an idle stretch
    values = [v for _, v in nibbles]
    for kind, at in (("drop", 0.25), ("repeat", 0.5)):
        slot = b.stream.slot_at(window_lo + int(at * span))
        while any(s in b.stream.slots for s in range(slot - 2, slot + 34)):
            slot += 1
        index = b.stream.edge(slot, 1) - first_edge
        if kind == "drop":
            del values[index]
            values.append(values[-4])
        else:
            values.insert(index, values[index])
            del values[-1]
        b.notes.append(f"nibble {kind} at edge {first_edge + index}")
    nibbles = [(first_edge + i, v) for i, v in enumerate(values)]
    b.notes.append(f"{flips} random bit flips in edges {window_lo}..{window_hi}")
    b.nibble_override = nibbles

    # Decoder model, from the reset release with zero nibbles
    decoder, keep = run_decoder(b, reads_from)
    b.decoder_counts = {"CMD_INVALID": decoder.snapshot["invalid"], "CMD_CRC": decoder.snapshot["crc"],
                        "CMD_MALFORMED": decoder.snapshot["malformed"],
                        "CMD_LOCK_LOSS": decoder.snapshot["lock_loss"],
                        "CMD_UNLOCKED": decoder.snapshot["unlocked"], "CMD_STATUS": 1}
    for loss in decoder.losses:
        relock = min((lock for lock in decoder.locks if lock > loss), default=None)
        if relock is None or relock - loss > 2 * interval:
            raise CaseError(f"the decoder model does not relock within two intervals of {loss}")
        b.notes.append(f"lock lost at edge {loss}, regained at {relock}")
    if decoder.snapshot["lock_loss"] < 3:
        raise CaseError("the stream gives fewer than three lock losses and moves")
    b.notes.append(f"decoder counts {decoder.snapshot}")

    # What acted: triggers, BCR and ECR from the model, frames as placed
    placed = []
    for slot, (_, what) in sorted(b.stream.slots.items()):
        if not placed or placed[-1][1] is not what:
            placed.append((b.stream.edge(slot), what))
    triggers = decoded_triggers(b, decoder)
    bcrs, ecrs, frames = [], [], []
    for first, kind, detail in decoder.acted:
        if kind == "bcr":
            bcrs.append(first)
        elif kind == "ecr":
            ecrs.append(first)
        elif kind in ("write", "read"):
            frames.append((kind, detail[0], detail[1]))
        elif kind == "cal":
            raise CaseError(f"a calibration symbol acts at edge {first}")

    timed = bcid_blocks(decoder, keep)
    mismatches = len(timed)
    timed += slip_reports(b, decoder)
    b.blocks += [block for _, _, block in sorted(timed, key=lambda t: t[:2])]
    b.decoder_counts["BCID_ERR"] = mismatches
    b.notes.append(f"{mismatches} BCID mismatches at sync")
    expected_frames = [(what[0] if what[0] in ("write", "read") else "write",
                        ADDRESS[what[1]] if what[0] in ("write", "read") else ADDRESS["PIXCFG"],
                        what[2] if what[0] == "write" else None)
                       for _, what in placed if what[0] in ("write", "read", "pixcfg")]
    if frames != expected_frames:
        raise CaseError(f"frames acted differ from those placed: {frames[:6]} against {expected_frames[:6]}")
    if bcrs != b.bcr_edges or ecrs != b.ecr_edges:
        raise CaseError("a BCR or ECR is lost or made by the errors")
    lost = len(b.triggers) - len(triggers)
    b.notes.append(f"{len(triggers)} of {len(b.triggers)} triggers act")
    if lost <= 0:
        raise CaseError("no trigger is lost to the errors")
    b.triggers = triggers


def run_decoder(b, snapshot_at=None):
    """Decoder model over the played stream. Returns it and the edge of K."""
    played, keep = b.played_nibbles()
    decoder = command.Decoder().run(played, snapshot_at=snapshot_at)
    b.decoder_run = True
    late = [slip for slip in decoder.slips if slip["edge"] >= keep]
    if late:
        raise CaseError(f"the decoder model loses or moves its lock in the kept stream at {late[0]['edge']}")
    return decoder, keep


def refuse_unpredicted_slips(b):
    """Decoder model over the stream of a case that did not run it."""
    if b.decoder_run:
        return
    slips = run_decoder(b)[0].slips
    if slips:
        raise CaseError(f"the command stream gives a slip report at edge {slips[0]['edge']}, "
                        f"which the case does not predict")


def bcid_blocks(decoder, keep):
    """BCID check of the guard on the syncs that acted: the phase of the
    first sync after the last BCR, compared at every later sync. Returns the
    BCID blocks with their time and kind for ordering. A mismatch in the
    kept stream after K would repeat to the end of the run."""
    bcr, recorded = None, None
    timed = []
    for first, kind, _ in decoder.acted:
        if kind == "bcr":
            bcr, recorded = first, None
        elif kind == "sync" and bcr is not None:
            phase = (first - bcr) % 128
            if recorded is None:
                recorded = phase
            elif phase != recorded:
                if first >= keep:
                    raise CaseError(f"the kept stream gives a BCID mismatch at every sync from {first}")
                timed.append((first + params.NIBBLES - 1, ERR_BCID,
                              ("ERR", ERR_BCID << 52 | recorded << 29 | phase << 22, 0xF << 52 | 0x3FFF << 22)))
    return timed


def decoded_triggers(b, decoder):
    """Triggers of the trigger symbols that the decoder model acted on."""
    triggers = []
    for first, kind, detail in decoder.acted:
        if kind != "trigger":
            continue
        pattern, trig_id = detail
        for bit in range(params.NIBBLES):
            if pattern >> bit & 1:
                arrival = first + bit
                latency = b.reg_at("LATENCY", arrival)
                triggers.append(Trigger(arrival=arrival, crossing=arrival - latency + params.DEC_PIPE,
                                        trig_id=trig_id, bit=bit, window=b.reg_at("WINDOW", arrival),
                                        spacing=b.reg_at("SPACING", arrival)))
    return triggers


def slip_reports(b, decoder):
    """CMD_SLIP block of every slip report (move, loss or held lock), with
    its time and kind for ordering, and the cmd_slip flag of the accepted
    events of its interval. An event cannot have been built before its last window
    crossing is decided and swept, at least 8 + 2 W crossings after its
    trigger, so the flag is certain for a trigger that close to the
    declaration and free otherwise, because the event may have left."""
    if not CMD_SLIP_REPORTS:
        return []
    timed = []
    for slip in decoder.slips:
        kinds = slip["kinds"]
        value = (ERR_CMD_SLIP << 52 | slip["span"] << 11 | int(slip["loss"]) << 10
                 | ("trig" in kinds) << 9 | ("cal" in kinds) << 8 | ("bcr" in kinds) << 7
                 | ("ecr" in kinds) << 6 | ("reg" in kinds) << 5 | int(slip["held"]) << 4)
        timed.append((slip["edge"], ERR_CMD_SLIP, ("ERR", value, 0xF << 52 | 0x1FF << 11 | 0x7F << 4)))

    def mark(b):
        for trig, event in b.pairs:
            symbol = trig.arrival - trig.bit
            slip = next((s for s in decoder.slips if s["first"] < symbol <= s["edge"]), None)
            if slip is None or not event.accepted:
                continue
            event.flags["cmd_slip"] = True
            if slip["edge"] + 2 - trig.arrival >= params.DEC_PIPE + 2 * trig.window:
                event.loss = tuple(event.loss) + ("cmd_slip",)
    b.after_run.append(mark)
    return timed


def slip_stream(b, lost_slot, repeat_slot=None):
    """Played stream with the second nibble of lost_slot lost and, when
    repeat_slot is given, that of repeat_slot sent twice. A net loss is
    padded at the end from the last symbol."""
    clean = list(b.stream.nibble_stream(b.sync_end()))
    first_edge = clean[0][0]
    values = [v for _, v in clean]
    lost = b.stream.edge(lost_slot, 1) - first_edge
    del values[lost]
    note = f"nibble lost at edge {first_edge + lost}"
    if repeat_slot is None:
        values.append(values[-4])
        b.nibble_shift = 1
    else:
        again = b.stream.edge(repeat_slot, 1) - first_edge
        values.insert(again, values[again])
        note += f", repeated at edge {first_edge + again}"
    b.nibble_override = [(first_edge + i, v) for i, v in enumerate(values)]
    b.notes.append(note)


def case_cmd_slip(b):
    """A lost nibble after a trigger symbol makes the misaligned window at
    the old alignment a trigger, which acts before the lock moves at the
    next sync slot. The move sends a CMD_SLIP block, and the events of the
    misaligned trigger carry the cmd_slip flag."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    interval = params.SYNC_INTERVAL

    # Trigger symbol in the last slots before a sync, idle behind it
    good = sync_slot_at(b, start + 2 * latency)
    symbol_slot = good + interval - cfg.get("before_sync", 2)
    pattern, trig_id = cfg.get("symbol", (3, 40))
    if any(s in b.stream.slots for s in range(good - 2, good + interval)):
        raise CaseError("the slip interval must hold no other command")
    b.stream.slots[symbol_slot] = (command.trigger(pattern, trig_id), ("misaligned", pattern, trig_id))

    # Clusters at every crossing the misaligned window may trigger
    first = b.stream.edge(symbol_slot) + 1
    for bit in range(params.NIBBLES):
        cluster(b, first + bit - latency + params.DEC_PIPE, 2 + 3 * bit, 2 + 2 * bit)

    # A later trigger after the move, with no flag
    after = b.free_crossing(b.stream.edge(good + interval + 4) - latency + params.DEC_PIPE)
    cluster(b, after, 8, 8)
    b.trigger(after)
    end = after_events(b)
    b.random_hits(start, end - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.05))

    # The move shifts the sync phase, so every later sync is a BCID mismatch
    # until a BCR records the new phase
    edge = b.bcr(end)
    edge = b.read(edge + params.SYNC_INTERVAL * params.NIBBLES, "CMD_LOCK_LOSS", 1)
    b.read(edge, "BCID_ERR", lambda b, edge: sum(t < edge - params.NIBBLES for t in b.bcid_times))

    # The stream with one nibble lost in the idle stretch before the symbol
    slip_stream(b, good + cfg.get("drop_after", 8))

    decoder, keep = run_decoder(b)
    moves = [s for s in decoder.slips if s["edge"] > b.stream.edge(good)]
    misaligned = [a for a in decoder.acted if a[1] == "trigger" and moves
                  and b.stream.edge(good) < a[0] < moves[0]["edge"]]
    if len(misaligned) != 1 or len(moves) != 1 or moves[0]["loss"]:
        raise CaseError(f"expected one misaligned trigger and one move, got {misaligned} and {moves}")
    b.notes.append(f"misaligned trigger {misaligned[0]}, move {moves[0]}")
    b.triggers = decoded_triggers(b, decoder)
    b.bcr_edges = [first for first, kind, _ in decoder.acted if kind == "bcr"]
    timed = bcid_blocks(decoder, keep)
    b.bcid_times = [t for t, _, _ in timed]
    timed += slip_reports(b, decoder)
    b.blocks += [block for _, _, block in sorted(timed, key=lambda t: t[:2])]


def case_cmd_slip_back(b):
    """A lost nibble and a repeated one in the same sync interval leave the
    lock where it was. A trigger symbol between them reads as another
    trigger at the old alignment and acts, and the idle windows around it
    are invalid, so the decoder sends a held report at the closing sync.
    The events of the triggers near that sync are still waiting and carry
    the cmd_slip flag, and those of the intervals before and after do not."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    interval = params.SYNC_INTERVAL

    good = sync_slot_at(b, start + 2 * latency) + interval
    if any(s in b.stream.slots for s in range(good - interval, good + 2 * interval)):
        raise CaseError("the slip interval and its neighbours must hold no other command")

    # Ordinary triggers before, in and after the interval
    def trigger_at(slot, bit):
        crossing = b.stream.edge(slot, bit) - latency + params.DEC_PIPE
        cluster(b, crossing, 2 + 2 * bit, 4 + 2 * bit)
        return b.trigger(crossing)

    for slot, bit in [(good - 6, 0), (good + 3, 1)] + [(good + k, bit) for k, bit in cfg["late"]] \
            + [(good + interval + 4, 2)]:
        trigger_at(slot, bit)

    # Trigger symbol to be read one nibble late, idle behind it
    drop, symbol_slot, repeat = (good + k for k in cfg["slots"])
    if not drop < symbol_slot < repeat < good + interval or any(
            s in b.stream.slots for s in range(drop - 1, repeat + 2)):
        raise CaseError("the drop, the symbol and the repeat must lie in an idle stretch of the interval")
    pattern, trig_id = cfg.get("symbol", (3, 40))
    b.stream.slots[symbol_slot] = (command.trigger(pattern, trig_id), ("misaligned", pattern, trig_id))
    first = b.stream.edge(symbol_slot)
    for bit in range(params.NIBBLES):
        cluster(b, first + bit - latency + params.DEC_PIPE, 8 + 2 * bit, 2 + 2 * bit)

    end = after_events(b)
    b.random_hits(start, end - 2 * COUNT_SETTLE, cfg.get("rate_scale", 0.05))
    reads_from = end
    for name in ("CMD_LOCK_LOSS", "CMD_INVALID", "CMD_MALFORMED", "BCID_ERR"):
        end = b.read(end, name, lambda b, e, name=name: b.decoder_counts[name])

    # The stream with the nibble lost and repeated
    slip_stream(b, drop, repeat)

    decoder, keep = run_decoder(b, reads_from)
    open_edge, close_edge = b.stream.edge(good), b.stream.edge(good + interval)
    misaligned = [a for a in decoder.acted if a[1] == "trigger" and b.stream.edge(drop) < a[0] < b.stream.edge(repeat)]
    held = [s for s in decoder.slips if s["held"]]
    if decoder.count["lock_loss"] or len(decoder.slips) != 1 or len(held) != 1:
        raise CaseError(f"expected one held report and no move, got {decoder.slips}")
    if len(misaligned) != 1 or held[0]["first"] != open_edge or held[0]["edge"] != close_edge + params.NIBBLES:
        raise CaseError(f"expected one misaligned trigger in the interval, got {misaligned} and {held}")
    b.notes.append(f"misaligned trigger {misaligned[0]}, held report {held[0]}")
    b.decoder_counts = {"CMD_LOCK_LOSS": decoder.snapshot["lock_loss"], "CMD_INVALID": decoder.snapshot["invalid"],
                        "CMD_MALFORMED": decoder.snapshot["malformed"]}
    b.notes.append(f"decoder counts {decoder.snapshot}")
    b.triggers = decoded_triggers(b, decoder)
    timed = bcid_blocks(decoder, keep)
    b.decoder_counts["BCID_ERR"] = len(timed)
    timed += slip_reports(b, decoder)
    b.blocks += [block for _, _, block in sorted(timed, key=lambda t: t[:2])]


def case_evq_overflow(b):
    """Window-8 triggers at every crossing hold the event builder on their
    sweeps, and the triggers after them, rejected for spacing, fill the
    event queue. Those that find it full are lost, and the next event kept
    carries their count. Triggers that may or may not find it full are
    optional events, and the counters close the balance."""
    start = preamble(b)
    cfg = b.case
    if b.regs["WINDOW"] != 8 or b.regs["SPACING"] != 1:
        raise CaseError("the sweep backlog needs WINDOW 8 and SPACING 1")

    # Backlog of accepted window-8 triggers, with a few clusters
    x = crossing_after_sync(b, trigger_edge(b, start + 2 * POINT_MARGIN))
    backlog = cfg.get("backlog", 48)
    for k in range(backlog):
        b.trigger(x + k, required=False)
    for k in range(0, backlog, 12):
        cluster(b, x + k, (3 * k) % (b.geometry.cols - 2), (5 * k) % (b.geometry.rows - 2))
    last_accepted = max(t.crossing for t in b.triggers)

    # Triggers at every crossing that the spacing rejects, until the queue
    # has certainly been full for a while
    act = b.write(trigger_edge(b, last_accepted) + 4, "SPACING", 255)
    first = act + 2 * POINT_MARGIN - b.regs["LATENCY"] + params.DEC_PIPE
    train = cfg.get("train", 190)
    if first + train >= last_accepted + 255:
        raise CaseError("the train reaches past the spacing of the last accepted trigger")
    for k in range(train):
        b.trigger(first + k, required=False)

    # One trigger once the queue has drained carries the last lost run
    edge = after_events(b)
    b.write(edge, "SPACING", 1)
    closing = b.free_crossing(edge + 4 * POINT_MARGIN)
    cluster(b, closing, 4, 4)
    b.trigger(closing)
    b.random_hits(start, closing + 40, cfg.get("rate_scale", 0.02))
    end = after_events(b)
    edge = counter_reads(b, end, ["TRIG_RECEIVED", "TRIG_ACCEPTED", "TRIG_REJ_SPACE", "TRIG_EVQ_OVF", "EVENTS"])
    b.read(edge, "ERRQ_OVF", None)

    # Every trigger is kept or lost, and the lost ones reach the events and
    # the counter. Overflow pulses come faster than the lanes take blocks,
    # so the error queue fills, and an EVQ_OVF block that finds it full is
    # lost with its count and reported by an ERRQ_OVF block.
    def relations(b):
        pairs = _since_reset(b, end)
        lost = b.model.evq_lost_min
        maybe = sum(e.queue == "maybe" for _, e in pairs)
        if lost == 0:
            raise CaseError("no trigger certainly finds the event queue full")
        overflow = f"{ADDRESS['TRIG_EVQ_OVF']:04x}"
        b.relations += [
            f"CHECK EQ {len(pairs)} +R{ADDRESS['TRIG_ACCEPTED']:04x} +R{ADDRESS['TRIG_REJ_SPACE']:04x} "
            f"+R{overflow}",
            f"CHECK EQ {len(pairs)} +R{ADDRESS['EVENTS']:04x} +R{overflow}",
            f"CHECK EQ 0 +R{overflow} -L",
            f"CHECK GE 0 +R{overflow} -B{ERR_EVQ_OVF:x}",
            f"CHECK GE 1 +K{ERR_EVQ_OVF:x}",
            f"CHECK EQ 0 +R{ADDRESS['ERRQ_OVF']:04x} -B{ERR_ERRQ_OVF:x}",
            f"CHECK GE {lost} +R{overflow}",
            f"CHECK GE {-maybe} -R{overflow}",
        ]
        b.notes.append(f"at least {lost} triggers lost to the full event queue, {maybe} optional")
    b.after_run.append(relations)
    b.blocks.append(("ERR*", ERR_EVQ_OVF << 52, 0xF << 52))
    b.blocks.append(("ERR*", ERR_ERRQ_OVF << 52, 0xF << 52))


def case_errq_overflow(b):
    """Status blocks at every crossing against one control block in
    CTRL_CAP per lane fill the error queue. Every block lost is counted in
    ERRQ_OVF and reported by the ERRQ_OVF blocks once the queue has room."""
    start = preamble(b)
    cfg = b.case
    cap = b.regs["CTRL_CAP"]
    act = b.write(start, "STATUS_PERIOD", 1)
    stop = b.write(act + cfg.get("status_crossings", 200), "STATUS_PERIOD", 0)
    edge = counter_reads(b, stop + 4 * POINT_MARGIN, ["CHIP_ID"])

    # The lanes take at most one control block in CTRL_CAP indices each,
    # and the queue holds eight, so the rest of the blocks are lost
    span = stop - act
    indices = (span + 4) * 16 // 33 + 1
    sent = params.LANES * (indices // cap + 1)
    least = span - 4 - sent - 8
    if least <= 0:
        raise CaseError("the status blocks fit the lanes, so none is lost")
    edge = b.read(edge + 200, "ERRQ_OVF", None)
    b.read(edge, "HITS_ACCEPTED", 0)
    overflow = f"{ADDRESS['ERRQ_OVF']:04x}"
    b.relations += [f"CHECK EQ 0 +R{overflow} -B{ERR_ERRQ_OVF:x}",
                    f"CHECK GE 1 +K{ERR_ERRQ_OVF:x}",
                    f"CHECK GE {least} +R{overflow}",
                    f"CHECK GE {-(span + 4)} -R{overflow}"]
    b.notes.append(f"status blocks for {span} crossings, at least {least} lost")
    b.blocks.append(("STAT*", 0, 0xFFFF << 24 | 0xFFFF << 8 | 0xFF))
    b.blocks.append(("ERR*", ERR_ERRQ_OVF << 52, 0xF << 52))


# =============================================================================
# Fine time
# =============================================================================
def case_ft_switch(b):
    """Nominal traffic with ft_en written on and then off again. An event
    whose start may meet a write takes either mode, and every other event
    the mode in effect over its whole span."""
    start = preamble(b)
    cfg = b.case
    span = cfg.get("crossings", 6000)
    latency = b.regs["LATENCY"]
    last_hit = start + span
    ctrl = b.regs.get("CTRL") or 0
    periodic_bcr(b, start, last_hit + latency)
    b.random_hits(start, last_hit, cfg.get("rate_scale", 1.0))
    poisson_triggers(b, start + 1, last_hit, cfg.get("trigger_rate", params.TRIGGER_RATE))
    for k, fraction in enumerate(cfg.get("switch_at", (0.3, 0.65))):
        b.write(start + latency + int(fraction * span), "CTRL", ctrl ^ 2 if k % 2 == 0 else ctrl)
    counter_reads(b, last_hit + latency + DRAIN, ["CTRL", "TRIG_RECEIVED", "TRIG_ACCEPTED"])

    def check_modes(b):
        modes = [e.ft_bits for _, e in b.pairs if e.ft_other is None]
        either = sum(e.ft_other is not None for _, e in b.pairs)
        if not (0 in modes and b.ft_bits in modes and either):
            raise CaseError("the writes of ft_en do not give events of both modes and between them")
        b.notes.append(f"{either} events may take either fine-time mode")

    b.after_run.append(check_modes)


def case_ft_unmask(b):
    """A pixel unmasked while its input is high gives a hit with bin 0 at
    the edge at which the unmask lands. That edge is known only to lie in
    the write's settle interval, so every crossing of it is triggered, and
    the hit must show in exactly one of those events. The pulse starts while
    the pixel is masked, with a bin of its own that must not be sent. A
    second pixel rises after the unmask and keeps its bin."""
    start = preamble(b)
    cfg = b.case
    col, row = cfg.get("pixel", (6, 9))
    d, r, p = col // 2, row // 2, col % 2 + 2 * (row % 2)
    other = (col ^ 1, row)
    bin = cfg.get("masked_bin", (1 << b.ft_bits) - 1)
    if b.regs["WINDOW"] != 1:
        raise CaseError("ft_unmask triggers single crossings")

    # Hits before the mask, with their own bins
    c1 = b.free_crossing(start + 40)
    b.pulse(c1, col, row, 3)
    b.pulse(c1, *other, 2)
    b.trigger(c1)
    edge = b.pixcfg(c1 + 30, PCFG_WRITE, dc=d, row=r, mask=1 << p)

    # High while masked, through the unmask and 15 edges past its latest
    # landing, so the hit saturates wherever it lands
    rise = edge + 20
    edge = b.pixcfg(rise + 40, PCFG_WRITE, dc=d, row=r, mask=0)
    last, settle, _ = b.pcfg_requests[-1]
    b.floating_pulse(rise, col, row, settle + params.TOT_SAT + 4 - rise, bin, last, settle)
    for x in range(last, settle + 1):
        b.trigger(x)

    # A leading edge of the neighbour once the unmask has landed, and of the
    # pixel itself after its pulse
    c2 = b.free_crossing(settle + QUIET_MARGIN + 2)
    b.pulse(c2, *other, 4)
    b.trigger(c2)
    c3 = b.free_crossing(settle + params.TOT_SAT + 30)
    b.pulse(c3, col, row, 2)
    b.trigger(c3)

    def float_hits(b):
        for trig, event in b.pairs:
            if last <= trig.crossing <= settle:
                if not event.accepted or event.loss:
                    raise CaseError(f"event of crossing {trig.crossing} is not predicted exactly")
                event.may_hits.append((0, col, row, params.TOT_SAT, 0))

    b.after_run.append(float_hits)


def case_ft_reset_high(b):
    """Inputs high as the matrix leaves an exact reset, and pulses that rise
    on the first edges after it. The hits of b + 5 are freed by the flush
    at the release, so a pixel high from inside the reset gives no hit at
    all. Pulses that rise at b + 6 and b + 7 carry their own bins."""
    start = preamble(b)
    cfg = b.case
    latency = b.regs["LATENCY"]
    length = cfg.get("reset_edges", 16)
    offsets = range(-1, 4)
    n = start + 200
    while True:
        release = n + length + params.BX_RESET_EDGES
        if all(b.trigger_slot_free(release + k) for k in offsets):
            break
        n += 1
    b.reset_bx(n, length, exact=True)
    top = (1 << b.ft_bits) - 1

    # High from inside the reset, one of them rising on its last edge b + 4
    for k, (col, row) in enumerate(((1, 1), (4, 6), (9, 14), (15, 0))):
        x = release - 3 + (k == 3) * 2
        b.pulse(x, col, row, 6 + k, top - k % 2)
        b.access.append((x, col, row))

    # Rising on the first edge out of reset b + 5 and on the next two
    b.pulse(release, 2, 3, 3, top)
    b.pulse(release + 1, 3, 3, 2, top)
    b.pulse(release + 1, 12, 7, 4, 1)
    b.pulse(release + 2, 5, 12, 3, top - 1)
    for offset in offsets:
        b.trigger(release + offset)

    # Traffic after the reset
    after = release + QUIET_MARGIN + 8
    last = after + cfg.get("traffic", 2000)
    b.random_hits(after, last, cfg.get("rate_scale", 0.5))
    poisson_triggers(b, after, last, cfg.get("trigger_rate", params.TRIGGER_RATE))

    def check_release(b):
        shown = {(h.crossing, h.col, h.row, h.ft) for _, e in b.pairs for f in e.frames for h in f}
        wanted = {(release + 1, 3, 3, top), (release + 1, 12, 7, 1), (release + 2, 5, 12, top - 1)}
        if not wanted <= shown or any(c <= release for c, *_ in shown if release - 3 <= c):
            raise CaseError("the events around the release are not as planned")

    b.after_run.append(check_release)


def case_ft_spill(b):
    """One region of one core takes hits on twelve crossings within a
    latency, so the last four go to the core's spill pool, which holds four.
    Every crossing of the region is triggered, and no hit may be lost."""
    start = preamble(b)
    cfg = b.case
    crossings = cfg.get("spill_crossings", params.REGION_ENTRIES + params.POOL_ENTRIES)
    col, row = cfg.get("region_pixel", (2, 4))
    region = [(col + p % 2, row + p // 2) for p in range(4)]
    x = b.free_crossing(start + 40)
    for k in range(crossings):
        pixels = [region[(k + j) % 4] for j in range(1 + k % 4)]
        for pixel in pixels:
            b.pulse(x, *pixel, 1 + (k + pixel[0]) % 3)
        b.trigger(x)
        x = b.free_crossing(x + 2)

    # Sparse traffic once the spill has been read
    spilled = x
    edge = after_events(b)
    last = edge + cfg.get("traffic", 2000)
    b.random_hits(edge, last, cfg.get("rate_scale", 0.3))
    poisson_triggers(b, edge, last, cfg.get("trigger_rate", params.TRIGGER_RATE))
    edge = after_events(b)
    b.read(edge, "DROP_FULL", 0)
    counter_reads(b, edge + 40, ["HITS_ACCEPTED"])

    def check_spill(b):
        if not b.model.risk or max(b.model.risk) >= spilled:
            raise CaseError("the pool is used elsewhere than by the planned region, or not at all")

    b.after_run.append(check_spill)


WIN_LAST = params.WIN_MAX

CASES = {
    "nominal":          case_nominal,
    "overlap":          case_overlap,
    "spacing_capacity": case_spacing_capacity,
    "reset_bx":         case_reset_bx,
    "reset_per":        case_reset_per,
    "reset_per_windows": case_reset_per_windows,
    "flush_wrap":       case_flush_wrap,
    "reset_bx_wrap":    case_reset_bx_wrap,
    "reset_bx_leaf":    case_reset_bx_leaf,
    "reset_bx_idle":    case_reset_bx_idle,
    "reset_both":       case_reset_both,
    "regs":             case_regs,
    "pixcfg":           case_pixcfg,
    "expiry_trigger":   case_expiry_trigger,
    "mask_wait":        case_mask_wait,
    "latency_change":   case_latency_change,
    "storm":            case_storm,
    "limits":           case_limits,
    "noisy_stuck":      case_noisy_stuck,
    "timeout":          case_timeout,
    "sweep_lag":        case_sweep_lag,
    "lanes_reset_bx":   case_lanes_reset_bx,
    "bcr_burst":        case_bcr_burst,
    "cmd_errors":       case_cmd_errors,
    "evq_overflow":     case_evq_overflow,
    "errq_overflow":    case_errq_overflow,
    "clear_hold":       case_clear_hold,
    "guard_off":        case_guard_off,
    "guard_restart":    case_guard_restart,
    "cmd_slip":         case_cmd_slip,
    "cmd_slip_back":    case_cmd_slip_back,
    "ft_switch":        case_ft_switch,
    "ft_unmask":        case_ft_unmask,
    "ft_reset_high":    case_ft_reset_high,
    "ft_spill":         case_ft_spill,
}


# =============================================================================
# Command line
# =============================================================================
def generate(case, out, reset_edges=RESET_EDGES):
    builder = Builder(case, reset_edges)
    CASES[case.get("kind", case["name"])](builder)
    refuse_unpredicted_slips(builder)
    events = builder.run_model()
    tot_drop = bool(case.get("registers", {}).get("CTRL", 0) & 1)
    if events and any(name == "CTRL" and bool(value & 1) != tot_drop for _, _, name, value in builder.reg_log):
        raise CaseError("tot_drop changes during a case with events")
    last = builder.write_files(out, events, tot_drop)
    return builder, events, last


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stim.txt, events.txt and ctrl.txt for one case")
    parser.add_argument("--case", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int)
    parser.add_argument("--reset-edges", type=int, default=RESET_EDGES,
                        help=f"edges of the initial reset of both domains (default {RESET_EDGES})")
    args = parser.parse_args(argv)
    with open(args.case) as f:
        case = yaml.safe_load(f)
    if args.seed is not None:
        case["seed"] = args.seed
    try:
        builder, events, last = generate(case, args.out, args.reset_edges)
    except (CaseError, Unpredictable) as error:
        print(f"FAIL case {case.get('name')}: {error}", file=sys.stderr)
        return 1
    accepted = sum(e.accepted for e in events)
    print(f"case {case['name']}: {len(events)} events ({accepted} accepted), "
          f"{sum(e.hits for e in events)} hits in events, {len(builder.reads)} readbacks, "
          f"last edge {last}, files in {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
