# =============================================================================
# event.py : event bit stream encoder, decoder and text form
# =============================================================================

import params
from trig import FLAG_NAMES

# -----------------------------------------------------------------------------
# Field codes
# -----------------------------------------------------------------------------
def bits(value, width):
    if not 0 <= value < (1 << width):
        raise ValueError(f"{value} does not fit {width} bits")
    return format(value, f"0{width}b") if width else ""


def exp_golomb(value, order):
    u = value + (1 << order)
    n = u.bit_length()
    return "0" * (n - order - 1) + format(u, "b")


def _pair(first, second):
    if first and second:
        return "11"
    return "0" if first else "10"


def mask_code(mask):
    if not 1 <= mask <= 15:
        raise ValueError(f"child mask {mask} is empty or too wide")
    left = mask & 0b0101
    right = mask & 0b1010
    code = _pair(left, right)
    if left:
        code += _pair(mask & 1, mask & 4)
    if right:
        code += _pair(mask & 2, mask & 8)
    return code


def flag_word(flags):
    word = 0
    for name in FLAG_NAMES:
        word = (word << 1) | int(bool(flags[name]))
    return word


# -----------------------------------------------------------------------------
# Core records
# -----------------------------------------------------------------------------
def _child(x, y, size):
    half = size // 2
    return 2 * int(y >= half) + int(x >= half), x % half, y % half


def tree_code(pixels, size=params.CORE_PIX):
    """Quad-tree code and tree order of pixels {(x, y): tot} in one square."""
    children = [dict() for _ in range(4)]
    for (x, y), tot in pixels.items():
        index, cx, cy = _child(x, y, size)
        children[index][(cx, cy)] = (x, y, tot)
    mask = sum(1 << i for i in range(4) if children[i])
    code = mask_code(mask)
    order = []
    for index in range(4):
        if not children[index]:
            continue
        if size == 2:
            order.append(next(iter(children[index].values())))
            continue
        sub = {key: value[2] for key, value in children[index].items()}
        sub_code, sub_order = tree_code(sub, size // 2)
        code += sub_code
        lookup = {(key[0], key[1]): value for key, value in children[index].items()}
        order.extend(lookup[(cx, cy)] for cx, cy, _ in sub_order)
    return code, order


def tree_order(hits):
    """Hits of one frame in core order and then tree order."""
    cores = {}
    for hit in hits:
        key = (hit.col // params.CORE_PIX, hit.row // params.CORE_PIX)
        cores.setdefault(key, []).append(hit)
    ordered = []
    for ccol, crow in sorted(cores):
        pixels = {(h.col % params.CORE_PIX, h.row % params.CORE_PIX): h for h in cores[(ccol, crow)]}
        _, order = tree_code({xy: 0 for xy in pixels})
        ordered.extend(pixels[(x, y)] for x, y, _ in order)
    return ordered


def _core_address(ccol, crow, previous):
    pcol, prow = previous
    if ccol == pcol:
        return "1" + exp_golomb(crow - prow - 1, 1)
    return "01" + exp_golomb(ccol - pcol - 1, 0) + exp_golomb(crow, 1)


# -----------------------------------------------------------------------------
# Events
# -----------------------------------------------------------------------------
def options(ft_bits):
    """Option field code after the header, empty for an event without options."""
    if not ft_bits:
        return ""
    if not 1 <= ft_bits <= params.FT_MAX:
        raise ValueError(f"fine-time width {ft_bits} is not 1..{params.FT_MAX}")
    return "00" + bits(0, 2) + bits(ft_bits, 2)


def hit_field(hit, tot_drop, ft_bits):
    return ("" if tot_drop else bits(hit.tot, 4)) + (bits(hit.ft, ft_bits) if ft_bits else "")


def encode(event, tot_drop=False, ft_bits=None):
    """Bit string of one event, '0' and '1' characters in wire order. The
    fine-time width is the event's own unless given."""
    if ft_bits is None:
        ft_bits = getattr(event, "ft_bits", 0)
    out = ["0", str(int(tot_drop)), bits(event.label, 8),
           bits(event.bcid or 0, params.BCID_W), bits(event.trig_cnt, 16), options(ft_bits)]
    for frame in event.frames:
        out.append("1")
        cores = {}
        for hit in frame:
            key = (hit.col // params.CORE_PIX, hit.row // params.CORE_PIX)
            cores.setdefault(key, {})[(hit.col % params.CORE_PIX, hit.row % params.CORE_PIX)] = hit
        previous = (0, -1)
        for ccol, crow in sorted(cores):
            out.append(_core_address(ccol, crow, previous))
            code, order = tree_code(cores[(ccol, crow)])
            out.append(code)
            out.extend(hit_field(hit, tot_drop, ft_bits) for _, _, hit in order)
            previous = (ccol, crow)
        out.append("00")
    out.append("0")
    dropped = getattr(event, "dropped", 0)
    if not isinstance(dropped, int):
        dropped = event.drain or 0
    flags = flag_word(event.flags)
    if flags == 0 and dropped == 0 and event.evq_lost == 0:
        out.append("0")
    else:
        out += ["1", bits(flags, len(FLAG_NAMES)), bits(dropped, 16), bits(event.evq_lost, 16)]
    return "".join(out)


class BitReader:
    def __init__(self, stream, position=0):
        self.stream = stream
        self.position = position

    def take(self, width):
        if self.position + width > len(self.stream):
            raise EOFError("stream ends inside a field")
        value = int(self.stream[self.position:self.position + width] or "0", 2)
        self.position += width
        return value

    def bit(self):
        return self.take(1)

    def exp_golomb(self, order):
        zeros = 0
        while self.bit() == 0:
            zeros += 1
        n = zeros + order + 1
        u = (1 << (n - 1)) | self.take(n - 1)
        return u - (1 << order)

    def mask(self):
        def pair():
            return (True, False) if self.bit() == 0 else ((False, True) if self.bit() == 0 else (True, True))
        left, right = pair()
        mask = 0
        if left:
            low, high = pair()
            mask |= (1 if low else 0) | (4 if high else 0)
        if right:
            low, high = pair()
            mask |= (2 if low else 0) | (8 if high else 0)
        return mask


def _read_tree(reader, x0, y0, size, out):
    mask = reader.mask()
    half = size // 2
    for index in range(4):
        if not mask >> index & 1:
            continue
        x = x0 + half * (index & 1)
        y = y0 + half * (index >> 1)
        if size == 2:
            out.append((x, y))
        else:
            _read_tree(reader, x, y, half, out)


def decode(reader):
    """One event from a reader placed on its start bit, as text lines."""
    if reader.bit() != 0:
        raise ValueError("event does not start with 0")
    tot_drop = reader.bit()
    label = reader.take(8)
    bcid = reader.take(params.BCID_W)
    trig_cnt = reader.take(16)

    # Option field, which "00" announces only directly after the header
    ft_bits = 0
    start = reader.position
    if reader.bit() == 0 and reader.bit() == 0:
        reserved, ft_bits = reader.take(2), reader.take(2)
        if reserved or not 1 <= ft_bits <= params.FT_MAX:
            raise ValueError(f"option field {reserved:02b}{ft_bits:02b} of event {label} is not legal")
    else:
        reader.position = start
    lines = [f"EVENT {label} {bcid} {trig_cnt}" + (f" {ft_bits}" if ft_bits else "")]
    hits = 0
    frame = 0
    while reader.bit() == 1:
        lines.append(f"FRAME {frame}")
        previous = (0, -1)
        while True:
            if reader.bit() == 1:
                ccol = previous[0]
                crow = previous[1] + 1 + reader.exp_golomb(1)
            elif reader.bit() == 1:
                ccol = previous[0] + 1 + reader.exp_golomb(0)
                crow = reader.exp_golomb(1)
            else:
                break
            pixels = []
            _read_tree(reader, 0, 0, params.CORE_PIX, pixels)
            for x, y in pixels:
                tot = "-" if tot_drop else str(reader.take(4))
                ft = f" {reader.take(ft_bits)}" if ft_bits else ""
                lines.append(f"HIT {8 * ccol + x} {8 * crow + y} {tot}{ft}")
                hits += 1
            previous = (ccol, crow)
        frame += 1
    if reader.bit() == 0:
        flags, dropped, evq_lost = 0, 0, 0
    else:
        flags, dropped, evq_lost = reader.take(len(FLAG_NAMES)), reader.take(16), reader.take(16)
    lines.append(f"END {hits} {dropped} {evq_lost} {flags:03x}")
    return lines


# -----------------------------------------------------------------------------
# Text form
# -----------------------------------------------------------------------------
def text(event, tot_drop=False, ft_bits=None):
    if ft_bits is None:
        ft_bits = getattr(event, "ft_bits", 0)
    bcid = "*" if event.bcid is None else event.bcid
    lines = [f"EVENT {event.label} {bcid} {event.trig_cnt}" + (f" {ft_bits}" if ft_bits else "")]
    hits = 0
    for index, frame in enumerate(event.frames):
        lines.append(f"FRAME {index}")
        for hit in tree_order(frame):
            ft = f" {hit.ft}" if ft_bits else ""
            lines.append(f"HIT {hit.col} {hit.row} {'-' if tot_drop else hit.tot}{ft}")
            hits += 1
    dropped = getattr(event, "dropped", 0)
    lines.append(f"END {hits} {dropped} {event.evq_lost} {flag_word(event.flags):03x}")
    return lines
