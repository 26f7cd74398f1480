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
