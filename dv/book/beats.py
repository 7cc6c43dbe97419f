# Beat and register encodings of the order-book builder ports

from dataclasses import dataclass

MASK32 = 0xFFFFFFFF
MASK64 = (1 << 64) - 1
QTY_MAX = 0xFFFFFF

INSTRUMENTS = 21
ENTRIES = 42
BID = 0
ASK = 1

# Group states
STALE = 0
SYNC = 1
LIVE = 2
STATE_NAMES = {STALE: "STALE", SYNC: "SYNC", LIVE: "LIVE"}

# Opcodes
ADD = 0
MODIFY = 1
DELETE = 2
EXECUTE = 3
MARK = 4
OPCODE_NAMES = {ADD: "ADD", MODIFY: "MODIFY", DELETE: "DELETE", EXECUTE: "EXECUTE", MARK: "MARK"}

# Counter codes, also the bits of STICKY and IRQ_ENABLE
GAPS = 0
DUPLICATES = 1
STALE_DROPS = 2
FRAMING = 3
ERRORS = 4
DUPLICATE_ID = 5
UNKNOWN_ID = 6
OVER_EXECUTE = 7
ORDER_FULL = 8
LEVEL_FULL = 9
UNROUTED_CODE = 10
GROUP_CODES = 10
CODE_NAMES = ("GAPS", "DUPLICATES", "STALE", "FRAMING", "ERRORS", "DUPLICATE_ID", "UNKNOWN_ID",
              "OVER_EXECUTE", "ORDER_FULL", "LEVEL_FULL", "UNROUTED")
# Codes that the order and level stages find after the ingress
LATE_CODES = (DUPLICATE_ID, UNKNOWN_ID, OVER_EXECUTE, ORDER_FULL, LEVEL_FULL)

# Register responses
RESP_OKAY = 0
RESP_SLVERR = 2

# Global registers
ID = 0x000
INFO = 0x004
UNROUTED = 0x008
STATUS = 0x00C
STICKY = 0x010
IRQ_ENABLE = 0x014
RECOVERY = 0x018
PUBLISH_ENABLE = 0x01C
REPUBLISH = 0x020
FREE_LEAVES = 0x024
DEPTH_SIDE = 0x030
DEPTH_CTRL = 0x034
DEPTH_PRICE = 0x038
DEPTH_QTY = 0x03C
DEPTH_QTY_HI = 0x040

ID_VALUE = 0x41444D30
DEPTH_BUSY = 1 << 0
DEPTH_FOUND = 1 << 1
ORDER_CEILING_MAX = 16384

# Group registers
GROUP_BASE = 0x100
GROUP_STRIDE = 0x40
G_STATE = 0x00
G_OUT_SEQ = 0x04
G_ORDER_CEILING = 0x08
G_LEAF_CEILING = 0x0C
G_ORDER_COUNT = 0x10
G_LEAF_COUNT = 0x14
G_COUNTERS = 0x18

# Access of every mapped global register
GLOBAL_ACCESS = {
    ID: "RO", INFO: "RO", UNROUTED: "RC", STATUS: "RO", STICKY: "W1C", IRQ_ENABLE: "RW",
    RECOVERY: "RO", PUBLISH_ENABLE: "RW", REPUBLISH: "WO", FREE_LEAVES: "RO", DEPTH_SIDE: "RW",
    DEPTH_CTRL: "RW", DEPTH_PRICE: "RO", DEPTH_QTY: "RO", DEPTH_QTY_HI: "RO",
}
GROUP_ACCESS = {G_STATE: "RO", G_OUT_SEQ: "RW", G_ORDER_CEILING: "RW", G_LEAF_CEILING: "RW",
                G_ORDER_COUNT: "RO", G_LEAF_COUNT: "RO"}
GROUP_ACCESS.update({G_COUNTERS + 4 * code: "RC" for code in range(GROUP_CODES)})


def group_reg(group, offset):
    return GROUP_BASE + GROUP_STRIDE * group + offset


def counter_reg(group, code):
    """Address of a group counter, or of UNROUTED for code 10."""
    if code == UNROUTED_CODE:
        return UNROUTED
    return group_reg(group, G_COUNTERS + 4 * code)


def depth_side(group, entry, level):
    return (group & 0xF) | (entry & 0x3F) << 8 | (level & 0xFF) << 16


def entry_of(instr, side):
    return 2 * instr + side


def split_entry(entry):
    return entry >> 1, entry & 1


def to_signed(value, bits=32):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def serial_after(a, b):
    diff = (a - b) & MASK32
    return diff != 0 and not diff >> 31


# Feed beats, 128 bits


def feed_head(opcode, order_id=0, price=0, qty=0, snapshot=False, reserved=0):
    word = order_id & MASK64
    word |= (price & MASK32) << 64
    word |= (qty & QTY_MAX) << 96
    word |= (opcode & 0x7) << 120
    word |= int(bool(snapshot)) << 123
    word |= (reserved & 0xF) << 124
    return word


def feed_tail(seq, instr=0, side=BID, start=False, end=False, error=False, reserved=0):
    word = seq & MASK32
    word |= int(bool(start)) << 32
    word |= int(bool(end)) << 33
    word |= int(bool(error)) << 34
    word |= (side & 1) << 35
    word |= (instr & 0x1F) << 36
    word |= (reserved & ((1 << 87) - 1)) << 41
    return word


@dataclass
class FeedHead:
    opcode: int
    order_id: int
    price: int
    qty: int
    snapshot: bool

    def __str__(self):
        name = OPCODE_NAMES.get(self.opcode, f"opcode {self.opcode}")
        return (f"{name} id {self.order_id:#x} price {self.price} qty {self.qty}"
                + (" snapshot" if self.snapshot else ""))


@dataclass
class FeedTail:
    seq: int
    instr: int
    side: int
    start: bool
    end: bool
    error: bool

    def __str__(self):
        flags = [name for name, on in (("start", self.start), ("end", self.end), ("error", self.error)) if on]
        return f"seq {self.seq:#x} instr {self.instr} side {self.side}" + \
            (f" {'+'.join(flags)}" if flags else "")


def decode_feed_head(word):
    return FeedHead(opcode=(word >> 120) & 0x7, order_id=word & MASK64, price=to_signed(word >> 64),
                    qty=(word >> 96) & QTY_MAX, snapshot=bool((word >> 123) & 1))


def decode_feed_tail(word):
    return FeedTail(seq=word & MASK32, instr=(word >> 36) & 0x1F, side=(word >> 35) & 1,
                    start=bool((word >> 32) & 1), end=bool((word >> 33) & 1),
                    error=bool((word >> 34) & 1))


# Top-of-book beats, 64 bits in the engine's update format

TOB_HEAD_RESERVED = 1 << 63
TOB_TAIL_RESERVED = ((1 << 64) - 1) & ~((1 << 34) - 1)


def tob_head(instr, side, price, qty, snapshot=False):
    word = price & MASK32
    word |= (qty & QTY_MAX) << 32
    word |= (instr & 0x1F) << 56
    word |= (side & 1) << 61
    word |= int(bool(snapshot)) << 62
    return word


def tob_tail(seq, start=False, end=False):
    return (seq & MASK32) | int(bool(start)) << 32 | int(bool(end)) << 33


@dataclass
class Update:
    """One top-of-book update as it left m_axis_tob."""
    group: int
    entry: int
    price: int
    qty: int
    snapshot: bool
    start: bool
    end: bool
    seq: int
    edge: int = 0
    offered: int = None

    @property
    def value(self):
        return (self.price, self.qty)

    @property
    def flags(self):
        return (self.snapshot, self.start, self.end)

    def is_gap_shape(self):
        return self.entry == 0 and self.value == (0, 0) and self.flags == (False, False, False)

    def __str__(self):
        instr, side = split_entry(self.entry)
        flags = [name for name, on in (("snapshot", self.snapshot), ("start", self.start),
                                       ("end", self.end)) if on]
        return (f"group {self.group} seq {self.seq:#x} entry {self.entry} (instr {instr} side {side}) "
                f"price {self.price} qty {self.qty}" + (f" {'+'.join(flags)}" if flags else ""))


def decode_update(head, tail, tdest, edge=0, offered=None):
    """Update of a head and a tail beat, and the list of format faults
    (reserved bits, the error flag, an instrument past 20). edge is the
    tail's handshake and offered the edge at which the head was first
    offered."""
    faults = []
    instr = (head >> 56) & 0x1F
    if instr >= INSTRUMENTS:
        faults.append(f"instrument {instr}")
    if head & TOB_HEAD_RESERVED:
        faults.append("head bit 63 set")
    if (tail >> 34) & 1:
        faults.append("error flag set")
    if tail & TOB_TAIL_RESERVED & ~(1 << 34):
        faults.append(f"tail reserved bits {tail >> 35:#x}")
    update = Update(group=tdest, entry=entry_of(instr, (head >> 61) & 1), price=to_signed(head),
                    qty=(head >> 32) & QTY_MAX, snapshot=bool((head >> 62) & 1),
                    start=bool((tail >> 32) & 1), end=bool((tail >> 33) & 1), seq=tail & MASK32, edge=edge,
                    offered=offered)
    return update, faults
