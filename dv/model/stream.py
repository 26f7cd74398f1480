# =============================================================================
# stream.py : transaction-level behaviour of the STREAM build
# =============================================================================

from collections import defaultdict
from dataclasses import dataclass

import frame as fr
import params
from trig import Unpredictable

# -----------------------------------------------------------------------------
# Figures of the specification
# -----------------------------------------------------------------------------
STR_ENTRIES   = 4
STR_AGE_MAX   = 384
SORT_RELEASE  = 64

# -----------------------------------------------------------------------------
# Model assumptions
# -----------------------------------------------------------------------------
# Crossings from the end of an entry's ToT until it may request the bus, which
# covers the storm decision of its crossing.
READY_SLACK   = 16

# Crossings from a grant to the entry's arrival at erc_sort
PIPE_SLACK    = 8

# Crossings by which a slot release may trail SORT_RELEASE when the link
# keeps up
RELEASE_SLACK = 8

# Fates of a stimulus hit
SENT = "sent"    # in the frame of its own crossing, exactly once
DROP = "drop"    # sent once, or absent and counted in one drop counter,
                 # erc_sort's age drop at the input or of a frame it could
                 # not load within BCID_TABLE crossings included
WIPE = "wipe"    # sent once, or absent and uncounted (reset or flush)
MASK = "mask"    # sent once, or absent because its pixel was auto-masked
LOST = "lost"    # never sent, freed by a periphery reset
PURGE = "purge"  # never sent, counted in one drop counter (storm crossing)


@dataclass
class StreamHit:
    crossing: int
    col: int
    row: int
    tot: int
    length: int
    fate: str = SENT
    ft: int = 0


@dataclass
class ResetSpan:
    """Reset input low at edges start .. end - 1."""
    start: int
    end: int


class StreamModel:
    """Frames of the STREAM build from pixel hits, BCRs and resets.

    Crossings are testbench edges. epochs lists (first edge, offset) with the
    crossing count C(n) = n + offset from the first edge of each periphery
    reset epoch on.
    """

    def __init__(self, geometry, hits, bcr_edges, epochs, bx_resets=(), per_resets=(), tot_drop=(),
                 ft_bits=0, ft_changes=()):
        self.geometry = geometry
        self.ft_bits = ft_bits
        self.ft_changes = sorted(ft_changes)
        self.epochs = sorted(epochs)
        self.hits = sorted(hits, key=lambda h: (h.crossing, h.col, h.row))
        self.bcr_edges = sorted(bcr_edges)
        self.bx_resets = list(bx_resets)
        self.per_resets = list(per_resets)
        self.tot_drop = sorted(tot_drop)
        self.notes = []
        self.by_crossing = defaultdict(list)
        for hit in self.hits:
            self.by_crossing[hit.crossing].append(hit)

    # -------------------------------------------------------------------------
    # Labels
    # -------------------------------------------------------------------------
    def epoch(self, edge):
        found = [e for e in self.epochs if e[0] <= edge]
        if not found:
            raise Unpredictable(f"edge {edge} has no crossing count")
        return found[-1]

    def count(self, edge):
        """16-bit crossing count of an edge."""
        return (edge + self.epoch(edge)[1]) % fr.BX_MOD

    def bcid(self, crossing):
        """BCID of a crossing. Before the first BCR of a periphery-reset epoch
        the reference count is 0."""
        first, _ = self.epoch(crossing)
        starts = [b for b in self.bcr_edges if first <= b <= crossing]
        if not starts:
            return self.count(crossing) % params.BCID_MOD
        return (self.count(crossing) - self.count(max(starts))) % params.BCID_MOD

    def tot_drop_at(self, crossing):
        """CTRL.tot_drop of a frame. tot_drop lists (first crossing, value)
        for every change, each after a quiet stretch that forces a full
        header."""
        value = False
        for first, new in self.tot_drop:
            if first <= crossing:
                value = new
        return value

    def ft_modes(self, crossing, latest):
        """Fine-time widths that a frame of this crossing may carry.

        erc_enc takes ft_en as it starts a frame, no earlier than the release
        at crossing + SORT_RELEASE and no later than RELEASE_SLACK after the
        release or after the latest arrival of an entry of the crossing.
        ft_changes lists (first, act, value): the change acts at some edge
        from first to act, a CTRL write from its last nibble to its effect
        and a periphery reset from its start to its end.
        """
        lo = crossing + SORT_RELEASE
        hi = max(lo, latest) + RELEASE_SLACK
        value = 0
        possible = set()
        for first, act, new in self.ft_changes:
            if act <= lo:
                value = new
            elif first <= hi:
                possible.add(new)
        possible.add(value)
        return sorted({self.ft_bits if v and self.ft_bits else 0 for v in possible})

    def hist_lost_range(self, crossing):
        """(may, must) for the hist_lost flag of a frame of this crossing.
        The first recorded crossing after a periphery reset carries it.

        A frame written before the reset starts cannot know of it, so the flag
        is required only where the slot is released after the start.
        """
        may = must = False
        for span in self.per_resets:
            if crossing == span.end + 2:
                may = must = True
        for span in self.bx_resets:
            if span.start - STR_AGE_MAX <= crossing <= span.end - 1 + params.BX_RESET_EDGES:
                may = True
                if crossing >= span.start - SORT_RELEASE + RELEASE_SLACK:
                    must = True
        return may, must

    # -------------------------------------------------------------------------
    # Readout bounds
    # -------------------------------------------------------------------------
    def entries(self):
        """Region entries {(crossing, dc, region_row): [hits]}."""
        found = defaultdict(list)
        for hit in self.hits:
            found[(hit.crossing, hit.col // 2, hit.row // 2)].append(hit)
        return found

    def arrival_bounds(self):
        """Earliest and latest arrival at erc_sort of every region entry.

        The DC bus moves one entry per crossing, so the latest arrival counts
        every entry of the DC that is ready from a backlog-free point on. The
        bound is pessimistic and holds while no end-of-column FIFO stalls.
        """
        entries = self.entries()
        ready = {}
        for key, hits in entries.items():
            longest = max(min(h.length, params.TOT_SAT) for h in hits)
            ready[key] = key[0] + longest
        per_dc = defaultdict(list)
        for key in entries:
            per_dc[key[1]].append(key)
        bounds = {}
        for keys in per_dc.values():
            keys.sort(key=lambda k: ready[k])

            # Busy periods of a server that takes one entry per crossing. Every
            # entry of a period may wait until the period ends.
            periods = []
            end = None
            for key in keys:
                start = ready[key] + READY_SLACK
                if end is None or start > end:
                    periods.append([[], 0])
                    end = start
                end += 1
                periods[-1][0].append(key)
                periods[-1][1] = end
            for members, finish in periods:
                for key in members:
                    bounds[key] = (ready[key] + 1, finish + PIPE_SLACK)
        return entries, bounds

    def crowded(self, bounds):
        """Entries whose leading edges may find every entry of their region
        busy, an entry counted from its crossing to its latest arrival."""
        per_region = defaultdict(list)
        for key, (_, latest) in bounds.items():
            per_region[(key[1], key[2])].append((key[0], latest, key))
        found = set()
        worst = 0
        for items in per_region.values():
            items.sort()
            for index, (crossing, _, key) in enumerate(items):
                alive = sum(1 for other, latest, _ in items[:index] if latest >= crossing)
                worst = max(worst, alive + 1)
                if alive >= STR_ENTRIES:
                    found.add(key)
        return found, worst

    # -------------------------------------------------------------------------
    # Fates and flags
    # -------------------------------------------------------------------------
    def classify(self, exact):
        """Give every hit a fate and return (frames, flags).

        flags maps each crossing with hits to (may, must) flag words. With
        exact set, every hit must be certain and frames lists the expected
        frames in crossing order.
        """
        entries, bounds = self.arrival_bounds()
        crowded, worst = self.crowded(bounds)
        self.notes.append(f"worst region occupancy bound {worst} of {STR_ENTRIES}")

        late_possible = set()
        for key, (_, latest) in bounds.items():
            if latest >= key[0] + SORT_RELEASE:
                late_possible.add(key[0])
            if key in crowded or latest >= key[0] + STR_AGE_MAX:
                for hit in entries[key]:
                    if hit.fate == SENT:
                        hit.fate = DROP

        latest_of = defaultdict(int)
        for key, (_, latest) in bounds.items():
            latest_of[key[0]] = max(latest_of[key[0]], latest)
        self.modes = {}
        flags = {}
        frames = []
        for crossing in sorted(self.by_crossing):
            hits = self.by_crossing[crossing]
            modes = self.ft_modes(crossing, latest_of[crossing])
            self.modes[crossing] = modes
            may = must = 0
            hist_may, hist_must = self.hist_lost_range(crossing)
            if hist_may:
                may |= fr.HIST_LOST
            if hist_must:
                must |= fr.HIST_LOST
            if crossing in late_possible:
                may |= fr.LATE
            if any(h.fate in (DROP, PURGE) for h in hits):
                may |= fr.HITS_LOST | fr.LATE
            if any(h.fate in (WIPE, MASK, LOST) for h in hits):
                may |= fr.LATE
            flags[crossing] = (may, must)
            if exact:
                if may != must or any(h.fate != SENT for h in hits):
                    raise Unpredictable(
                        f"crossing {crossing} is not certain (flags may {may:x} must {must:x}, "
                        f"fates {sorted({h.fate for h in hits})})")
                frames.append(fr.Frame(self.count(crossing), self.bcid(crossing), must,
                                       self.tot_drop_at(crossing),
                                       fr.split_groups(fr.entries_of_hits(
                                           [(h.col, h.row, h.tot, h.ft) for h in hits])), crossing,
                                       ft_bits=modes[-1], ft_either=len(modes) > 1))
        return frames, flags

    def min_late_entries(self, keys):
        """Entries among keys (one DC) that certainly reach erc_sort after
        their slot is released. The k-th grant of the DC comes no earlier than
        the k-th ready time and one crossing after the grant before it."""
        entries = self.entries()
        ready = []
        for key in keys:
            longest = max(min(h.length, params.TOT_SAT) for h in entries[key])
            ready.append(key[0] + longest)
        ready.sort()
        newest = max(key[0] for key in keys)
        count = 0
        grant = None
        for t in ready:
            grant = t if grant is None else max(t, grant + 1)
            if grant > newest + SORT_RELEASE + RELEASE_SLACK:
                count += 1
        return count
