"""Transaction-level reference model of the risk gate."""

import heapq
from collections import namedtuple

from model.engine import LIVE, EngineModel

MASK32 = 0xFFFFFFFF
QTY_MAX = (1 << 24) - 1
EXPIRATIONS = 6
INSTRUMENTS = 21
OUTRIGHTS = 6
SPREADS = [(i, j) for i in range(OUTRIGHTS) for j in range(i + 1, OUTRIGHTS)]

POSITION_MAX = (1 << 39) - 1
POSITION_MIN = -(1 << 39)

BUY = 0
SELL = 1

# Opcodes
NEW = 1
REPLACE = 2
CANCEL = 3

# Report types
FILL = 0
OUT = 1
REPLACED = 2
REPLACE_REJECTED = 3

# Report flags on m_axis_exec
FLAG_RELEASE = 1 << 27
FLAG_UNEXPECTED = 1 << 28
FLAG_OVERFILL = 1 << 29
FLAG_SATURATED = 1 << 30
FLAG_MALFORMED = 1 << 31
FLAGS_MASK = 0x1F << 27

# Reject reasons
REASONS = {
    'OPCODE': 1,
    'GROUP': 2,
    'INSTRUMENT': 3,
    'ZERO_QTY': 4,
    'SLOT_RANGE': 5,
    'SLOT_BUSY': 6,
    'NOT_OPEN': 7,
    'MISMATCH': 8,
    'PENDING': 9,
    'KILL': 10,
    'GROUP_KILL': 11,
    'DISABLED': 12,
    'MAX_QTY': 13,
    'COLLAR': 14,
    'NO_REF': 15,
    'POSITION': 16,
    'THROTTLE': 17,
}

# Slot states
FREE = 'FREE'
OPEN = 'OPEN'
CLOSING = 'CLOSING'

# Status bits
STATUS_OVERFILL = 1 << 0
STATUS_UNEXPECTED = 1 << 1
STATUS_SATURATION = 1 << 2
STATUS_KILL_IN = 1 << 3

# AXI responses
OKAY = 0
SLVERR = 2

# Global registers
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

# Group registers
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

ID_VALUE = 0x52534B31
CONTROL_KILL = 1 << 0
CONTROL_KILL_ON_ERROR = 1 << 1
FULL_MASK = (1 << INSTRUMENTS) - 1

# Distances of the acceptance timing table
WRITE_DELAY = 1
REF_DELAY = 1
KILL_IN_DELAY = 1
ERROR_KILL_DELAY = 5

# Pending events that fall on one edge apply in this order, so a hardware
# set of CONTROL.KILL lands after a software write at the same edge
PRIORITY_JUDGE = -1
PRIORITY_WRITE = 0
PRIORITY_REF = 1
PRIORITY_KILL_IN = 2
PRIORITY_ADJUST = 3
PRIORITY_ERROR_KILL = 4


class ModelError(AssertionError):
    """The calls break a rule of the acceptance order."""


Order = namedtuple('Order', 'price qty instr side opcode group slot tag')
Report = namedtuple('Report', 'qty done type slot group instr side')


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def legs(instr, side):
    """(expiration, direction) pairs, direction BUY for a bought leg."""
    if instr < OUTRIGHTS:
        return [(instr, side)]
    front, back = SPREADS[instr - OUTRIGHTS]
    return [(front, side), (back, side ^ 1)]


def spread_instr(front, back):
    return OUTRIGHTS + SPREADS.index((front, back))


# Beat encodings

def order_beat(opcode, slot, group, instr, side, price, qty, tag=0,
               reserved=0):
    """reserved fills bits 63:62, 67 and 95:82 in that order of its bits."""
    beat = price & MASK32
    beat |= (qty & QTY_MAX) << 32
    beat |= (instr & 0x1F) << 56
    beat |= (side & 1) << 61
    beat |= (reserved & 0x3) << 62
    beat |= (opcode & 0x7) << 64
    beat |= ((reserved >> 2) & 0x1) << 67
    beat |= (group & 0xF) << 68
    beat |= (slot & 0x3FF) << 72
    beat |= ((reserved >> 3) & 0x3FFF) << 82
    beat |= (tag & MASK32) << 96
    return beat


def decode_order(beat):
    return Order(price=to_signed(beat, 32),
                 qty=(beat >> 32) & QTY_MAX,
                 instr=(beat >> 56) & 0x1F,
                 side=(beat >> 61) & 1,
                 opcode=(beat >> 64) & 0x7,
                 group=(beat >> 68) & 0xF,
                 slot=(beat >> 72) & 0x3FF,
                 tag=(beat >> 96) & MASK32)


def reject_beat(tag, slot, opcode, group, reason):
    beat = tag & MASK32
    beat |= (slot & 0x3FF) << 32
    beat |= (opcode & 0x7) << 44
    beat |= (group & 0xF) << 48
    beat |= (reason & 0x1F) << 56
    return beat


def decode_reject(beat):
    return {
        'tag': beat & MASK32,
        'slot': (beat >> 32) & 0x3FF,
        'opcode': (beat >> 44) & 0x7,
        'group': (beat >> 48) & 0xF,
        'reason': (beat >> 56) & 0x1F,
    }


def report_beat(kind, slot, group, instr, side, qty=0, done=False,
                flags=0, reserved=0):
    """reserved fills bits 47:42 and 55:52 and 63:62 in that order."""
    beat = qty & QTY_MAX
    beat |= int(bool(done)) << 24
    beat |= (kind & 0x3) << 25
    beat |= (flags & 0x1F) << 27
    beat |= (slot & 0x3FF) << 32
    beat |= (reserved & 0x3F) << 42
    beat |= (group & 0xF) << 48
    beat |= ((reserved >> 6) & 0xF) << 52
    beat |= (instr & 0x1F) << 56
    beat |= (side & 1) << 61
    beat |= ((reserved >> 10) & 0x3) << 62
    return beat


def decode_report(beat):
    return Report(qty=beat & QTY_MAX,
                  done=(beat >> 24) & 1,
                  type=(beat >> 25) & 0x3,
                  slot=(beat >> 32) & 0x3FF,
                  group=(beat >> 48) & 0xF,
                  instr=(beat >> 56) & 0x1F,
                  side=(beat >> 61) & 1)


def group_register(group, offset):
    return GROUP_BASE + GROUP_STRIDE * group + offset


class Slot:

    def __init__(self):
        self.state = FREE
        self.group = 0
        self.instr = 0
        self.side = 0
        self.leaves = 0
        self.pending = False
        self.requested = 0

    def reservation(self):
        if self.state != OPEN:
            return 0
        if self.pending:
            return max(self.leaves, self.requested)
        return self.leaves

    def fits(self, report):
        return (self.state != FREE and self.group == report.group
                and self.instr == report.instr and self.side == report.side)


class Leg:

    def __init__(self):
        self.position = 0
        self.bought = 0
        self.sold = 0


class Bucket:
    """Token bucket of one group, refilled lazily at each take."""

    def __init__(self):
        self.burst = 0
        self.period = 0
        self.tokens = 0
        self.start = 0
        self.refills = 0

    def load(self, edge, burst, period):
        self.burst = burst
        self.period = period
        self.tokens = burst
        self.start = edge
        self.refills = 0

    def refill(self, edge):
        if self.period == 0 or edge < self.start:
            return
        due = (edge - self.start) // self.period
        self.tokens = min(self.burst, self.tokens + due - self.refills)
        self.refills = due

    def take(self, edge):
        if self.period == 0:
            return True
        self.refill(edge)
        if self.tokens == 0:
            return False
        self.tokens -= 1
        return True


class GroupConfig:

    def __init__(self):
        self.kill = 0
        self.ref_required = 0
        self.mask = FULL_MASK
        self.max_qty = 0
        self.band = 0
        self.long = 0
        self.short = 0
        self.bucket = Bucket()
        self.passed = 0
        self.rejected = 0
        self.ref_drops = 0


class RiskModel:

    def __init__(self, groups=16, slots=1024):
        assert 1 <= groups <= 16
        assert 2 <= slots <= 1024 and slots & (slots - 1) == 0
        self.groups = groups
        self.slots = slots
        self.kill_in_pin = 0
        self.reset()
        self.held = False

    def reset(self):
        self.slot = [Slot() for _ in range(self.slots)]
        self.leg = [[Leg() for _ in range(EXPIRATIONS)]
                    for _ in range(self.groups)]
        self.config = [GroupConfig() for _ in range(self.groups)]

        self.control = CONTROL_KILL
        self.status = 0
        self.irq_enable = 0
        self.pos_select = (0, 0)
        self.capture = {POS_LO: 0, BUY_LO: 0, SELL_LO: 0}

        self.cancels = 0
        self.reports = 0
        self.overfills = 0
        self.unexpected = 0
        self.saturations = 0
        self.rejects = [0] * (len(REASONS) + 1)

        self.reference = EngineModel(groups=self.groups)
        self.ref_head = None

        # Reset clears the kill_in synchronizer, drops a change still on its
        # way through it and holds it clear until reset_end
        self.kill_in_level = 0
        self.held = True
        self.pending = []
        self.sequence = 0
        self.edge = None
        self.last_transaction = None
        self.applied_to = None

    # Event queue

    def _schedule(self, edge, priority, action, *args):
        heapq.heappush(self.pending,
                       (edge, priority, self.sequence, action, args))
        self.sequence += 1

    def _call(self, edge):
        if self.held:
            raise ModelError(f'call at edge {edge} before reset_end')
        if self.edge is not None and edge < self.edge:
            raise ModelError(f'call at edge {edge} after edge {self.edge}')
        if self.applied_to is not None and edge < self.applied_to:
            raise ModelError(f'call at edge {edge} after a query applied '
                             f'events up to edge {self.applied_to}')
        self.edge = edge

    def advance(self, edge=None):
        """Apply every pending event due at or before edge (all if None)."""
        while self.pending and (edge is None or self.pending[0][0] <= edge):
            due, _, _, action, args = heapq.heappop(self.pending)
            action(due, *args)
            if edge is None:
                self.applied_to = max(self.applied_to or due, due)

    def _transaction(self, edge):
        self._call(edge)
        self.advance(edge)
        self._claim(edge)

    def _claim(self, edge):
        if self.last_transaction == edge:
            raise ModelError(f'two transactions accepted at edge {edge}')
        self.last_transaction = edge

    # Derived state

    def global_kill(self):
        return bool(self.control & CONTROL_KILL) or bool(self.kill_in_level)

    def irq(self, edge=None):
        self.advance(edge)
        return bool(self.status & self.irq_enable & 0x7)

    def position(self, group, expiration, edge=None):
        self.advance(edge)
        leg = self.leg[group][expiration]
        return leg.position, leg.bought, leg.sold

    def slot_state(self, slot, edge=None):
        self.advance(edge)
        entry = self.slot[slot]
        return entry.state, entry.leaves, entry.requested, entry.pending

    def ref_price(self, group, instr, side):
        """Direct quote of an entry as the collar sees it, or None."""
        if self.reference.state(group) != LIVE:
            return None
        price, qty = self.reference.book(group)[2 * instr + side]
        return price if qty > 0 else None

    def collar_reference(self, group, instr, side):
        """The ask for a buy and the bid for a sell, else the other side."""
        first = self.ref_price(group, instr, side ^ 1)
        if first is not None:
            return first
        return self.ref_price(group, instr, side)

    # Orders

    def order(self, edge, beat):
        self._transaction(edge)
        fields = decode_order(beat)
        if fields.opcode == CANCEL:
            self.cancels += 1
            return ('order', beat)

        reason = self._check(edge, fields)
        if reason:
            self.rejects[reason] += 1
            if fields.opcode in (NEW, REPLACE) and fields.group < self.groups:
                self.config[fields.group].rejected += 1
            return ('reject', reject_beat(fields.tag, fields.slot,
                                          fields.opcode, fields.group, reason))

        slot = self.slot[fields.slot]
        before = slot.reservation()
        if fields.opcode == NEW:
            slot.state = OPEN
            slot.group = fields.group
            slot.instr = fields.instr
            slot.side = fields.side
            slot.leaves = fields.qty
            slot.pending = False
            slot.requested = 0
        else:
            slot.pending = True
            slot.requested = fields.qty
        self._reserve(slot, slot.reservation() - before)
        self.config[fields.group].passed += 1
        return ('order', beat)

    def _check(self, edge, order):
        if order.opcode not in (NEW, REPLACE):
            return REASONS['OPCODE']
        if order.group >= self.groups:
            return REASONS['GROUP']
        if order.instr >= INSTRUMENTS:
            return REASONS['INSTRUMENT']
        if order.qty == 0:
            return REASONS['ZERO_QTY']
        if order.slot >= self.slots:
            return REASONS['SLOT_RANGE']

        slot = self.slot[order.slot]
        if order.opcode == NEW and slot.state != FREE:
            return REASONS['SLOT_BUSY']
        if order.opcode == REPLACE:
            if slot.state != OPEN:
                return REASONS['NOT_OPEN']
            if (slot.group, slot.instr, slot.side) != (order.group,
                                                      order.instr,
                                                      order.side):
                return REASONS['MISMATCH']
            if slot.pending:
                return REASONS['PENDING']

        config = self.config[order.group]
        if self.global_kill():
            return REASONS['KILL']
        if config.kill:
            return REASONS['GROUP_KILL']
        if not (config.mask >> order.instr) & 1:
            return REASONS['DISABLED']
        if order.qty > config.max_qty:
            return REASONS['MAX_QTY']

        # Collar
        reference = self.collar_reference(order.group, order.instr,
                                          order.side)
        if reference is None:
            if config.ref_required:
                return REASONS['NO_REF']
        elif order.side == BUY and order.price > reference + config.band:
            return REASONS['COLLAR']
        elif order.side == SELL and order.price < reference - config.band:
            return REASONS['COLLAR']

        # Position on raised legs only
        if order.opcode == NEW:
            rise = order.qty
        else:
            rise = max(order.qty - slot.leaves, 0)
        if rise:
            for expiration, direction in legs(order.instr, order.side):
                leg = self.leg[order.group][expiration]
                if direction == BUY:
                    worst, limit = leg.position + leg.bought, config.long
                else:
                    worst, limit = leg.sold - leg.position, config.short
                if worst + rise > limit:
                    return REASONS['POSITION']

        if not config.bucket.take(edge):
            return REASONS['THROTTLE']
        return 0

    def _reserve(self, slot, amount):
        for expiration, direction in legs(slot.instr, slot.side):
            leg = self.leg[slot.group][expiration]
            if direction == BUY:
                leg.bought += amount
            else:
                leg.sold += amount
            assert leg.bought >= 0 and leg.sold >= 0

    # Reports

    def report(self, edge, beat):
        self._transaction(edge)
        report = decode_report(beat)
        flags = self._apply_report(report)

        # Counters, sticky status and the error kill land at X + 5, after
        # any register write that takes effect at that edge
        self._schedule(edge + ERROR_KILL_DELAY, PRIORITY_ERROR_KILL,
                       self._count_report, flags)
        if flags & (FLAG_OVERFILL | FLAG_UNEXPECTED | FLAG_SATURATED):
            self._error_kill(edge)
        return (beat & ~FLAGS_MASK) | flags

    def _count_report(self, edge, flags):
        self.reports += 1
        if flags & FLAG_OVERFILL:
            self.overfills += 1
            self.status |= STATUS_OVERFILL
        if flags & FLAG_UNEXPECTED:
            self.unexpected += 1
            self.status |= STATUS_UNEXPECTED
        if flags & FLAG_SATURATED:
            self._count_saturation(edge)

    def _count_saturation(self, edge):
        self.saturations += 1
        self.status |= STATUS_SATURATION

    def _apply_report(self, report):
        if (report.group >= self.groups or report.instr >= INSTRUMENTS
                or report.slot >= self.slots):
            return FLAG_MALFORMED | FLAG_UNEXPECTED

        flags = 0
        slot = self.slot[report.slot]
        fits = slot.fits(report)

        if report.type == FILL:
            if self._move(report.group, report.instr, report.side,
                          report.qty):
                flags |= FLAG_SATURATED
            if not fits:
                return flags | FLAG_UNEXPECTED
            if slot.state == CLOSING:
                return flags | (FLAG_OVERFILL if report.qty > 0 else 0)

            before = slot.reservation()
            if report.qty > before:
                flags |= FLAG_OVERFILL
            slot.leaves = max(slot.leaves - report.qty, 0)
            if slot.pending:
                slot.requested = max(slot.requested - report.qty, 0)
            self._reserve(slot, slot.reservation() - before)
            if report.done:
                flags |= self._out(slot)
            return flags

        if not fits:
            return FLAG_UNEXPECTED
        if report.type == OUT:
            if slot.state != OPEN:
                return FLAG_UNEXPECTED
            return self._out(slot)

        # REPLACED and REPLACE_REJECTED
        if slot.state == CLOSING:
            slot.state = FREE
            slot.pending = False
            return FLAG_RELEASE
        if not slot.pending:
            return FLAG_UNEXPECTED
        before = slot.reservation()
        if report.type == REPLACED:
            slot.leaves = slot.requested
        slot.pending = False
        slot.requested = 0
        self._reserve(slot, slot.reservation() - before)
        return 0

    def _out(self, slot):
        self._reserve(slot, -slot.reservation())
        if slot.pending:
            slot.state = CLOSING
            return 0
        slot.state = FREE
        return FLAG_RELEASE

    def _move(self, group, instr, side, qty):
        """Move the legs of a fill, True when a position saturated."""
        saturated = False
        for expiration, direction in legs(instr, side):
            amount = qty if direction == BUY else -qty
            saturated |= self._add_position(group, expiration, amount)
        return saturated

    def _add_position(self, group, expiration, amount):
        leg = self.leg[group][expiration]
        exact = leg.position + amount
        leg.position = min(max(exact, POSITION_MIN), POSITION_MAX)
        return leg.position != exact

    def _error_kill(self, edge):
        # KILL_ON_ERROR is judged just before the kill's own edge, ahead of
        # a write that takes effect there, and the kill itself is set after
        # such a write, so a hardware set wins
        self._schedule(edge + ERROR_KILL_DELAY, PRIORITY_JUDGE,
                       self._judge_error_kill)

    def _judge_error_kill(self, edge):
        if self.control & CONTROL_KILL_ON_ERROR:
            self._schedule(edge, PRIORITY_ERROR_KILL, self._set_kill)

    def _set_kill(self, edge):
        self.control |= CONTROL_KILL

    # Position adjustments

    def _adjust(self, edge, amount):
        self._claim(edge)
        group, expiration = self.pos_select
        if self._add_position(group, expiration, to_signed(amount, 32)):
            self._schedule(edge + ERROR_KILL_DELAY, PRIORITY_ERROR_KILL,
                           self._count_saturation)
            self._error_kill(edge)

    # Kill request

    def kill_in(self, edge, level):
        """The pin's level first sampled at edge. In reset only the pin is
        kept, because the synchronizer is held clear."""
        self.kill_in_pin = int(bool(level))
        if self.held:
            return
        self._call(edge)
        self._schedule(edge + KILL_IN_DELAY, PRIORITY_KILL_IN,
                       self._set_kill_in, self.kill_in_pin)

    def reset_end(self, edge):
        """First edge at which rst is sampled low. The synchronizer samples
        the pin again there."""
        self.held = False
        self._call(edge)
        if self.kill_in_pin:
            self._schedule(edge + KILL_IN_DELAY, PRIORITY_KILL_IN,
                           self._set_kill_in, 1)

    def _set_kill_in(self, edge, level):
        self.kill_in_level = level

    # Reference feed

    def ref_beat(self, edge, tdata, tlast, tdest):
        self._call(edge)
        self._schedule(edge + REF_DELAY, PRIORITY_REF, self._ref_beat,
                       tdata, int(bool(tlast)), tdest)

    def _ref_beat(self, edge, tdata, tlast, tdest):
        if self.ref_head is None:
            if tlast:
                self._ref_drop(tdest)
            else:
                self.ref_head = (tdata, tdest)
            return

        head, group = self.ref_head
        if not tlast:
            self._ref_drop(group)
            self.ref_head = (tdata, tdest)
            return

        self.ref_head = None
        if group >= self.groups:
            return
        outcome = self.reference.update(
            group,
            instr=(head >> 56) & 0x1F,
            side=(head >> 61) & 1,
            price=head & MASK32,
            qty=(head >> 32) & QTY_MAX,
            seq=tdata & MASK32,
            snapshot=bool((head >> 62) & 1),
            start=bool((tdata >> 32) & 1),
            end=bool((tdata >> 33) & 1),
            error=bool((tdata >> 34) & 1),
            malformed=(tdest != group))
        if outcome != 'commit':
            self._ref_drop(group)

    def _ref_drop(self, group):
        if group < self.groups:
            self.config[group].ref_drops += 1

    # Registers

    def _group_offset(self, addr):
        """(group, offset) of a group register address, or None."""
        if addr < GROUP_BASE:
            return None
        group, offset = divmod(addr - GROUP_BASE, GROUP_STRIDE)
        if group >= self.groups:
            return None
        return group, offset

    def write(self, edge, addr, value):
        self._call(edge)
        addr &= 0xFFC
        value &= MASK32
        resp = self._write_resp(addr, value)
        if resp == OKAY:
            if addr == POS_ADJUST:
                self._schedule(edge + WRITE_DELAY, PRIORITY_ADJUST,
                               self._adjust, value)
            else:
                self._schedule(edge + WRITE_DELAY, PRIORITY_WRITE,
                               self._write, addr, value)
        return resp

    def _write_resp(self, addr, value):
        if addr in (CONTROL, STATUS, IRQ_ENABLE, POS_ADJUST):
            return OKAY
        if addr == POS_SELECT:
            group, expiration = value & 0xF, (value >> 8) & 0x7
            ok = group < self.groups and expiration < EXPIRATIONS
            return OKAY if ok else SLVERR
        located = self._group_offset(addr)
        if located is None:
            return SLVERR
        offset = located[1]
        if offset == G_MAX_QTY:
            return OKAY if value <= QTY_MAX else SLVERR
        if offset in (G_CTRL, G_MASK, G_BAND, G_LONG, G_SHORT, G_THROTTLE):
            return OKAY
        return SLVERR

    def _write(self, edge, addr, value):
        if addr == CONTROL:
            self.control = value & 0x3
        elif addr == STATUS:
            self.status &= ~(value & 0x7)
        elif addr == IRQ_ENABLE:
            self.irq_enable = value & 0x7
        elif addr == POS_SELECT:
            self.pos_select = (value & 0xF, (value >> 8) & 0x7)
        else:
            group, offset = self._group_offset(addr)
            config = self.config[group]
            if offset == G_CTRL:
                config.kill = value & 1
                config.ref_required = (value >> 1) & 1
            elif offset == G_MASK:
                config.mask = value & FULL_MASK
            elif offset == G_MAX_QTY:
                config.max_qty = value
            elif offset == G_BAND:
                config.band = value
            elif offset == G_LONG:
                config.long = value
            elif offset == G_SHORT:
                config.short = value
            elif offset == G_THROTTLE:
                config.bucket.load(edge, value & 0xFF, value >> 16)

    def read(self, addr, edge=None):
        """Register read. Without an edge every pending event is applied
        first, which is only right once the gate is quiet."""
        self.advance(edge)
        addr &= 0xFFC
        value = self._read(addr)
        if value is None:
            return 0, SLVERR
        return value & MASK32, OKAY

    def _read(self, addr):
        group, expiration = self.pos_select
        leg = self.leg[group][expiration]
        if addr == ID:
            return ID_VALUE
        if addr == INFO:
            return self.groups | (self.slots.bit_length() - 1) << 8
        if addr == CONTROL:
            return self.control
        if addr == STATUS:
            return self.status | (STATUS_KILL_IN if self.kill_in_level else 0)
        if addr == IRQ_ENABLE:
            return self.irq_enable
        if addr == CANCELS:
            return self.cancels
        if addr == REPORTS:
            return self.reports
        if addr == OVERFILLS:
            return self.overfills
        if addr == UNEXPECTED:
            return self.unexpected
        if addr == SATURATIONS:
            return self.saturations
        if addr == POS_SELECT:
            return group | expiration << 8
        if addr == POS_ADJUST:
            return None
        if addr == POS_LO:
            self.capture[POS_LO] = leg.position & ((1 << 64) - 1)
        elif addr == BUY_LO:
            self.capture[BUY_LO] = leg.bought
        elif addr == SELL_LO:
            self.capture[SELL_LO] = leg.sold
        if addr in (POS_LO, BUY_LO, SELL_LO):
            return self.capture[addr]
        if addr in (POS_HI, BUY_HI, SELL_HI):
            return self.capture[addr - 4] >> 32
        if REJECTS_BASE + 4 <= addr <= REJECTS_BASE + 4 * len(REASONS):
            return self.rejects[(addr - REJECTS_BASE) // 4]

        located = self._group_offset(addr)
        if located is None:
            return None
        group, offset = located
        config = self.config[group]
        if offset == G_CTRL:
            return config.kill | config.ref_required << 1
        if offset == G_MASK:
            return config.mask
        if offset == G_MAX_QTY:
            return config.max_qty
        if offset == G_BAND:
            return config.band
        if offset == G_LONG:
            return config.long
        if offset == G_SHORT:
            return config.short
        if offset == G_THROTTLE:
            return config.bucket.burst | config.bucket.period << 16
        if offset == G_REF_STATE:
            return self.reference.state(group)
        if offset == G_PASSED:
            return config.passed
        if offset == G_REJECTED:
            return config.rejected
        if offset == G_REF_DROPS:
            return config.ref_drops
        return None
