# =============================================================================
# trig.py : transaction-level behaviour of the TRIG build
# =============================================================================

from collections import defaultdict
from dataclasses import dataclass, field

import params


class Unpredictable(Exception):
    """The stimulus makes an outcome depend on timing the model cannot know."""


# -----------------------------------------------------------------------------
# Model assumptions
# -----------------------------------------------------------------------------
# A kept entry is read, and an event leaves, within DRAIN crossings of the
# decision of its last window crossing. Outcomes that would depend on a later
# read are refused rather than guessed.
DRAIN = 500

# Crossings between a trigger nibble and the moment erc_trig checks it
# against tags that may have been freed.
TRIG_CHECK_SLACK = 8

# Crossings from a keep decision to the earliest flush that still finds the
# entry kept. A flush frees waiting entries only.
KEEP_SLACK = 8

LATENCY_RESET = 500

# Crossings between a trigger symbol and the moment erc_trig checks the
# event queue, on either side
EVQ_SLACK = 4

# Crossings from the start of a periphery reset to the latest decision of a
# tag that is then certainly not swept, so its event is lost with the reset
RESET_LOST_SLACK = 2

FLAG_NAMES = ("bcid_err", "cmd_slip", "rej_spacing", "rej_capacity", "hist_lost", "hits_lost",
              "storm", "evq_ovf", "col_ovf", "trunc", "timeout")


@dataclass
class Hit:
    crossing: int
    col: int
    row: int
    tot: int
    ft: int = 0


@dataclass
class Trigger:
    arrival: int
    crossing: int
    trig_id: int
    bit: int
    window: int
    spacing: int


@dataclass
class Event:
    label: int
    bcid: int
    trig_cnt: int
    crossing: int
    window: int
    flags: dict
    frames: list = field(default_factory=list)
    evq_lost: int = 0
    dropped: object = 0
    loss: tuple = ()
    drain: object = None
    queue: str = "kept"
    ft_bits: int = 0
    ft_other: object = None
    may_hits: list = field(default_factory=list)

    @property
    def accepted(self):
        return not (self.flags["rej_spacing"] or self.flags["rej_capacity"])

    @property
    def hits(self):
        return sum(len(frame) for frame in self.frames)


@dataclass
class Wipe:
    """Entries freed at some edge in lo..hi (reset or flush)."""
    lo: int
    hi: int
    kind: str


@dataclass
class HistoryPoint:
    """History-lost point somewhere in lo..hi, set by something that began at start."""
    start: int
    lo: int
    hi: int
    flush: bool = False


# -----------------------------------------------------------------------------
# Pixel waveforms to hits
# -----------------------------------------------------------------------------
def _merge(intervals):
    merged = []
    for lo, hi in sorted(intervals):
        if merged and lo <= merged[-1][1] + 1:
            merged[-1][1] = max(merged[-1][1], hi)
        else:
            merged.append([lo, hi])
    return merged


def _subtract(intervals, holes):
    result = []
    for lo, hi in intervals:
        pieces = [(lo, hi)]
        for hole_lo, hole_hi in holes:
            cut = []
            for a, b in pieces:
                if hole_hi < a or hole_lo > b:
                    cut.append((a, b))
                    continue
                if a < hole_lo:
                    cut.append((a, hole_lo - 1))
                if b > hole_hi:
                    cut.append((hole_hi + 1, b))
            pieces = cut
        result.extend(pieces)
    return result


def pixel_hits(pulses, masked, ignored, starts=None):
    """Hits from high intervals after gating by mask and matrix reset.

    pulses: {(col, row): [(first, last), ...]} edges sampled high.
    masked: {(col, row): [(first, last), ...]} edges at which the pixel is masked.
    ignored: [(first, last), ...] edges at which the matrix ignores its inputs.
    starts: {(col, row): {edge: bin}} fine-time bin of each leading edge.

    A hit carries the bin of its first edge only when the input was low and
    the matrix was sampling at the edge before. Otherwise it carries bin 0.
    """
    hits = []
    starts = starts or {}
    for pixel, intervals in pulses.items():
        raw = _merge(intervals)
        leading = {lo for lo, _ in raw}
        high = _subtract(raw, list(masked.get(pixel, [])) + list(ignored))
        bins = starts.get(pixel, {})
        for lo, hi in high:
            live = not any(a <= lo - 1 <= b for a, b in ignored)
            ft = bins.get(lo, 0) if lo in leading and live else 0
            hits.append(Hit(lo, pixel[0], pixel[1], min(hi - lo + 1, params.TOT_SAT), ft))
    hits.sort(key=lambda h: (h.crossing, h.col, h.row))
    return hits


# -----------------------------------------------------------------------------
# Stuck pixels
# -----------------------------------------------------------------------------
def check_stuck(pulses, geometry, window, expected_stuck=(), off=()):
    """Refuse a pixel level that may be flagged stuck.

    pulses: (n, col, row, length) high from crossing n for length crossings.
    window: shortest GUARD_WINDOW above 0 in force in the case.
    off: (lo, hi) crossings at which the guard is certainly off.

    A stuck flag needs the level high at two strobes window crossings apart
    and at every edge between, and the strobe that restarts the windows
    ends none. A level cut by an off span therefore counts from its end.
    """
    if not window:
        return
    levels = defaultdict(list)
    for n, col, row, length in pulses:
        levels[(col, row)].append((n, n + length - 1))
    for (col, row), intervals in sorted(levels.items()):
        region = geometry.region(col, row)
        if region in expected_stuck:
            continue
        for lo, hi in _subtract(_merge(intervals), off):
            if hi - lo + 1 >= window:
                raise Unpredictable(f"pixel {col},{row} of region {region} is high for {hi - lo + 1} "
                                    f"crossings from {lo}, and a guard window may be {window}")


# -----------------------------------------------------------------------------
# Behaviour model
# -----------------------------------------------------------------------------
class TrigModel:
    def __init__(self, geometry, regs, drain=DRAIN):
        self.geometry = geometry
        self.regs = regs
        self.drain = drain
        self.storm = set()
        self.storm_starts = []
        self.risk = set()
        self.certain_drop = set()
        self.reset_loss = False
        self.uncertain = False
        self.hits = []
        self.triggers = []
        self.wipes = []
        self.history = []
        self.bcr_edges = []
        self.ecr_edges = []
        self.latency_changes = []
        self.periphery_resets = []
        self.epochs = []
        self.notes = []

    # -------------------------------------------------------------------------
    # Labels
    # -------------------------------------------------------------------------
    def count(self, edge):
        """16-bit crossing count of an edge, in the epoch that holds it."""
        found = [e for e in self.epochs if e[0] <= edge]
        if not found:
            raise Unpredictable(f"edge {edge} has no crossing count")
        return (edge + found[-1][1]) % params.BX_MOD

    def bcid(self, crossing, arrival=None):
        """BCID from the latest BCR of the crossing's own periphery-reset
        epoch, or from count 0 before the first one. A crossing from before
        a periphery reset that its trigger follows is counted back from
        the epoch of the trigger."""
        epochs = self.epochs or [(0, 0)]
        epoch = max((e for e in epochs if e[0] <= (crossing if arrival is None else arrival)),
                    default=epochs[0])
        count = (crossing + epoch[1]) % params.BX_MOD
        starts = [b for b in self.bcr_edges if epoch[0] <= b <= crossing]
        if not starts:
            return count % params.BCID_MOD
        return (count - (max(starts) + epoch[1])) % params.BCID_MOD

    @staticmethod
    def label(trigger):
        return (trigger.trig_id << 2) | trigger.bit

    # -------------------------------------------------------------------------
    # Occupancy and guard bounds
    # -------------------------------------------------------------------------
    def check_occupancy(self, kept):
        """Crossings whose groups may find their region full.

        An entry is counted from its crossing to its decision, and a kept one
        to drain crossings after it. The spill pool is not relied on, so a
        crossing is at risk whenever the bound passes the region's entries.
        """
        entries = defaultdict(set)
        for hit in self.hits:
            entries[self.geometry.region(hit.col, hit.row)].add(hit.crossing)
        worst = 0
        risk = set()
        for region, crossings in entries.items():
            changes = []
            for c in crossings:
                latency = max(self._latency_at(c), self._latency_at(c + params.LATENCY_MAX))
                end = c + latency + (self.drain if c in kept else 0)
                changes.append((c, 1, c))
                changes.append((end + 1, -1, c))
            changes.sort()
            level = 0
            for _, step, c in changes:
                level += step
                worst = max(worst, level)
                if step > 0 and level > params.REGION_ENTRIES:
                    risk.add(c)
        self.notes.append(f"worst region occupancy bound {worst} of {params.REGION_ENTRIES}, "
                          f"{len(risk)} crossings at risk of overflow")
        self.risk = risk

        # A crossing certainly drops when, in one core, more regions than the
        # pool holds are full of entries that were certainly placed and that
        # no decision, reset or flush can have freed yet.
        certain = set()
        asking = defaultdict(list)
        for region, crossings in entries.items():
            for c in crossings:
                asking[c].append(region)
        for c, regions in asking.items():
            if c not in risk:
                continue
            latency = min(self._latency_at(c - params.LATENCY_MAX), self._latency_at(c))
            full = defaultdict(int)
            for region in regions:
                alive = [e for e in entries[region] if c - latency + 2 <= e < c and e not in risk]
                if any(w.lo <= c and w.hi >= min(alive, default=c) for w in self.wipes):
                    continue
                if len(alive) >= params.REGION_ENTRIES:
                    full[(region[0] // 4, region[1] // 4)] += 1
            if any(n > params.POOL_ENTRIES for n in full.values()):
                certain.add(c)
        self.certain_drop = certain
        return worst

    def check_guard(self, expected_hot=(), off=()):
        """Refuse stimulus that could start an unplanned auto-mask.

        Storm crossings are left out of the rate counters, and so are the
        hits of crossings in off, whose decisions fall where the guard is
        certainly off (GUARD_WINDOW or RATE_THR 0). A window that ends at
        a write from GUARD_WINDOW 0 only shortens the spans checked here.
        """
        window = self.regs["GUARD_WINDOW"]
        rate_thr = self.regs["RATE_THR"]
        if not window or not rate_thr:
            return
        per_region = defaultdict(list)
        for hit in self.hits:
            if hit.crossing in self.storm or any(lo <= hit.crossing <= hi for lo, hi in off):
                continue
            per_region[self.geometry.region(hit.col, hit.row)].append(hit.crossing)
        for region, crossings in per_region.items():
            if region in expected_hot:
                continue
            crossings.sort()
            first = 0
            for last in range(len(crossings)):
                while crossings[last] - crossings[first] >= 2 * window:
                    first += 1
                if last - first + 1 >= rate_thr:
                    raise Unpredictable(f"region {region} may reach RATE_THR")

    # -------------------------------------------------------------------------
    # Storms
    # -------------------------------------------------------------------------
    def find_storms(self):
        """Storm crossings and the first crossing and sum of every storm."""
        thr = self.regs.get("STORM_THR", 2048)
        holdoff = self.regs.get("STORM_HOLDOFF", 16)
        sums = defaultdict(int)
        for hit in self.hits:
            sums[hit.crossing] += 1
        self.storm = set()
        self.storm_starts = []
        if not thr:
            return
        last_high = None
        for c in sorted(c for c, n in sums.items() if n >= thr):
            if last_high is None or c > last_high + holdoff + 1:
                self.storm_starts.append((c, sums[c]))
            if last_high is not None and c <= last_high + holdoff + 1:
                self.storm.update(range(last_high + 1, c))
            self.storm.add(c)
            last_high = c
            self.storm.update(range(c + 1, c + holdoff + 1))

    # -------------------------------------------------------------------------
    # Column and hit limits
    # -------------------------------------------------------------------------
    def apply_limits(self, event):
        """Column limit at the end-of-column buffers, then the hit limit.

        Entries of one crossing arrive in core column, core row and DC order.
        Two entries in one DC slice of a core arrive in round-robin order, so
        the model refuses them wherever a limit acts.
        """
        col_limit = self.regs.get("COL_LIMIT", 0x3FFF)
        hit_limit = self.regs.get("HIT_LIMIT", 0xFFFF)
        column_count = defaultdict(int)
        overflow = set()
        dropped = 0
        forwarded = 0
        frames = []
        limited = False
        for frame in event.frames:
            entries = defaultdict(list)
            for hit in frame:
                entries[self.geometry.region(hit.col, hit.row)].append(hit)
            order = sorted(entries, key=lambda r: (r[0] // 4, r[1] // 4, r[0] % 4, r[1]))
            kept = []
            slices = defaultdict(int)
            for region in order:
                slices[(region[0], region[1] // 4)] += 1
            for region in order:
                hits = entries[region]
                dc = region[0]
                shared = slices[(dc, region[1] // 4)] > 1
                if dc in overflow or column_count[dc] + len(hits) > col_limit:
                    overflow.add(dc)
                    dropped += len(hits)
                    limited = limited or shared
                    continue
                column_count[dc] += len(hits)
                if forwarded + len(hits) > hit_limit:
                    event.flags["trunc"] = True
                    dropped += len(hits)
                    limited = limited or shared
                    continue
                forwarded += len(hits)
                kept.extend(hits)
            frames.append(kept)
        if limited:
            raise Unpredictable(f"limits act on event {event.label} with two entries in one DC slice")
        event.flags["col_ovf"] = bool(overflow)
        event.frames = frames
        event.dropped = dropped

    # -------------------------------------------------------------------------
    # Stored hits
    # -------------------------------------------------------------------------
    def stored_hits(self, crossing, kept_decision):
        """Hits of one crossing as a sweep reads them, or refuse."""
        hits = self.by_crossing.get(crossing, [])
        if not hits:
            return []
        for wipe in self.wipes:
            if wipe.hi < crossing:
                continue
            if kept_decision + self.drain < wipe.lo:
                continue

            # Every entry up to wipe.hi that is still stored at a periphery
            # reset is freed. Tags in flight at it are refused by the case.
            if wipe.kind == "reset_per":
                if kept_decision >= wipe.lo:
                    return []
                raise Unpredictable(f"crossing {crossing} decided at {kept_decision} may be in "
                                    f"flight at the periphery reset at {wipe.lo}")
            if wipe.kind == "flush_wait" and kept_decision + KEEP_SLACK < wipe.lo:
                continue
            waiting = kept_decision > wipe.hi + 1
            if waiting and (crossing < wipe.lo or wipe.kind in ("reset_per", "reset_bx_exact")):
                return []

            # A kept entry that a matrix reset may wipe before its sweep
            if self.reset_loss and wipe.kind == "reset_bx" and crossing < wipe.lo:
                self.uncertain = True
                return list(hits)
            raise Unpredictable(
                f"crossing {crossing} decided at {kept_decision} meets {wipe.kind} "
                f"at {wipe.lo}..{wipe.hi}")
        return list(hits)

    def history_lost(self, trigger, last_decision, held_until=None):
        """held_until: crossing before which the tag is certainly not freed."""
        lost = False
        for point in self.history:
            if trigger.crossing >= point.hi:
                continue
            if trigger.crossing < point.lo and max(trigger.arrival, last_decision) > point.hi:
                lost = True
                continue

            # Tag certainly in flight at a flush
            if (point.flush and held_until is not None and trigger.arrival < point.start
                    and held_until > point.hi):
                lost = True
                continue
            if last_decision + self.drain < point.start:
                continue
            if self.reset_loss and not point.flush:
                self.uncertain = True
                continue
            raise Unpredictable(
                f"trigger of crossing {trigger.crossing} at {trigger.arrival} meets the "
                f"history point {point.lo}..{point.hi}")
        return lost

    def lost_in_reset(self, trigger, last_decision):
        """A tag accepted before a periphery reset whose last window crossing
        is decided after the reset starts is never swept. The event builder
        starts an event only on its first swept item, so nothing of it has
        left."""
        return any(trigger.arrival < lo <= last_decision - RESET_LOST_SLACK
                   for lo, _ in self.periphery_resets)

    def flag_collected(self, crossing, decision):
        """Storm and drop flags reach a tag only with a broadcast decision, and
        no decision is broadcast for a crossing before a history-lost point."""
        for point in self.history:
            if crossing >= point.hi or decision < point.start:
                continue
            if crossing < point.lo and decision > point.hi:
                return False
            raise Unpredictable(f"decision of crossing {crossing} meets the history point "
                                f"{point.lo}..{point.hi}")
        return True

    # -------------------------------------------------------------------------
    # Triggers to events
    # -------------------------------------------------------------------------
    def run(self):
        latency_at = self._latency_at
        events = []
        leaves = []
        tags = []
        last_accepted = None
        sweep_end = None
        trig_cnt = 0
        ecr = sorted(self.ecr_edges)
        by_crossing = defaultdict(list)
        for hit in self.hits:
            by_crossing[hit.crossing].append(hit)
        self.by_crossing = by_crossing
        self.find_storms()

        # Event queue. With room for every entry that may still wait at the
        # late bound DRAIN, a trigger is kept. Otherwise it may be lost, and
        # it is written as optional. An entry is taken by the event builder
        # at the earliest at the end of the accepted event ahead of it, whose
        # last sweep ends no earlier than sweep_end, so at most the entries
        # taken by then have made room. Every other trigger beyond the depth
        # is certainly lost, which gives the least number lost.
        taken_early = []
        early_end = 0
        self.evq_lost_min = 0
        resets = sorted(self.periphery_resets)
        for trigger in sorted(self.triggers, key=lambda t: t.arrival):
            while ecr and ecr[0] <= trigger.arrival:
                ecr.pop(0)
                trig_cnt = 0
            while resets and resets[0][1] <= trigger.arrival:
                resets.pop(0)
                trig_cnt = 0
                last_accepted = None
                sweep_end = None
                tags = []
                leaves = []
                taken_early = []
                early_end = 0

            flags = dict.fromkeys(FLAG_NAMES, False)
            latency = latency_at(trigger.arrival)
            last_decision = trigger.crossing + trigger.window - 1 + latency

            queued = sum(1 for leave in leaves if leave > trigger.arrival - EVQ_SLACK)
            queue = "maybe" if queued >= params.EVQ_DEPTH else "kept"
            taken = sum(1 for t in taken_early if t <= trigger.arrival + EVQ_SLACK)
            self.evq_lost_min = max(self.evq_lost_min, len(taken_early) + 1 - taken - params.EVQ_DEPTH)

            if last_accepted is not None and trigger.crossing - last_accepted < max(1, trigger.spacing):
                flags["rej_spacing"] = True
            else:
                certain = sum(1 for early, _ in tags if early > trigger.arrival + TRIG_CHECK_SLACK)
                possible = sum(1 for _, late in tags if late > trigger.arrival)
                if certain >= self.geometry.tags:
                    flags["rej_capacity"] = True
                elif possible >= self.geometry.tags:
                    raise Unpredictable(
                        f"trigger at {trigger.arrival} may or may not find "
                        f"{self.geometry.tags} tags in flight")

            event = Event(label=self.label(trigger), bcid=self.bcid(trigger.crossing, trigger.arrival),
                          trig_cnt=trig_cnt, crossing=trigger.crossing,
                          window=trigger.window, flags=flags, queue=queue)
            if queue == "maybe" and event.accepted:
                raise Unpredictable(f"trigger at {trigger.arrival} may find the event queue full "
                                    f"and would take a tag")
            leave = trigger.arrival + self.drain
            trig_cnt = (trig_cnt + 1) % params.EV_CNT_MOD

            self.uncertain = False
            if event.accepted and self.lost_in_reset(trigger, last_decision):
                last_accepted = trigger.crossing
                event.queue = "lost"
                event.frames = [[] for _ in range(trigger.window)]
                sweep_end = max(sweep_end or 0, last_decision + 1)
                tags.append((sweep_end, last_decision + self.drain))
                leave = last_decision + self.drain
            elif event.accepted:
                last_accepted = trigger.crossing
                busiest = []
                for f in range(trigger.window):
                    crossing = trigger.crossing + f
                    decision = crossing + latency
                    frame = self.stored_hits(crossing, decision)
                    event.frames.append(frame)
                    busiest.append(self._busiest_dc(frame))
                start = max(sweep_end if sweep_end is not None else 0, last_decision + 1)
                sweep_end = start + sum(max(1, b) for b in busiest)
                flags["hist_lost"] = self.history_lost(trigger, last_decision, sweep_end)
                if self.uncertain:
                    event.loss = ("hist_lost",)
                window = range(trigger.crossing, trigger.crossing + trigger.window)
                if any(c in self.storm and self.flag_collected(c, c + latency) for c in window):
                    flags["storm"] = True
                    event.dropped = event.hits
                    event.frames = [[] for _ in event.frames]
                else:
                    self.apply_limits(event)
                tags.append((sweep_end, last_decision + self.drain))
                leave = last_decision + self.drain
            leaves.append(leave)
            taken = max(early_end, trigger.arrival)
            taken_early.append(taken)
            early_end = max(taken, sweep_end) if event.accepted else taken
            events.append(event)
        return events

    def _latency_at(self, edge):
        latency = LATENCY_RESET
        for change in sorted(self.latency_changes):
            if change[0] <= edge:
                latency = change[1]
        return latency

    def _busiest_dc(self, hits):
        per_dc = defaultdict(set)
        for hit in hits:
            per_dc[hit.col // 2].add(hit.row // 2)
        return max((len(rows) for rows in per_dc.values()), default=0)
