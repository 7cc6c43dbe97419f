# Beat and register encodings of the risk gate ports

from dataclasses import dataclass

MASK32 = 0xFFFFFFFF
QTY_MAX = 0xFFFFFF

EXPIRATIONS = 6
INSTRUMENTS = 21
INSTR_MAX = 20
BUY = 0
SELL = 1

# Order opcodes and report types
NEW = 1
REPLACE = 2
CANCEL = 3
FILL = 0
OUT = 1
REPLACED = 2
REPLACE_REJECTED = 3

OPCODE_NAMES = {NEW: "NEW", REPLACE: "REPLACE", CANCEL: "CANCEL"}
REPORT_NAMES = {FILL: "FILL", OUT: "OUT", REPLACED: "REPLACED", REPLACE_REJECTED: "REPLACE_REJECTED"}

# Reject reasons
REASONS = {
    1: "OPCODE",
    2: "GROUP",
    3: "INSTRUMENT",
    4: "ZERO_QTY",
    5: "SLOT_RANGE",
    6: "SLOT_BUSY",
    7: "NOT_OPEN",
    8: "MISMATCH",
    9: "PENDING",
    10: "KILL",
    11: "GROUP_KILL",
    12: "DISABLED",
    13: "MAX_QTY",
    14: "COLLAR",
    15: "NO_REF",
    16: "POSITION",
    17: "THROTTLE",
}
REASON = {name: code for code, name in REASONS.items()}

# Gate flags on m_axis_exec
FLAG_RELEASE = 1 << 27
FLAG_UNEXPECTED = 1 << 28
FLAG_OVERFILL = 1 << 29
FLAG_SATURATED = 1 << 30
FLAG_MALFORMED = 1 << 31
FLAG_MASK = 0x1F << 27

# Spread instruments 6 to 20, front month first
SPREADS = [(i, j) for i in range(EXPIRATIONS) for j in range(i + 1, EXPIRATIONS)]


def legs(instr, side):
    """(expiration, direction) pairs of an instrument and side, with direction
    0 for a bought leg and 1 for a sold one."""
    if instr < EXPIRATIONS:
        return [(instr, side)]
    front, back = SPREADS[instr - EXPIRATIONS]
    return [(front, side), (back, side ^ 1)]


def spread(front, back):
    return EXPIRATIONS + SPREADS.index((front, back))


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def field(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


# Orders


def order(op, slot, group, instr, side, price, qty, tag=0, reserved=0):
    """Order beat. reserved fills the bits that the gate passes unchanged
    (63:62, 67 and 95:82, in that order from bit 0 of the argument)."""
    word = price & MASK32
    word |= (qty & QTY_MAX) << 32
    word |= (instr & 0x1F) << 56
    word |= (side & 1) << 61
    word |= (reserved & 0x3) << 62
    word |= (op & 0x7) << 64
    word |= ((reserved >> 2) & 1) << 67
    word |= (group & 0xF) << 68
    word |= (slot & 0x3FF) << 72
    word |= ((reserved >> 3) & 0x3FFF) << 82
    word |= (tag & MASK32) << 96
    return word


@dataclass
class Order:
    op: int
    slot: int
    group: int
    instr: int
    side: int
    price: int
    qty: int
    tag: int

    def __str__(self):
        name = OPCODE_NAMES.get(self.op, f"op{self.op}")
        return (f"{name} slot {self.slot} group {self.group} instr {self.instr} "
                f"side {self.side} price {self.price} qty {self.qty} tag {self.tag:#x}")


def decode_order(word):
    return Order(
        op=field(word, 66, 64),
        slot=field(word, 81, 72),
        group=field(word, 71, 68),
        instr=field(word, 60, 56),
        side=field(word, 61, 61),
        price=to_signed(word, 32),
        qty=field(word, 55, 32),
        tag=field(word, 127, 96),
    )


@dataclass
class Reject:
    tag: int
    slot: int
    op: int
    group: int
    reason: int
    reserved: int

    def __str__(self):
        name = REASONS.get(self.reason, f"reason {self.reason}")
        text = f"reject {name} slot {self.slot} op {self.op} group {self.group} tag {self.tag:#x}"
        return text + (f" reserved {self.reserved:#x}" if self.reserved else "")


def decode_reject(word):
    reserved = word & ((0x3 << 42) | (1 << 47) | (0xF << 52) | (0x7 << 61))
    return Reject(
        tag=field(word, 31, 0),
        slot=field(word, 41, 32),
        op=field(word, 46, 44),
        group=field(word, 51, 48),
        reason=field(word, 60, 56),
        reserved=reserved,
    )


# Execution reports


def report(typ, slot, group, instr, side, qty=0, done=False, flags=0, reserved=0):
    """Report beat. reserved fills bits 47:42 and 55:52, 63:62 from bit 0."""
    word = qty & QTY_MAX
    word |= int(bool(done)) << 24
    word |= (typ & 0x3) << 25
    word |= (flags & 0x1F) << 27
    word |= (slot & 0x3FF) << 32
    word |= (reserved & 0x3F) << 42
    word |= (group & 0xF) << 48
    word |= ((reserved >> 6) & 0xF) << 52
    word |= (instr & 0x1F) << 56
    word |= (side & 1) << 61
    word |= ((reserved >> 10) & 0x3) << 62
    return word


@dataclass
class Report:
    typ: int
    slot: int
    group: int
    instr: int
    side: int
    qty: int
    done: bool
    flags: int

    def __str__(self):
        name = REPORT_NAMES[self.typ]
        text = f"{name} slot {self.slot} group {self.group} instr {self.instr} side {self.side}"
        if self.typ == FILL:
            text += f" qty {self.qty}" + (" done" if self.done else "")
        names = [n for bit, n in ((0, "release"), (1, "unexpected"), (2, "overfill"),
                                  (3, "saturated"), (4, "malformed")) if self.flags >> bit & 1]
        return text + (f" flags {'+'.join(names)}" if names else "")


def decode_report(word):
    return Report(
        typ=field(word, 26, 25),
        slot=field(word, 41, 32),
        group=field(word, 51, 48),
        instr=field(word, 60, 56),
        side=field(word, 61, 61),
        qty=field(word, 23, 0),
        done=bool(field(word, 24, 24)),
        flags=field(word, 31, 27),
    )


# Reference feed, the engine's two-beat update


def ref_head(instr, side, price, qty, snapshot=False):
    word = price & MASK32
    word |= (qty & QTY_MAX) << 32
    word |= (instr & 0x1F) << 56
    word |= (side & 1) << 61
    word |= int(bool(snapshot)) << 62
    return word


def ref_tail(seq, start=False, end=False, error=False):
    word = seq & MASK32
    word |= int(bool(start)) << 32
    word |= int(bool(end)) << 33
    word |= int(bool(error)) << 34
    return word


# Registers

RESP_OKAY = 0
RESP_SLVERR = 2

ID = 0x000
INFO = 0x004
CONTROL = 0x008
STATUS = 0x00C
IRQ_ENABLE = 0x010
CANCELS = 0x014
REPORTS = 0x018
OVERFILLS = 0x01C
UNEXPECTED = 0x020
SATURATIONS = 0x024
POS_SELECT = 0x030
POS_ADJUST = 0x034
POS_LO = 0x038
POS_HI = 0x03C
BUY_LO = 0x040
BUY_HI = 0x044
SELL_LO = 0x048
SELL_HI = 0x04C
REJECTS_BASE = 0x080

CONTROL_KILL = 1 << 0
CONTROL_KILL_ON_ERROR = 1 << 1
STATUS_KILL_IN = 1 << 3

GROUP_BASE = 0x100
GROUP_STRIDE = 0x40
G_CTRL = 0x00
G_MASK = 0x04
G_MAX_QTY = 0x08
G_BAND = 0x0C
G_LONG = 0x10
G_SHORT = 0x14
G_THROTTLE = 0x18
G_REF_STATE = 0x1C
G_PASSED = 0x20
G_REJECTED = 0x24
G_REF_DROPS = 0x28

G_CTRL_KILL = 1 << 0
G_CTRL_REF_REQUIRED = 1 << 1
MASK_ALL = (1 << INSTRUMENTS) - 1

REF_STALE = 0
REF_SYNC = 1
REF_LIVE = 2


def rejects(reason):
    return REJECTS_BASE + 4 * reason


def group_reg(group, offset):
    return GROUP_BASE + GROUP_STRIDE * group + offset


def pos_select(group, exp):
    return (group & 0xF) | ((exp & 0x7) << 8)


def throttle(burst, period):
    return (burst & 0xFF) | ((period & 0xFFFF) << 16)
