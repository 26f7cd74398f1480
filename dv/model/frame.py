# =============================================================================
# frame.py : STREAM frame encoder, decoder and text form
# =============================================================================

from dataclasses import dataclass, field

import event as ev
import params

# -----------------------------------------------------------------------------
# Format constants
# -----------------------------------------------------------------------------
BX_W              = 16
BX_MOD            = 1 << BX_W
FRAME_DELTA_MAX   = 255
FRAME_FULL_PERIOD = 32
SORT_GROUP        = 16
CORE_ADDR_W       = 6
FLAG_BITS         = 4
OPTION_ZEROS      = 8
OPTION_W          = 4
FT_MAX            = 3

BCID_ERR  = 8
LATE      = 4
HIST_LOST = 2
HITS_LOST = 1


@dataclass
class Entry:
    """One region entry: DC, region row in the DC, hit map, ToT and fine-time
    bin per pixel."""
    dc: int
    row: int
    hitmap: int
    tot: tuple = (0, 0, 0, 0)
    ft: tuple = (0, 0, 0, 0)

    @property
    def core(self):
        return (self.dc // params.DC_PER_CORE, self.row // params.ROWS_PER_CORE)

    def pixels(self):
        """(col, row, tot, ft) of every hit pixel, global coordinates."""
        return [(2 * self.dc + p % 2, 2 * self.row + p // 2, self.tot[p], self.ft[p])
                for p in range(4) if self.hitmap >> p & 1]


@dataclass
class Frame:
    """ft_bits is the fine-time width that the frame carries, 0 for none.
    With ft_either set the expected text accepts the frame with or without
    fine time, and the encoder writes it as ft_bits gives."""
    crossing: int
    bcid: int
    flags: int = 0
    tot_drop: bool = False
    groups: list = field(default_factory=list)
    edge: int = None
    ft_bits: int = 0
    ft_either: bool = False

    def hits(self):
        seen = []
        for group in self.groups:
            for entry in group:
                seen.extend(entry.pixels())
        return seen


def entries_of_hits(hits):
    """Region entries of one crossing from (col, row, tot) or (col, row, tot,
    ft) tuples. A missing bin is 0."""
    regions = {}
    for col, row, tot, *rest in hits:
        key = (col // 2, row // 2)
        p = col % 2 + 2 * (row % 2)
        hitmap, tots, bins = regions.get(key, (0, [0, 0, 0, 0], [0, 0, 0, 0]))
        if hitmap >> p & 1:
            raise ValueError(f"pixel {col},{row} twice in one crossing")
        tots[p] = tot
        bins[p] = rest[0] if rest else 0
        regions[key] = (hitmap | 1 << p, tots, bins)
    return [Entry(dc, row, hitmap, tuple(tots), tuple(bins))
            for (dc, row), (hitmap, tots, bins) in sorted(regions.items())]


def split_groups(entries):
    """Groups of at most SORT_GROUP entries in arrival order, each sorted by core."""
    groups = []
    for start in range(0, len(entries), SORT_GROUP):
        group = entries[start:start + SORT_GROUP]
        groups.append(sorted(group, key=lambda e: e.core))
    return groups


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------
def option_bits(ft_bits):
    """Option field of a frame with fine time: two reserved zeros and the width."""
    return ev.bits(ft_bits, OPTION_W)


class FrameEncoder:
    """Header choice of erc_enc. reset() stands for a periphery reset."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.previous = None
        self.increments = 0
        self.full_headers = 0
        self.bits = 0

    def _increment_allowed(self, frame):
        if self.previous is None:
            return None
        crossing, bcid, tot_drop, ft_bits = self.previous
        delta = (frame.crossing - crossing) % BX_MOD
        if not 1 <= delta <= FRAME_DELTA_MAX:
            return None
        if frame.bcid != (bcid + delta) % params.BCID_MOD:
            return None
        if frame.tot_drop != tot_drop or frame.ft_bits != ft_bits or frame.flags:
            return None
        if self.increments >= FRAME_FULL_PERIOD - 1:
            return None
        return delta

    def encode(self, frame):
        delta = self._increment_allowed(frame)
        out = ["0"]
        if delta is not None:
            out += ["1", ev.exp_golomb(delta - 1, 0)]
            self.increments += 1
        else:
            if frame.ft_bits:
                out += ["1", "0" * OPTION_ZEROS, option_bits(frame.ft_bits)]
            else:
                out.append("0")
            out += [str(int(frame.tot_drop)), ev.bits(frame.crossing % BX_MOD, BX_W),
                    ev.bits(frame.bcid, params.BCID_W), ev.bits(frame.flags, FLAG_BITS)]
            self.increments = 0
            self.full_headers += 1
        for group in frame.groups:
            cores = {}
            for entry in group:
                pixels = cores.setdefault(entry.core, {})
                for col, row, tot, ft in entry.pixels():
                    pixels[(col % params.CORE_PIX, row % params.CORE_PIX)] = (tot, ft)
            for ccol, crow in sorted(cores):
                code, order = ev.tree_code(cores[(ccol, crow)])
                out += ["1", ev.bits(ccol, CORE_ADDR_W), ev.bits(crow, CORE_ADDR_W), code]
                for _, _, (tot, ft) in order:
                    if not frame.tot_drop:
                        out.append(ev.bits(tot, 4))
                    if frame.ft_bits:
                        out.append(ev.bits(ft, frame.ft_bits))
        out.append("0")
        self.previous = (frame.crossing % BX_MOD, frame.bcid, frame.tot_drop, frame.ft_bits)
        bitstring = "".join(out)
        self.bits += len(bitstring)
        return bitstring


# -----------------------------------------------------------------------------
# Decoder
# -----------------------------------------------------------------------------
class FrameDecoder:
    """Frames from the data stream of one periphery-reset epoch."""

    def __init__(self, n_ccol=50, n_crow=48):
        self.n_ccol = n_ccol
        self.n_crow = n_crow
        self.previous = None
        self.full_headers = 0
        self.increments = 0

    def _header(self, reader):
        """Header after the start bit: (crossing, bcid, flags, tot_drop, ft_bits)."""
        if reader.bit() == 0:
            return self._full(reader, 0)

        # Eight zeros after the 1 mark the full header with options, because
        # EG0(delta - 1) has at most seven leading zeros
        zeros = 0
        while zeros < OPTION_ZEROS and reader.bit() == 0:
            zeros += 1
        if zeros == OPTION_ZEROS:
            options = reader.take(OPTION_W)
            ft_bits = options & 3
            if options >> 2 or not 1 <= ft_bits <= FT_MAX:
                raise ValueError(f"option field {options:04b} is not allowed")
            return self._full(reader, ft_bits)
        if self.previous is None:
            raise ValueError("increment header with no previous frame")
        delta = 1 << zeros | reader.take(zeros)
        crossing0, bcid0, tot_drop, ft_bits = self.previous
        self.increments += 1
        return (crossing0 + delta) % BX_MOD, (bcid0 + delta) % params.BCID_MOD, 0, tot_drop, ft_bits

    def _full(self, reader, ft_bits):
        tot_drop = bool(reader.bit())
        crossing = reader.take(BX_W)
        bcid = reader.take(params.BCID_W)
        flags = reader.take(FLAG_BITS)
        self.full_headers += 1
        return crossing, bcid, flags, tot_drop, ft_bits

    def decode(self, reader):
        """One frame from a reader placed on its start bit. Returns
        (crossing, bcid, flags, tot_drop, ft_bits, hits) with hits as
        (col, row, tot, ft), tot None when dropped and ft None without
        fine time."""
        if reader.bit() != 0:
            raise ValueError("frame does not start with 0")
        crossing, bcid, flags, tot_drop, ft_bits = self._header(reader)
        hits = []
        while reader.bit() == 1:
            ccol = reader.take(CORE_ADDR_W)
            crow = reader.take(CORE_ADDR_W)
            if ccol >= self.n_ccol or crow >= self.n_crow:
                raise ValueError(f"core {ccol},{crow} outside the matrix")
            pixels = []
            ev._read_tree(reader, 0, 0, params.CORE_PIX, pixels)
            for x, y in pixels:
                tot = None if tot_drop else reader.take(4)
                ft = reader.take(ft_bits) if ft_bits else None
                hits.append((params.CORE_PIX * ccol + x, params.CORE_PIX * crow + y, tot, ft))
        self.previous = (crossing, bcid, tot_drop, ft_bits)
        return crossing, bcid, flags, tot_drop, ft_bits, hits


def decode_stream(stream, n_ccol=50, n_crow=48):
    """Every frame of a data stream, with fill skipped, as text-line lists."""
    decoder = FrameDecoder(n_ccol, n_crow)
    frames = []
    position = 0
    while position < len(stream):
        if stream[position] == "1":
            position = (position // 64 + 1) * 64
            continue
        reader = ev.BitReader(stream, position)
        try:
            crossing, bcid, flags, _, ft_bits, hits = decoder.decode(reader)
        except EOFError:
            break
        frames.append(text_lines(crossing, bcid, flags, hits, ft_bits))
        position = reader.position
    return frames


# -----------------------------------------------------------------------------
# Text form
# -----------------------------------------------------------------------------
def text_lines(crossing, bcid, flags, hits, ft_bits=0):
    """FRAME line and HIT lines sorted by column and row. A ToT of None is
    '-'. Hits are (col, row, tot) or (col, row, tot, ft), and the fine-time
    fields are written when ft_bits is set, as '*' when it is '*'."""
    bcid_text = "*" if bcid is None else str(bcid)
    width = f" {ft_bits}" if ft_bits else ""
    lines = [f"FRAME {crossing % BX_MOD} {bcid_text} {flags:x}{width}"]
    for col, row, tot, *rest in sorted(hits, key=lambda h: (h[0], h[1])):
        ft = ""
        if ft_bits == "*":
            ft = " *"
        elif ft_bits:
            ft = f" {rest[0]}"
        lines.append(f"HIT {col} {row} {'-' if tot is None else tot}{ft}")
    return lines


def frame_text(frame):
    hits = [(c, r, None if frame.tot_drop else t, f) for c, r, t, f in frame.hits()]
    return text_lines(frame.crossing, frame.bcid, frame.flags, hits, "*" if frame.ft_either else frame.ft_bits)
