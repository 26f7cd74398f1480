# =============================================================================
# command.py : command symbol code and nibble stream encoder
# =============================================================================

import params

# -----------------------------------------------------------------------------
# Extended Hamming [16,11,4]
# -----------------------------------------------------------------------------
CHECK_COLUMNS = (0b0011, 0b0101, 0b0110, 0b0111, 0b1001, 0b1010,
                 0b1011, 0b1100, 0b1101, 0b1110, 0b1111)


def codeword(data):
    """16-bit symbol {d[10:0], c[3:0], p} for 11 data bits."""
    if not 0 <= data < (1 << 11):
        raise ValueError(f"data {data:#x} does not fit 11 bits")
    check = 0
    for bit, column in enumerate(CHECK_COLUMNS):
        if (data >> bit) & 1:
            check ^= column
    word = (data << 5) | (check << 1)
    return word | (bin(word).count("1") & 1)


def is_codeword(word):
    return codeword(word >> 5) == word


def data_of(word):
    return word >> 5


# -----------------------------------------------------------------------------
# Symbol set
# -----------------------------------------------------------------------------
IDLE  = codeword(0b000_0001_0000)
SYNC  = codeword(0b000_0010_0101)
BCR   = codeword(0b000_0100_0000)
ECR   = codeword(0b000_0101_0000)
WRITE = codeword(0b000_0110_0000)
READ  = codeword(0b000_0111_0000)


def cal(delay):
    if not 0 <= delay <= 15:
        raise ValueError(f"calibration delay {delay} out of range")
    return codeword(0b000_0011_0000 | delay)


def data_byte(value):
    return codeword(0b010_0000_0000 | (value & 0xFF))


def trigger(pattern, trig_id):
    if not 1 <= pattern <= 15:
        raise ValueError(f"trigger pattern {pattern} out of range")
    return codeword(0b100_0000_0000 | (pattern << 6) | (trig_id & 0x3F))


# -----------------------------------------------------------------------------
# Register frames
# -----------------------------------------------------------------------------
def crc16(data):
    """CRC-16/CCITT-FALSE."""
    crc = 0xFFFF
    for byte in data:
        crc ^= byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021) if crc & 0x8000 else (crc << 1)
            crc &= 0xFFFF
    return crc


def write_frame(addr, data):
    payload = [addr >> 8 & 0xFF, addr & 0xFF,
               data >> 24 & 0xFF, data >> 16 & 0xFF, data >> 8 & 0xFF, data & 0xFF]
    crc = crc16(payload)
    return [WRITE] + [data_byte(b) for b in payload + [crc >> 8, crc & 0xFF]]


def read_frame(addr):
    payload = [addr >> 8 & 0xFF, addr & 0xFF]
    crc = crc16(payload)
    return [READ] + [data_byte(b) for b in payload + [crc >> 8, crc & 0xFF]]


def nibbles(symbol):
    return [(symbol >> shift) & 0xF for shift in (12, 8, 4, 0)]


# -----------------------------------------------------------------------------
# Symbol stream
# -----------------------------------------------------------------------------
class CommandStream:
    """Symbol slots from edge `start`, a SYNC in every 32nd slot.

    Slot i holds nibbles at edges start + 4 i .. start + 4 i + 3.
    """

    def __init__(self, start):
        self.start = start
        self.slots = {}

    def edge(self, slot, nibble=0):
        return self.start + params.NIBBLES * slot + nibble

    def slot_at(self, edge):
        """First slot whose first nibble is at or after edge."""
        return max(0, -(-(edge - self.start) // params.NIBBLES))

    @staticmethod
    def is_sync_slot(slot):
        return slot % params.SYNC_INTERVAL == 0

    def free(self, slot):
        return slot not in self.slots and not self.is_sync_slot(slot)

    def place(self, edge, symbols, what):
        """Place symbols in the first free slots at or after edge. Returns the slots."""
        slot = self.slot_at(edge)
        used = []
        for symbol in symbols:
            while not self.free(slot):
                slot += 1
            self.slots[slot] = (symbol, what)
            used.append(slot)
            slot += 1
        return used

    def place_trigger(self, crossing, latency, trig_id):
        """Trigger for one crossing, merged into a trigger symbol of that slot
        where possible. Returns (slot, bit) or None if the slot is taken."""
        edge = crossing + latency - params.DEC_PIPE
        slot, bit = divmod(edge - self.start, params.NIBBLES)
        if slot < 0 or self.is_sync_slot(slot):
            return None
        if slot in self.slots:
            symbol, what = self.slots[slot]
            if what[0] != "trigger":
                return None
            pattern = what[1] | (1 << bit)
            self.slots[slot] = (trigger(pattern, what[2]), ("trigger", pattern, what[2]))
            return slot, bit
        self.slots[slot] = (trigger(1 << bit, trig_id), ("trigger", 1 << bit, trig_id))
        return slot, bit

    def last_slot(self):
        return max(self.slots) if self.slots else 0

    def nibble_stream(self, last_slot):
        """(edge, nibble) for every slot up to last_slot, IDLE where free."""
        for slot in range(last_slot + 1):
            if self.is_sync_slot(slot):
                symbol = SYNC
            else:
                symbol = self.slots.get(slot, (IDLE, None))[0]
            for k, value in enumerate(nibbles(symbol)):
                yield self.edge(slot, k), value


# -----------------------------------------------------------------------------
# Decoder: alignment, lock, symbols, frames and error counters
# -----------------------------------------------------------------------------
SYNC_INTERVAL_NIBBLES = params.SYNC_INTERVAL * params.NIBBLES
CONFIRM_DISTANCES = tuple(k * SYNC_INTERVAL_NIBBLES for k in range(1, 5))


def sync_like(window):
    return bin(window ^ SYNC).count("1") <= 1


def classify(word):
    """Kind of a 16-bit window: invalid, or the symbol it names."""
    if not is_codeword(word) or word == 0:
        return "invalid"
    data = data_of(word)
    if data >> 10:
        return "trigger" if data >> 6 & 0xF else "invalid"
    group = data >> 8
    if group == 0b010:
        return "data"
    if group != 0b000:
        return "invalid"
    opcode, argument = data >> 4 & 0xF, data & 0xF
    if opcode == 0b0011:
        return "cal"
    named = {0b0001: ("idle", 0), 0b0010: ("sync", 0b0101), 0b0100: ("bcr", 0), 0b0101: ("ecr", 0),
             0b0110: ("write", 0), 0b0111: ("read", 0)}
    if opcode in named and argument == named[opcode][1]:
        return named[opcode][0]
    return "invalid"


UNLOCKED_KINDS = ("cal", "bcr", "ecr", "write", "read", "data", "trigger")


class Decoder:
    """The decoder of the command document, one nibble per edge.

    Alignments are edge numbers modulo 4, which differ from the decoder's own
    nibble count by a constant. Acted symbols are listed with the edge of
    their first nibble.
    """

    def __init__(self):
        self.anchor = [None] * 4
        self.locked = False
        self.align = 0
        self.slot_end = None
        self.miss = False
        self.windows = {}
        self.frame = None
        self.count = dict.fromkeys(("invalid", "crc", "malformed", "lock_loss", "unlocked"), 0)
        self.acted = []
        self.losses = []
        self.locks = []
        self.good = None
        self.kinds = set()
        self.suspect = False
        self.slips = []

    def run(self, nibbles, snapshot_at=None):
        """nibbles: (edge, value) for consecutive edges. The counters are
        copied into snapshot before the edge snapshot_at."""
        window = 0
        self.snapshot = dict(self.count)
        for edge, value in nibbles:
            if edge == snapshot_at:
                self.snapshot = dict(self.count)
            window = (window << 4 | value) & 0xFFFF
            self.windows[edge] = window
            self.step(edge, window)
        return self

    # Hunters run at all times
    def _confirm(self, edge, window):
        a = edge % 4
        anchor = self.anchor[a]
        if anchor is not None and edge - anchor > CONFIRM_DISTANCES[-1]:
            anchor = None
        confirmed = sync_like(window) and anchor is not None and edge - anchor in CONFIRM_DISTANCES
        if sync_like(window):
            self.anchor[a] = edge
        else:
            self.anchor[a] = anchor
        return confirmed

    def _good_sync(self, first):
        self.good = first
        self.kinds = set()
        self.suspect = False

    def _report(self, edge, loss=False, held=False):
        """Slip report declared by the window that ends at edge."""
        declared = edge - 3
        self.slips.append({"edge": edge, "loss": loss, "held": held, "first": self.good,
                           "span": min((declared - self.good) % (1 << 16), 511),
                           "kinds": frozenset(self.kinds)})

    def _invalid(self):
        self.count["invalid"] += 1
        self.suspect = True

    def _lose(self, edge, moved, sync_first=None):
        """Loss or move declared by the window that ends at edge. A move
        makes its own sync, whose first nibble is sync_first, the last good
        one."""
        self._report(edge, loss=not moved)
        self._good_sync(edge - 3 if sync_first is None else sync_first)
        self.count["lock_loss"] += 1
        if self.frame is not None:
            self.count["malformed"] += 1
            self.frame = None
        if not moved:
            self.locked = False
            self.losses.append(edge)

    def _lock(self, edge, slot_end):
        self.align = slot_end % 4
        self.slot_end = slot_end + SYNC_INTERVAL_NIBBLES
        self.miss = False
        if not self.locked:
            self.locks.append(edge)
            self._good_sync(edge - 3)
        self.locked = True

    def step(self, edge, window):
        confirmed = self._confirm(edge, window)
        if not self.locked:
            if edge % 4 == self.align and classify(window) in UNLOCKED_KINDS:
                self.count["unlocked"] += 1
            if confirmed:
                self._lock(edge, edge)
            return

        # Judgement of the sync slot, one nibble after its last nibble
        if edge == self.slot_end + 1:
            slot = self.windows[self.slot_end]
            if sync_like(slot):
                # An inexact slot sync counts before the judgement, so it
                # marks the interval that it ends
                if slot != SYNC:
                    self._invalid()
                if self.suspect and self.kinds:
                    self._report(edge, held=True)
                self._good_sync(self.slot_end - 3)
                if slot == SYNC:
                    self.acted.append((self.slot_end - 3, "sync", None))
                self.slot_end += SYNC_INTERVAL_NIBBLES
                self.miss = False
            else:
                self.symbol(self.slot_end, slot)
                if sync_like(self.windows[self.slot_end - 1]):
                    self._lose(edge, True, edge - 5)
                    self._lock(edge, self.slot_end - 1)
                elif sync_like(window):
                    self._lose(edge, True)
                    self._lock(edge, edge)
                    return
                elif self.miss:
                    self._lose(edge, False)
                    return
                else:
                    self.miss = True
                    self.slot_end += SYNC_INTERVAL_NIBBLES

        # A lock that missed its last sync follows any confirmed sync
        if self.miss and confirmed and edge != self.slot_end:
            self._lose(edge, True)
            self._lock(edge, edge)
            return
        if edge % 4 == self.align and edge != self.slot_end:
            self.symbol(edge, window)

    def symbol(self, edge, window):
        first = edge - 3
        kind = classify(window)
        if kind == "invalid" or (kind == "sync" and window != SYNC) or sync_like(window) and window != SYNC:
            self._invalid()
            if self.frame is not None:
                self.count["malformed"] += 1
                self.frame = None
            return
        if kind in ("write", "read"):
            if self.frame is not None:
                self.count["malformed"] += 1
            self.frame = (kind, first, [])
            return
        if kind == "data":
            if self.frame is None:
                self.count["malformed"] += 1
                return
            frame_kind, start, data = self.frame
            data.append(data_of(window) & 0xFF)
            if len(data) == (8 if frame_kind == "write" else 4):
                self.frame = None
                if crc16(data) != 0:
                    self.count["crc"] += 1
                    return
                addr = data[0] << 8 | data[1]
                value = int.from_bytes(bytes(data[2:6]), "big") if frame_kind == "write" else None
                self.acted.append((first, frame_kind, (addr, value)))
                self.kinds.add("reg")
            return
        if kind == "trigger":
            data = data_of(window)
            self.acted.append((first, "trigger", (data >> 6 & 0xF, data & 0x3F)))
            self.kinds.add("trig")
        elif kind == "sync":
            self.acted.append((first, "sync", None))
        elif kind in ("bcr", "ecr", "cal"):
            self.acted.append((first, kind, data_of(window) & 0xF))
            self.kinds.add(kind)
