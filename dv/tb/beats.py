# Beat and register encodings of the Adamite-IPE ports

from dataclasses import dataclass

MASK32 = 0xFFFFFFFF

OUTRIGHTS = 6
INSTRUMENTS = 21
ENTRIES = 42
BID = 0
ASK = 1

# Spread instruments 6..20 in the order of the interface table
SPREADS = [(i, j) for i in range(OUTRIGHTS) for j in range(i + 1, OUTRIGHTS)]
SPREAD_INSTR = {pair: 6 + index for index, pair in enumerate(SPREADS)}


def spread_instr(front, back):
    return SPREAD_INSTR[(front, back)]


def instr_legs(instr):
    """Expirations of an instrument: (k,) for an outright, (i, j) for a spread."""
    if instr < OUTRIGHTS:
        return (instr,)
    return SPREADS[instr - OUTRIGHTS]


def entry_of(instr, side):
    return 2 * instr + side


def split_entry(entry):
    return entry >> 1, entry & 1


def to_signed32(value):
    value &= MASK32
    return value - (1 << 32) if value & 0x80000000 else value


# Update stream beats


def head(instr, side, price, qty, snapshot=False, reserved=0):
    word = price & MASK32
    word |= (qty & 0xFFFFFF) << 32
    word |= (instr & 0x1F) << 56
    word |= (side & 1) << 61
    word |= int(bool(snapshot)) << 62
    word |= (reserved & 1) << 63
    return word


def tail(seq, start=False, end=False, error=False, reserved=0):
    word = seq & MASK32
    word |= int(bool(start)) << 32
    word |= int(bool(end)) << 33
    word |= int(bool(error)) << 34
    word |= (reserved & ((1 << 29) - 1)) << 35
    return word


def decode_head(word):
    return dict(
        price=to_signed32(word),
        qty=(word >> 32) & 0xFFFFFF,
        instr=(word >> 56) & 0x1F,
        side=(word >> 61) & 1,
        snapshot=bool((word >> 62) & 1),
    )


def decode_tail(word):
    return dict(
        seq=word & MASK32,
        start=bool((word >> 32) & 1),
        end=bool((word >> 33) & 1),
        error=bool((word >> 34) & 1),
    )


# Quote stream beats


@dataclass
class Quote:
    group: int
    instr: int
    side: int
    entry: int
    delete: bool
    price: int
    qty: int
    gen: int
    legs: int
    stamp: int
    instance: int
    reserved: int
    cycle: int = -1

    def value(self):
        """What conflation compares: None for absent, else the quote fields."""
        if self.delete:
            return None
        return (self.price, self.qty, self.gen, self.legs)


def decode_quote(word, cycle=-1):
    instr = (word >> 56) & 0x1F
    side = (word >> 61) & 1
    reserved = ((word >> 63) & 1) | (((word >> 76) & 0xFFFFF) << 1)
    return Quote(
        group=(word >> 64) & 0xF,
        instr=instr,
        side=side,
        entry=entry_of(instr, side),
        delete=bool((word >> 62) & 1),
        price=to_signed32(word),
        qty=(word >> 32) & 0xFFFFFF,
        gen=(word >> 72) & 3,
        legs=(word >> 74) & 3,
        stamp=(word >> 96) & MASK32,
        instance=(word >> 68) & 0xF,
        reserved=reserved,
        cycle=cycle,
    )


def encode_quote(quote):
    word = quote.price & MASK32
    word |= (quote.qty & 0xFFFFFF) << 32
    word |= (quote.instr & 0x1F) << 56
    word |= (quote.side & 1) << 61
    word |= int(bool(quote.delete)) << 62
    word |= (quote.group & 0xF) << 64
    word |= (quote.instance & 0xF) << 68
    word |= (quote.gen & 3) << 72
    word |= (quote.legs & 3) << 74
    word |= (quote.stamp & MASK32) << 96
    return word


# Registers

REG_ID = 0x000
REG_INFO = 0x004
REG_UNROUTED = 0x008
GROUP_BASE = 0x100
GROUP_STRIDE = 0x40

CFG = 0x00
BID_MASK = 0x04
ASK_MASK = 0x08
STATE = 0x0C
EXPECTED = 0x10
LAST = 0x14
SLOTS = 0x18
WORST = 0x1C
DUPLICATES = 0x20
GAPS = 0x24
STALE = 0x28
ERRORS = 0x2C
FRAMING = 0x30
SQUASHES = 0x34

ID_VALUE = 0x41444D10

RESP_OKAY = 0
RESP_SLVERR = 2

STATE_STALE = 0
STATE_SYNC = 1
STATE_LIVE = 2

# Group register map: offset, access, reset value, readable bits
GROUP_REGS = {
    "CFG": (CFG, "RW", 0x00000126, 0x00000F37),
    "BID_MASK": (BID_MASK, "RW", 0x001FFFFF, 0x001FFFFF),
    "ASK_MASK": (ASK_MASK, "RW", 0x001FFFFF, 0x001FFFFF),
    "STATE": (STATE, "RO", 0, 0x3),
    "EXPECTED": (EXPECTED, "RO", 0, MASK32),
    "LAST": (LAST, "RO", 0, MASK32),
    "SLOTS": (SLOTS, "RC", 0, MASK32),
    "WORST": (WORST, "RC", 0, 0xFFFF),
    "DUPLICATES": (DUPLICATES, "RC", 0, 0xFFFF),
    "GAPS": (GAPS, "RC", 0, 0xFFFF),
    "STALE": (STALE, "RC", 0, 0xFFFF),
    "ERRORS": (ERRORS, "RC", 0, 0xFFFF),
    "FRAMING": (FRAMING, "RC", 0, 0xFFFF),
    "SQUASHES": (SQUASHES, "RC", 0, 0xFFFF),
}

# Drop counters by model outcome
CAUSE_REGS = {
    "duplicate": "DUPLICATES",
    "gap": "GAPS",
    "stale": "STALE",
    "error": "ERRORS",
    "framing": "FRAMING",
}


def group_reg(group, offset):
    return GROUP_BASE + GROUP_STRIDE * group + offset


def cfg_word(count=6, genlim=2, weight=1):
    return (count & 7) | ((genlim & 3) << 4) | ((weight & 0xF) << 8)


def cfg_fields(word):
    return dict(count=word & 7, genlim=(word >> 4) & 3, weight=(word >> 8) & 0xF)
