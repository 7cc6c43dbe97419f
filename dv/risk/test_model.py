"""Risk gate model checked against cases worked by hand."""

import random

import pytest

from .model import (BUY, BUY_HI, BUY_LO, CANCEL, CANCELS, CONTROL, FILL,
                    FLAG_MALFORMED, FLAG_OVERFILL, FLAG_RELEASE,
                    FLAG_SATURATED, FLAG_UNEXPECTED, G_BAND, G_CTRL, G_LONG,
                    G_MASK, G_MAX_QTY, G_PASSED, G_REF_DROPS, G_REF_STATE,
                    G_REJECTED, G_SHORT, G_THROTTLE, ID, INFO, IRQ_ENABLE,
                    NEW, OKAY, OUT, OVERFILLS, POS_ADJUST, POS_HI, POS_LO,
                    POS_SELECT, REASONS, REJECTS_BASE, REPLACE,
                    REPLACE_REJECTED, REPLACED, REPORTS, SATURATIONS, SELL,
                    SELL_HI, SELL_LO, SLVERR, STATUS, UNEXPECTED, ModelError,
                    RiskModel, decode_reject, group_register, legs,
                    order_beat, report_beat, spread_instr)

SPREAD_0_1 = 6
SPREAD_1_3 = 12
SPREAD_4_5 = 20


class Bench:
    """Drives the model one transaction per edge, as a testbench would."""

    def __init__(self, groups=16, slots=1024):
        self.model = RiskModel(groups=groups, slots=slots)
        self.edge = 0

    def wait(self, cycles):
        self.edge += cycles

    def write(self, addr, value):
        resp = self.model.write(self.edge, addr, value)
        self.edge += 1
        if addr == POS_ADJUST:
            self.edge += 1
        return resp

    def group_write(self, group, offset, value):
        return self.write(group_register(group, offset), value)

    def read(self, addr):
        return self.model.read(addr, edge=self.edge)

    def group_read(self, group, offset):
        return self.read(group_register(group, offset))

    def order(self, opcode, slot, group, instr, side, price, qty, tag=0):
        beat = order_beat(opcode, slot, group, instr, side, price, qty, tag)
        return self.order_raw(beat)

    def order_raw(self, beat):
        result = self.model.order(self.edge, beat)
        self.edge += 1
        return result

    def reason(self, *args, **kwargs):
        """Reject reason of an order, 0 when it passes."""
        kind, beat = self.order(*args, **kwargs)
        return decode_reject(beat)['reason'] if kind == 'reject' else 0

    def new(self, slot, group, instr, side, qty, price=0):
        return self.reason(NEW, slot, group, instr, side, price, qty)

    def replace(self, slot, group, instr, side, qty, price=0):
        return self.reason(REPLACE, slot, group, instr, side, price, qty)

    def report(self, kind, slot, group, instr, side, qty=0, done=False):
        beat = report_beat(kind, slot, group, instr, side, qty, done)
        out = self.model.report(self.edge, beat)
        self.edge += 1
        assert out & ~(0x1F << 27) == beat
        return out & (0x1F << 27)

    def ref(self, group, instr, side, price, qty, seq, snapshot=False,
            start=False, end=False, error=False):
        """One update, head then tail. Returns the tail's edge."""
        head = price & 0xFFFFFFFF
        head |= qty << 32 | instr << 56 | side << 61 | int(snapshot) << 62
        tail = seq | int(start) << 32 | int(end) << 33 | int(error) << 34
        self.model.ref_beat(self.edge, head, 0, group)
        self.edge += 1
        self.model.ref_beat(self.edge, tail, 1, group)
        self.edge += 1
        return self.edge - 1

    def position(self, group, expiration):
        return self.model.position(group, expiration, edge=self.edge)

    def slot(self, slot):
        return self.model.slot_state(slot, edge=self.edge)


def reason(name):
    return REASONS[name]


@pytest.fixture
def bench():
    """Group 0 configured with room to trade and the kill cleared."""
    bench = Bench()
    configure(bench, 0)
    bench.write(CONTROL, 0)
    return bench


def configure(bench, group, long=1000, short=1000, max_qty=1000, band=0,
              ctrl=0, mask=0x1FFFFF):
    bench.group_write(group, G_LONG, long)
    bench.group_write(group, G_SHORT, short)
    bench.group_write(group, G_MAX_QTY, max_qty)
    bench.group_write(group, G_BAND, band)
    bench.group_write(group, G_CTRL, ctrl)
    bench.group_write(group, G_MASK, mask)


def make_live(bench, group, seq=1):
    """Empty LIVE book from a one-update snapshot that removes a quote."""
    bench.ref(group, 0, 0, 0, 0, seq, snapshot=True, start=True, end=True)
    return seq


# Numbering and beats

def test_legs():
    assert spread_instr(0, 1) == SPREAD_0_1
    assert spread_instr(1, 3) == SPREAD_1_3
    assert spread_instr(4, 5) == SPREAD_4_5
    assert legs(4, BUY) == [(4, BUY)]
    assert legs(4, SELL) == [(4, SELL)]
    assert legs(SPREAD_1_3, BUY) == [(1, BUY), (3, SELL)]
    assert legs(SPREAD_1_3, SELL) == [(1, SELL), (3, BUY)]


def test_beats_pass_unchanged(bench):
    beat = order_beat(NEW, 7, 0, 2, BUY, -5, 10, tag=0xCAFEF00D,
                      reserved=(1 << 17) - 1)
    assert bench.order_raw(beat) == ('order', beat)

    beat = order_beat(NEW, 7, 0, 2, BUY, -5, 10, tag=0x12345678)
    kind, reject = bench.order_raw(beat)
    assert kind == 'reject'
    assert reject == (0x12345678 | 7 << 32 | NEW << 44 | 0 << 48
                      | reason('SLOT_BUSY') << 56)


def test_report_beat_keeps_all_but_flags(bench):
    beat = report_beat(OUT, 9, 0, 3, SELL, qty=0x123456, flags=0x1F,
                       reserved=0xFFF)
    out = bench.model.report(bench.edge, beat)
    assert out == (beat & ~(0x1F << 27)) | FLAG_UNEXPECTED


# Reset and registers

def test_reset_values():
    bench = Bench(groups=4, slots=64)
    assert bench.read(ID) == (0x52534B31, OKAY)
    assert bench.read(INFO) == (4 | 6 << 8, OKAY)
    assert bench.read(CONTROL) == (1, OKAY)
    assert bench.read(STATUS) == (0, OKAY)
    assert bench.group_read(3, G_MASK) == (0x1FFFFF, OKAY)
    assert bench.group_read(3, G_REF_STATE) == (0, OKAY)
    assert bench.group_read(3, G_THROTTLE) == (0, OKAY)
    assert bench.new(0, 0, 0, BUY, 1) == reason('KILL')


def test_unmapped_and_read_only():
    bench = Bench(groups=4)
    for addr in (0x028, 0x02C, 0x050, 0x07C, 0x080, 0x0C8, 0x0FC,
                 group_register(0, 0x2C), group_register(0, 0x3C),
                 group_register(4, G_CTRL), 0xFFC):
        assert bench.read(addr) == (0, SLVERR), hex(addr)
        assert bench.write(addr, 1) == SLVERR, hex(addr)
    for addr in (ID, INFO, CANCELS, REPORTS, OVERFILLS, UNEXPECTED,
                 SATURATIONS, POS_LO, POS_HI, BUY_LO, BUY_HI, SELL_LO,
                 SELL_HI, REJECTS_BASE + 4, REJECTS_BASE + 68,
                 group_register(1, G_REF_STATE), group_register(1, G_PASSED),
                 group_register(1, G_REJECTED),
                 group_register(1, G_REF_DROPS)):
        assert bench.write(addr, 0) == SLVERR, hex(addr)
    assert bench.read(REJECTS_BASE + 68) == (0, OKAY)
    bench.wait(2)
    assert bench.read(ID) == (0x52534B31, OKAY)


def test_field_ranges():
    bench = Bench(groups=4)
    assert bench.group_write(1, G_MAX_QTY, 0xFFFFFF) == OKAY
    assert bench.group_write(1, G_MAX_QTY, 0x1000000) == SLVERR
    assert bench.write(POS_SELECT, 3 | 5 << 8) == OKAY
    assert bench.write(POS_SELECT, 4 | 0 << 8) == SLVERR
    assert bench.write(POS_SELECT, 0 | 6 << 8) == SLVERR
    assert bench.write(POS_SELECT, 1 | 2 << 8 | 0xF0 | 0xFFFF0000) == OKAY
    bench.wait(1)
    assert bench.group_read(1, G_MAX_QTY) == (0xFFFFFF, OKAY)
    assert bench.read(POS_SELECT) == (1 | 2 << 8, OKAY)

    # Bits outside a field
    bench.group_write(2, G_CTRL, 0xFFFFFFFF)
    bench.group_write(2, G_MASK, 0xFFFFFFFF)
    bench.group_write(2, G_THROTTLE, 0xFFFFFFFF)
    bench.write(CONTROL, 0xFFFFFFFC)
    bench.write(IRQ_ENABLE, 0xFFFFFFFF)
    bench.wait(1)
    assert bench.group_read(2, G_CTRL) == (0x3, OKAY)
    assert bench.group_read(2, G_MASK) == (0x1FFFFF, OKAY)
    assert bench.group_read(2, G_THROTTLE) == (0xFFFF00FF, OKAY)
    assert bench.read(CONTROL) == (0, OKAY)
    assert bench.read(IRQ_ENABLE) == (0x7, OKAY)


def test_write_takes_effect_one_edge_later():
    bench = Bench()
    configure(bench, 0)
    h = bench.edge
    bench.model.write(h, CONTROL, 0)
    assert bench.model.order(h, order_beat(NEW, 0, 0, 0, BUY, 0, 1))[0] \
        == 'reject'
    assert bench.model.order(h + 1, order_beat(NEW, 0, 0, 0, BUY, 0, 1)) \
        == ('order', order_beat(NEW, 0, 0, 0, BUY, 0, 1))


# Format and slot checks

def test_format_codes():
    bench = Bench(groups=4, slots=16)
    configure(bench, 0)
    bench.write(CONTROL, 0)
    for opcode in (0, 4, 5, 6, 7):
        assert bench.reason(opcode, 0, 0, 0, BUY, 0, 1) == reason('OPCODE')
    assert bench.reason(0, 20, 9, 25, BUY, 0, 0) == reason('OPCODE')
    assert bench.new(0, 4, 0, BUY, 1) == reason('GROUP')
    assert bench.new(0, 4, 21, BUY, 0) == reason('GROUP')
    assert bench.new(0, 0, 21, BUY, 0) == reason('INSTRUMENT')
    assert bench.new(20, 0, 31, BUY, 1) == reason('INSTRUMENT')
    assert bench.new(20, 0, 20, BUY, 0) == reason('ZERO_QTY')
    assert bench.new(16, 0, 20, BUY, 1) == reason('SLOT_RANGE')
    assert bench.replace(1023, 0, 0, BUY, 1) == reason('SLOT_RANGE')
    assert bench.new(15, 0, 20, BUY, 1) == 0

    # Counted per reason, and per group for a NEW or REPLACE whose group
    # is in range
    assert bench.read(REJECTS_BASE + 4 * reason('OPCODE')) == (6, OKAY)
    assert bench.read(REJECTS_BASE + 4 * reason('GROUP')) == (2, OKAY)
    assert bench.group_read(0, G_REJECTED) == (5, OKAY)
    assert bench.group_read(0, G_PASSED) == (1, OKAY)


def test_slot_codes(bench):
    assert bench.new(5, 0, 2, BUY, 10) == 0
    assert bench.new(5, 0, 2, BUY, 10) == reason('SLOT_BUSY')
    assert bench.replace(6, 0, 2, BUY, 10) == reason('NOT_OPEN')
    assert bench.replace(5, 0, 2, SELL, 10) == reason('MISMATCH')
    assert bench.replace(5, 0, 3, BUY, 10) == reason('MISMATCH')
    configure(bench, 1)
    assert bench.replace(5, 1, 2, BUY, 10) == reason('MISMATCH')
    assert bench.replace(5, 0, 2, BUY, 12) == 0
    assert bench.replace(5, 0, 2, SELL, 12) == reason('MISMATCH')
    assert bench.replace(5, 0, 2, BUY, 12) == reason('PENDING')

    # A done fill leaves the slot CLOSING while the replace is pending
    assert bench.report(FILL, 5, 0, 2, BUY, qty=10, done=True) == 0
    assert bench.slot(5)[0] == 'CLOSING'
    assert bench.new(5, 0, 2, BUY, 10) == reason('SLOT_BUSY')
    assert bench.replace(5, 0, 2, BUY, 10) == reason('NOT_OPEN')

    # Slot checks come before the kill
    bench.write(CONTROL, 1)
    assert bench.new(5, 0, 2, BUY, 10) == reason('SLOT_BUSY')
    assert bench.new(6, 0, 2, BUY, 10) == reason('KILL')


def test_cancel_always_passes():
    bench = Bench(groups=2, slots=4)
    assert bench.read(CONTROL) == (1, OKAY)
    for beat in (order_beat(CANCEL, 3, 0, 0, BUY, 0, 0),
                 order_beat(CANCEL, 1023, 15, 31, SELL, -1, 0xFFFFFF,
                            tag=0xFFFFFFFF, reserved=(1 << 17) - 1)):
        assert bench.order_raw(beat) == ('order', beat)
    assert bench.read(CANCELS) == (2, OKAY)
    assert bench.group_read(0, G_PASSED) == (0, OKAY)


# Kill

def test_kill_sources(bench):
    assert bench.new(0, 0, 0, BUY, 1) == 0

    # kill_in seen one edge after it is first sampled
    bench.model.kill_in(bench.edge, 1)
    assert bench.new(1, 0, 0, BUY, 1) == 0
    assert bench.new(2, 0, 0, BUY, 1) == reason('KILL')
    assert bench.read(STATUS) == (0x8, OKAY)
    assert bench.read(CONTROL) == (0, OKAY)
    bench.model.kill_in(bench.edge, 0)
    assert bench.new(2, 0, 0, BUY, 1) == reason('KILL')
    assert bench.new(2, 0, 0, BUY, 1) == 0

    # Group kill
    bench.group_write(0, G_CTRL, 1)
    assert bench.new(3, 0, 0, BUY, 1) == reason('GROUP_KILL')
    bench.write(CONTROL, 1)
    assert bench.new(3, 0, 0, BUY, 1) == reason('KILL')


def test_kill_in_held_through_reset(bench):
    k = bench.edge
    bench.model.kill_in(k, 1)
    assert bench.model.read(STATUS, edge=k + 1) == (0x8, OKAY)

    # Reset at r..r+2 clears the synchronizer while the pin stays high
    r = k + 2
    bench.model.reset()
    assert bench.model.read(STATUS, edge=r + 1) == (0, OKAY)
    end = r + 3
    bench.model.reset_end(end)

    # The pin is sampled again at end and seen from end + 1. CONTROL.KILL,
    # set by reset, is cleared by a write at end.
    assert bench.model.read(STATUS, edge=end) == (0, OKAY)
    bench.model.write(end, CONTROL, 0)
    kind, beat = bench.model.order(end, order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('KILL')
    assert bench.model.read(STATUS, edge=end + 1) == (0x8, OKAY)
    assert bench.model.read(CONTROL, edge=end + 1) == (0, OKAY)
    kind, beat = bench.model.order(end + 1,
                                   order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('KILL')

    # Falling, first sampled low at end + 2. Reset left G_MAX_QTY at 0.
    bench.model.kill_in(end + 2, 0)
    kind, beat = bench.model.order(end + 2,
                                   order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('KILL')
    assert bench.model.read(STATUS, edge=end + 2) == (0x8, OKAY)
    kind, beat = bench.model.order(end + 3,
                                   order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('MAX_QTY')
    assert bench.model.read(STATUS, edge=end + 3) == (0, OKAY)


def test_kill_in_changes_in_reset():
    bench = Bench()
    bench.write(CONTROL, 0)

    # A rise sampled at r - 1 is due at r, where reset drops it. The pin
    # is sampled again at the end of the reset.
    r = bench.edge + 1
    bench.model.kill_in(r - 1, 1)
    bench.model.reset()
    assert bench.model.read(STATUS, edge=r) == (0, OKAY)
    bench.model.reset_end(r + 2)
    assert bench.model.read(STATUS, edge=r + 2) == (0, OKAY)
    assert bench.model.read(STATUS, edge=r + 3) == (0x8, OKAY)

    # A pulse inside the reset never shows
    bench.model.kill_in(r + 5, 0)
    r = r + 10
    bench.model.reset()
    bench.model.kill_in(r + 1, 1)
    bench.model.kill_in(r + 2, 0)
    end = r + 4
    bench.model.reset_end(end)
    bench.model.write(end, CONTROL, 0)
    assert bench.model.read(STATUS, edge=end + 1) == (0, OKAY)
    kind, beat = bench.model.order(end + 1,
                                   order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('MAX_QTY')

    # A rise inside the reset is seen one edge after the reset ends, not
    # one edge after its own sampling edge
    r = end + 10
    bench.model.reset()
    bench.model.kill_in(r + 1, 1)
    end = r + 4
    bench.model.reset_end(end)
    bench.model.write(end, CONTROL, 0)
    assert bench.model.read(STATUS, edge=end) == (0, OKAY)
    assert bench.model.read(STATUS, edge=end + 1) == (0x8, OKAY)
    kind, beat = bench.model.order(end + 1,
                                   order_beat(NEW, 0, 0, 0, BUY, 0, 1))
    assert decode_reject(beat)['reason'] == reason('KILL')

    # Nothing but kill_in is taken in reset
    bench.model.reset()
    with pytest.raises(ModelError):
        bench.model.order(end + 10, order_beat(NEW, 0, 0, 0, BUY, 0, 1))


def test_kill_on_error_distance(bench):
    bench.write(CONTROL, 2)
    x = bench.edge
    assert bench.report(OUT, 100, 0, 0, BUY) == FLAG_UNEXPECTED
    for slot in range(4):
        assert bench.new(slot, 0, 0, BUY, 1) == 0
    assert bench.edge == x + 5
    assert bench.new(4, 0, 0, BUY, 1) == reason('KILL')
    assert bench.read(CONTROL) == (3, OKAY)
    assert bench.read(STATUS) == (0x2, OKAY)

    # Without KILL_ON_ERROR an error sets only the status
    bench.write(CONTROL, 0)
    bench.report(OUT, 100, 0, 0, BUY)
    bench.wait(10)
    assert bench.new(4, 0, 0, BUY, 1) == 0
    assert bench.read(UNEXPECTED) == (2, OKAY)


def test_error_kill_meets_software_clear():
    bench = Bench()
    bench.write(CONTROL, 2)
    x = bench.edge
    bench.report(OUT, 1, 0, 0, BUY)
    bench.model.write(x + 4, CONTROL, 2)
    assert bench.model.read(CONTROL, edge=x + 5) == (3, OKAY)


def test_adjust_error_kill_distance(bench):
    bench.write(CONTROL, 2)
    bench.write(POS_SELECT, 0)
    for _ in range(256):
        bench.write(POS_ADJUST, 0x7FFFFFFF)
        bench.wait(1)
    assert bench.position(0, 0)[0] == 256 * 0x7FFFFFFF
    assert bench.read(SATURATIONS) == (0, OKAY)
    h = bench.edge
    bench.model.write(h, POS_ADJUST, 0x7FFFFFFF)
    j = h + 1
    bench.edge = j + 1
    assert bench.position(0, 0)[0] == (1 << 39) - 1
    for slot in range(3):
        assert bench.new(slot, 0, 1, BUY, 1) == 0
    assert bench.edge == j + 4
    assert bench.new(3, 0, 1, BUY, 1) == 0
    assert bench.new(4, 0, 1, BUY, 1) == reason('KILL')
    assert bench.read(STATUS) == (0x4, OKAY)
    assert bench.read(SATURATIONS) == (1, OKAY)


def test_adjust_owns_its_edge(bench):
    h = bench.edge
    bench.model.write(h, POS_ADJUST, 5)
    with pytest.raises(ModelError):
        bench.model.order(h + 1, order_beat(NEW, 0, 0, 0, BUY, 0, 1))


# Mask and maximum quantity

def test_mask_and_max_qty(bench):
    bench.group_write(0, G_MASK, 0x1FFFFF & ~(1 << SPREAD_1_3))
    assert bench.new(0, 0, SPREAD_1_3, BUY, 1) == reason('DISABLED')
    assert bench.new(0, 0, SPREAD_0_1, BUY, 1) == 0
    bench.group_write(0, G_MAX_QTY, 50)
    assert bench.new(1, 0, 2, SELL, 51) == reason('MAX_QTY')
    assert bench.new(1, 0, 2, SELL, 50) == 0
    assert bench.replace(1, 0, 2, SELL, 51) == reason('MAX_QTY')
    bench.group_write(0, G_MAX_QTY, 0)
    assert bench.replace(1, 0, 2, SELL, 1) == reason('MAX_QTY')


# Price collar

def test_collar_example(bench):
    """Direct ask of 100, no bid, band 5."""
    bench.group_write(0, G_BAND, 5)
    make_live(bench, 0, seq=1)
    bench.ref(0, 4, 1, 100, 7, 2)
    assert bench.reason(NEW, 0, 0, 4, BUY, 105, 1) == 0
    assert bench.reason(NEW, 1, 0, 4, BUY, 106, 1) == reason('COLLAR')
    assert bench.reason(NEW, 1, 0, 4, SELL, 95, 1) == 0
    assert bench.reason(NEW, 2, 0, 4, SELL, 94, 1) == reason('COLLAR')


def test_collar_reference_choice(bench):
    bench.group_write(0, G_BAND, 0)
    make_live(bench, 0, seq=10)

    # Bid only: both sides collar against the bid
    bench.ref(0, SPREAD_0_1, 0, -20, 1, 11)
    assert bench.reason(NEW, 0, 0, SPREAD_0_1, BUY, -20, 1) == 0
    assert bench.reason(NEW, 1, 0, SPREAD_0_1, BUY, -19, 1) \
        == reason('COLLAR')
    assert bench.reason(NEW, 1, 0, SPREAD_0_1, SELL, -20, 1) == 0
    assert bench.reason(NEW, 2, 0, SPREAD_0_1, SELL, -21, 1) \
        == reason('COLLAR')

    # Both: a buy against the ask, a sell against the bid
    bench.ref(0, SPREAD_0_1, 1, -10, 1, 12)
    assert bench.reason(NEW, 2, 0, SPREAD_0_1, BUY, -10, 1) == 0
    assert bench.reason(NEW, 3, 0, SPREAD_0_1, BUY, -9, 1) \
        == reason('COLLAR')
    assert bench.reason(NEW, 3, 0, SPREAD_0_1, SELL, -21, 1) \
        == reason('COLLAR')

    # A quote of quantity 0 is absent: ask only
    bench.ref(0, SPREAD_0_1, 0, -20, 0, 13)
    assert bench.reason(NEW, 3, 0, SPREAD_0_1, SELL, -11, 1) \
        == reason('COLLAR')
    assert bench.reason(NEW, 3, 0, SPREAD_0_1, SELL, -10, 1) == 0


def test_no_reference(bench):
    bench.group_write(0, G_BAND, 0)
    assert bench.reason(NEW, 0, 0, 1, BUY, 1 << 30, 1) == 0
    bench.group_write(0, G_CTRL, 2)
    assert bench.reason(NEW, 1, 0, 1, BUY, 0, 1) == reason('NO_REF')

    # SYNC is not LIVE
    bench.ref(0, 1, 1, 50, 1, 100, snapshot=True, start=True)
    assert bench.group_read(0, G_REF_STATE) == (1, OKAY)
    assert bench.reason(NEW, 1, 0, 1, BUY, 0, 1) == reason('NO_REF')
    t = bench.ref(0, 1, 0, 40, 1, 101, snapshot=True, end=True)
    assert bench.edge == t + 1
    assert bench.group_read(0, G_REF_STATE) == (2, OKAY)
    assert bench.reason(NEW, 1, 0, 1, BUY, 51, 1) == reason('COLLAR')
    assert bench.reason(NEW, 1, 0, 1, BUY, 50, 1) == 0

    # A MAX_QTY failure comes before the reference
    bench.group_write(0, G_MAX_QTY, 1)
    bench.group_write(0, G_CTRL, 2)
    assert bench.reason(NEW, 2, 0, 2, BUY, 0, 2) == reason('MAX_QTY')
    assert bench.reason(NEW, 2, 0, 2, BUY, 0, 1) == reason('NO_REF')


def test_reference_at_tail_plus_one(bench):
    bench.group_write(0, G_CTRL, 2)
    make_live(bench, 0, seq=1)
    model = bench.model
    t = bench.edge + 1
    model.ref_beat(t - 1, 4 << 56 | 1 << 61 | 1 << 32 | 100, 0, 0)
    model.ref_beat(t, 2, 1, 0)
    assert model.order(t, order_beat(NEW, 0, 0, 4, BUY, 100, 1))[0] \
        == 'reject'
    assert model.order(t + 1, order_beat(NEW, 0, 0, 4, BUY, 100, 1))[0] \
        == 'order'


def test_collar_at_price_limits(bench):
    top = (1 << 31) - 1
    bottom = -(1 << 31)
    make_live(bench, 0, seq=1)

    # Ask at the bottom, band one below the widest: bound 2^31 - 2
    bench.ref(0, 0, 1, bottom, 1, 2)
    bench.group_write(0, G_BAND, 0xFFFFFFFE)
    assert bench.reason(NEW, 0, 0, 0, BUY, top, 1) == reason('COLLAR')
    assert bench.reason(NEW, 0, 0, 0, BUY, top - 1, 1) == 0
    bench.group_write(0, G_BAND, 0xFFFFFFFF)
    assert bench.reason(NEW, 1, 0, 0, BUY, top, 1) == 0

    # Bid at the top, band 0 and the widest
    bench.ref(0, 1, 0, top, 1, 3)
    bench.group_write(0, G_BAND, 0)
    assert bench.reason(NEW, 2, 0, 1, SELL, top - 1, 1) == reason('COLLAR')
    assert bench.reason(NEW, 2, 0, 1, SELL, top, 1) == 0
    bench.group_write(0, G_BAND, 0xFFFFFFFF)
    assert bench.reason(NEW, 3, 0, 1, SELL, bottom, 1) == 0

    # A wrapping 33-bit sum would take the ask at the top plus 1 as negative
    bench.ref(0, 2, 1, top, 1, 4)
    bench.group_write(0, G_BAND, 1)
    assert bench.reason(NEW, 4, 0, 2, BUY, top, 1) == 0
    assert bench.reason(NEW, 5, 0, 2, BUY, bottom, 1) == 0


# Position

def test_position_on_bought_and_sold_legs(bench):
    bench.group_write(0, G_LONG, 100)
    bench.group_write(0, G_SHORT, 70)
    assert bench.new(0, 0, 3, BUY, 60) == 0
    assert bench.new(1, 0, 3, BUY, 41) == reason('POSITION')
    assert bench.new(1, 0, 3, BUY, 40) == 0
    assert bench.position(0, 3) == (0, 100, 0)

    # A sell on the same leg has its own limit
    assert bench.new(2, 0, 3, SELL, 70) == 0
    assert bench.new(3, 0, 3, SELL, 1) == reason('POSITION')

    # A buy fill of 30 on slot 0: p = 30, B = 70, S = 70
    assert bench.report(FILL, 0, 0, 3, BUY, qty=30) == 0
    assert bench.position(0, 3) == (30, 70, 70)
    assert bench.new(3, 0, 3, BUY, 1) == reason('POSITION')
    assert bench.new(3, 0, 3, SELL, 30) == 0
    assert bench.new(4, 0, 3, SELL, 1) == reason('POSITION')
    assert bench.position(0, 3) == (30, 70, 100)


def test_position_on_spread_legs(bench):
    """Buying spread (1,3) buys expiration 1 and sells expiration 3."""
    bench.group_write(0, G_LONG, 50)
    bench.group_write(0, G_SHORT, 20)
    assert bench.new(0, 0, SPREAD_1_3, BUY, 21) == reason('POSITION')
    assert bench.new(0, 0, SPREAD_1_3, BUY, 20) == 0
    assert bench.position(0, 1) == (0, 20, 0)
    assert bench.position(0, 3) == (0, 0, 20)

    # Outright 1 shares the bought leg
    assert bench.new(1, 0, 1, BUY, 31) == reason('POSITION')
    assert bench.new(1, 0, 1, BUY, 30) == 0

    # A sell of the spread sells 1 and buys 3
    assert bench.new(2, 0, SPREAD_1_3, SELL, 21) == reason('POSITION')
    assert bench.new(2, 0, SPREAD_1_3, SELL, 20) == 0
    assert bench.position(0, 3) == (0, 20, 20)

    # Fill the spread buy: p1 = +20, p3 = -20
    assert bench.report(FILL, 0, 0, SPREAD_1_3, BUY, qty=20,
                        done=True) == FLAG_RELEASE
    assert bench.position(0, 1) == (20, 30, 20)
    assert bench.position(0, 3) == (-20, 20, 0)
    assert bench.new(0, 0, 3, SELL, 1) == reason('POSITION')
    assert bench.new(0, 0, 3, BUY, 50) == 0


def test_second_order_fits_only_after_first_rejected(bench):
    bench.group_write(0, G_LONG, 100)
    bench.group_write(0, G_MAX_QTY, 60)
    assert bench.new(0, 0, 5, BUY, 61) == reason('MAX_QTY')
    assert bench.new(1, 0, 5, BUY, 50) == 0
    assert bench.new(2, 0, 5, BUY, 60) == reason('POSITION')
    assert bench.new(3, 0, 5, BUY, 50) == 0


def test_lowered_limit(bench):
    """Slot 3 buys 80, the long limit drops to 50."""
    bench.group_write(0, G_LONG, 100)
    assert bench.new(3, 0, 2, BUY, 80, price=10) == 0
    bench.group_write(0, G_LONG, 50)

    assert bench.replace(3, 0, 2, BUY, 40, price=9) == 0
    assert bench.position(0, 2) == (0, 80, 0)
    assert bench.report(REPLACED, 3, 0, 2, BUY) == 0
    assert bench.position(0, 2) == (0, 40, 0)

    assert bench.replace(3, 0, 2, BUY, 40, price=8) == 0
    assert bench.report(REPLACE_REJECTED, 3, 0, 2, BUY) == 0
    kind, _ = bench.order(CANCEL, 3, 7, 31, SELL, 0, 0)
    assert kind == 'order'

    # Rise of 20 on p + B = 40 against 50
    assert bench.replace(3, 0, 2, BUY, 60) == reason('POSITION')
    assert bench.replace(3, 0, 2, BUY, 50) == 0
    assert bench.position(0, 2) == (0, 50, 0)


def test_replace_after_overfill(bench):
    bench.group_write(0, G_LONG, 100)
    assert bench.new(0, 0, 0, BUY, 60) == 0
    assert bench.new(1, 0, 0, BUY, 40) == 0
    assert bench.report(FILL, 0, 0, 0, BUY, qty=90) == FLAG_OVERFILL
    assert bench.position(0, 0) == (90, 40, 0)
    assert bench.slot(0) == ('OPEN', 0, 0, False)

    # p + B = 130 is above the limit, yet lowering slot 1 passes
    assert bench.replace(1, 0, 0, BUY, 20, price=3) == 0
    assert bench.replace(0, 0, 0, BUY, 1) == reason('POSITION')
    assert bench.report(OUT, 0, 0, 0, BUY) == FLAG_RELEASE
    assert bench.report(REPLACED, 1, 0, 0, BUY) == 0
    assert bench.position(0, 0) == (90, 20, 0)


def test_saturation_on_both_ends(bench):
    bench.write(POS_SELECT, 1 << 8)
    for _ in range(256):
        bench.write(POS_ADJUST, 0x80000000)
        bench.wait(1)
    assert bench.position(0, 1)[0] == -(1 << 39)
    assert bench.read(SATURATIONS) == (0, OKAY)

    # Selling the spread buys expiration 1, which is far from its limit
    assert bench.new(0, 0, SPREAD_0_1, SELL, 5) == 0
    assert bench.report(FILL, 0, 0, SPREAD_0_1, BUY, qty=2) \
        == FLAG_SATURATED | FLAG_UNEXPECTED
    assert bench.position(0, 0) == (2, 0, 5)
    assert bench.position(0, 1) == (-(1 << 39), 5, 0)
    assert bench.report(FILL, 0, 0, SPREAD_0_1, SELL, qty=1) == 0
    assert bench.position(0, 0) == (1, 0, 4)
    assert bench.position(0, 1) == (-(1 << 39) + 1, 4, 0)

    bench.wait(5)
    bench.write(IRQ_ENABLE, 0x4)
    assert bench.model.irq(edge=bench.edge)
    assert bench.read(POS_LO) == (0x01, OKAY)
    assert bench.read(POS_HI) == (0xFFFFFF80, OKAY)
    assert bench.read(SATURATIONS) == (1, OKAY)
    assert bench.read(STATUS) == (0x6, OKAY)


# Throttle

def test_throttle_refill_edges(bench):
    h = bench.edge
    bench.model.write(h, group_register(0, G_THROTTLE), 2 | 10 << 16)
    w = h + 1
    model = bench.model

    def reason_at(edge, slot):
        kind, beat = model.order(edge, order_beat(NEW, slot, 0, 0, BUY, 0, 1))
        return decode_reject(beat)['reason'] if kind == 'reject' else 0

    assert reason_at(w, 0) == 0
    assert reason_at(w + 1, 1) == 0
    assert reason_at(w + 2, 2) == reason('THROTTLE')
    assert reason_at(w + 9, 2) == reason('THROTTLE')
    assert reason_at(w + 10, 2) == 0
    assert reason_at(w + 11, 3) == reason('THROTTLE')

    # Refills past the burst are lost
    assert reason_at(w + 100, 3) == 0
    assert reason_at(w + 101, 4) == 0
    assert reason_at(w + 102, 5) == reason('THROTTLE')

    # The token at W + 110 is taken at W + 110, so W + 111 finds none
    assert reason_at(w + 110, 5) == 0
    assert reason_at(w + 111, 6) == reason('THROTTLE')

    # A full bucket gives its token at W + 3 before the refill at W + 4
    model.write(w + 200, group_register(0, G_THROTTLE), 1 | 4 << 16)
    w = w + 201
    assert reason_at(w + 3, 6) == 0
    assert reason_at(w + 4, 7) == 0
    assert reason_at(w + 5, 8) == reason('THROTTLE')


def test_throttle_takes_only_from_passing_orders(bench):
    bench.group_write(0, G_LONG, 5)
    bench.group_write(0, G_THROTTLE, 1 | 1000 << 16)
    assert bench.new(0, 0, 0, BUY, 6) == reason('POSITION')
    assert bench.new(0, 0, 0, BUY, 5) == 0
    assert bench.replace(0, 0, 0, BUY, 4) == reason('THROTTLE')
    kind, _ = bench.order(CANCEL, 0, 0, 0, BUY, 0, 0)
    assert kind == 'order'


def test_throttle_off_and_empty(bench):
    bench.group_write(0, G_THROTTLE, 0 | 5 << 16)
    for slot in range(3):
        assert bench.new(slot, 0, 0, BUY, 1) == reason('THROTTLE')
    bench.group_write(0, G_THROTTLE, 0)
    assert bench.new(0, 0, 0, BUY, 1) == 0

    # Reset leaves the throttle off
    bench.model.reset()
    bench.model.reset_end(bench.edge)
    bench.write(CONTROL, 0)
    configure(bench, 0)
    assert bench.new(0, 0, 0, BUY, 1) == 0


# Slots and reports

def test_done_fill_with_replace_pending_then_answer():
    for answer in (REPLACED, REPLACE_REJECTED):
        bench = Bench()
        configure(bench, 0)
        bench.write(CONTROL, 2)

        assert bench.new(5, 0, 0, BUY, 10) == 0
        assert bench.replace(5, 0, 0, BUY, 20) == 0
        assert bench.position(0, 0) == (0, 20, 0)
        assert bench.report(FILL, 5, 0, 0, BUY, qty=10, done=True) == 0
        assert bench.slot(5) == ('CLOSING', 0, 10, True)
        assert bench.position(0, 0) == (10, 0, 0)

        # A fill of 0 on a CLOSING slot is no overfill
        assert bench.report(FILL, 5, 0, 0, BUY, qty=0) == 0
        assert bench.report(answer, 5, 0, 0, BUY) == FLAG_RELEASE
        assert bench.slot(5)[0] == 'FREE'

        bench.wait(5)
        assert bench.read(CONTROL) == (2, OKAY)
        assert bench.new(5, 0, 0, BUY, 30) == 0
        assert bench.replace(5, 0, 0, BUY, 50) == 0
        assert bench.position(0, 0) == (10, 50, 0)
        assert bench.report(answer, 5, 0, 0, BUY) == 0
        expected = 50 if answer == REPLACED else 30
        assert bench.position(0, 0) == (10, expected, 0)


def test_out_with_replace_pending(bench):
    assert bench.new(1, 0, SPREAD_4_5, SELL, 10) == 0
    assert bench.replace(1, 0, SPREAD_4_5, SELL, 4) == 0
    assert bench.position(0, 4) == (0, 0, 10)
    assert bench.report(OUT, 1, 0, SPREAD_4_5, SELL) == 0
    assert bench.slot(1) == ('CLOSING', 10, 4, True)
    assert bench.position(0, 4) == (0, 0, 0)
    assert bench.position(0, 5) == (0, 0, 0)
    assert bench.report(FILL, 1, 0, SPREAD_4_5, SELL, qty=3) \
        == FLAG_OVERFILL
    assert bench.position(0, 4) == (-3, 0, 0)
    assert bench.position(0, 5) == (3, 0, 0)
    assert bench.report(OUT, 1, 0, SPREAD_4_5, SELL) == FLAG_UNEXPECTED
    assert bench.report(REPLACED, 1, 0, SPREAD_4_5, SELL) == FLAG_RELEASE


def test_fill_with_replace_pending(bench):
    assert bench.new(0, 0, 2, SELL, 10) == 0
    assert bench.replace(0, 0, 2, SELL, 20) == 0
    assert bench.report(FILL, 0, 0, 2, SELL, qty=5) == 0
    assert bench.slot(0) == ('OPEN', 5, 15, True)
    assert bench.position(0, 2) == (-5, 0, 15)
    assert bench.report(REPLACED, 0, 0, 2, SELL) == 0
    assert bench.position(0, 2) == (-5, 0, 15)

    assert bench.replace(0, 0, 2, SELL, 6) == 0
    assert bench.report(FILL, 0, 0, 2, SELL, qty=12) == 0
    assert bench.slot(0) == ('OPEN', 3, 0, True)
    assert bench.position(0, 2) == (-17, 0, 3)
    assert bench.report(REPLACE_REJECTED, 0, 0, 2, SELL) == 0
    assert bench.position(0, 2) == (-17, 0, 3)
    assert bench.report(FILL, 0, 0, 2, SELL, qty=4) == FLAG_OVERFILL
    assert bench.slot(0) == ('OPEN', 0, 0, False)
    assert bench.position(0, 2) == (-21, 0, 0)
    assert bench.report(OUT, 0, 0, 2, SELL) == FLAG_RELEASE


def test_unexpected_reports(bench):
    configure(bench, 1)

    # Fills move positions by their own instrument and side
    assert bench.report(FILL, 9, 1, SPREAD_0_1, SELL, qty=7) \
        == FLAG_UNEXPECTED
    assert bench.position(1, 0) == (-7, 0, 0)
    assert bench.position(1, 1) == (7, 0, 0)

    assert bench.new(9, 0, 0, BUY, 10) == 0
    assert bench.report(FILL, 9, 0, 0, SELL, qty=2) == FLAG_UNEXPECTED
    assert bench.report(FILL, 9, 1, 0, BUY, qty=2) == FLAG_UNEXPECTED
    assert bench.report(FILL, 9, 0, 1, BUY, qty=2) == FLAG_UNEXPECTED
    assert bench.slot(9) == ('OPEN', 10, 0, False)
    assert bench.position(0, 0) == (-2, 10, 0)
    assert bench.position(1, 0) == (-5, 0, 0)
    assert bench.report(REPLACED, 9, 0, 0, BUY) == FLAG_UNEXPECTED
    assert bench.report(REPLACE_REJECTED, 9, 0, 0, BUY) == FLAG_UNEXPECTED
    assert bench.report(OUT, 8, 0, 0, BUY) == FLAG_UNEXPECTED
    assert bench.report(OUT, 9, 0, 0, BUY, qty=99, done=True) \
        == FLAG_RELEASE
    bench.wait(5)
    assert bench.read(UNEXPECTED) == (7, OKAY)
    assert bench.read(REPORTS) == (8, OKAY)
    assert bench.read(STATUS) == (0x2, OKAY)
    assert not bench.model.irq(edge=bench.edge)
    bench.write(IRQ_ENABLE, 0x2)
    assert bench.model.irq(edge=bench.edge)
    bench.write(STATUS, 0xF)
    assert bench.read(STATUS) == (0, OKAY)
    assert not bench.model.irq(edge=bench.edge)


def test_malformed_reports():
    bench = Bench(groups=2, slots=8)
    configure(bench, 0)
    bench.write(CONTROL, 0)
    assert bench.new(3, 0, 0, BUY, 10) == 0
    malformed = FLAG_MALFORMED | FLAG_UNEXPECTED
    assert bench.report(FILL, 3, 2, 0, BUY, qty=1) == malformed
    assert bench.report(FILL, 3, 0, 21, BUY, qty=1) == malformed
    assert bench.report(FILL, 11, 0, 0, BUY, qty=1) == malformed
    assert bench.report(OUT, 11, 0, 0, BUY) == malformed
    assert bench.position(0, 0) == (0, 10, 0)
    assert bench.slot(3) == ('OPEN', 10, 0, False)


def test_overfill_counts_and_irq(bench):
    assert bench.new(0, 0, 0, BUY, 5) == 0
    assert bench.report(FILL, 0, 0, 0, BUY, qty=6, done=True) \
        == FLAG_OVERFILL | FLAG_RELEASE
    assert bench.read(OVERFILLS) == (0, OKAY)
    bench.wait(5)
    assert bench.read(OVERFILLS) == (1, OKAY)
    assert bench.read(STATUS) == (0x1, OKAY)
    bench.write(IRQ_ENABLE, 0x6)
    assert not bench.model.irq(edge=bench.edge)
    bench.write(IRQ_ENABLE, 0x1)
    assert bench.model.irq(edge=bench.edge)


def test_status_set_meets_clear():
    # The unexpected OUT at x sets its status bit at x + 5, the same edge at
    # which the clear takes effect, so the bit ends set. A clear one edge
    # later wins.
    bench = Bench()
    x = bench.edge + 1
    bench.model.report(x, report_beat(OUT, 0, 0, 0, BUY))
    bench.model.write(x + 4, STATUS, 0x7)
    assert bench.model.read(STATUS, edge=x + 5) == (0x2, OKAY)
    bench.model.write(x + 5, STATUS, 0x7)
    assert bench.model.read(STATUS, edge=x + 6) == (0x0, OKAY)


def test_position_capture():
    bench = Bench()
    configure(bench, 2)
    bench.write(CONTROL, 0)
    bench.write(POS_SELECT, 2 | 3 << 8)
    bench.write(POS_ADJUST, 0xFFFFFFFE)
    assert bench.new(0, 2, 3, SELL, 7) == 0
    assert bench.read(POS_LO) == (0xFFFFFFFE, OKAY)
    assert bench.read(SELL_LO) == (7, OKAY)
    assert bench.read(BUY_LO) == (0, OKAY)

    # The high half comes from the capture, not the present value
    bench.write(POS_ADJUST, 0x7FFFFFFF)
    bench.write(POS_ADJUST, 0x7FFFFFFF)
    assert bench.read(POS_HI) == (0xFFFFFFFF, OKAY)
    assert bench.read(POS_LO) == (0xFFFFFFFC, OKAY)
    assert bench.read(POS_HI) == (0, OKAY)

    # 257 buys of 0xFFFFFF make B = 0x1_00FF_FEFF on a short position
    bench.write(POS_SELECT, 2 | 4 << 8)
    bench.write(POS_ADJUST, 0x80000000)
    bench.group_write(2, G_LONG, 0xFFFFFFFF)
    bench.group_write(2, G_MAX_QTY, 0xFFFFFF)
    for slot in range(257):
        assert bench.new(slot + 1, 2, 4, BUY, 0xFFFFFF) == 0
    assert bench.read(BUY_HI) == (0, OKAY)
    assert bench.read(BUY_LO) == (0x00FFFEFF, OKAY)
    assert bench.read(BUY_HI) == (1, OKAY)
    assert bench.read(SELL_LO) == (0, OKAY)
    assert bench.read(SELL_HI) == (0, OKAY)


def test_counters_per_group(bench):
    configure(bench, 3, max_qty=4)
    assert bench.new(0, 3, 0, BUY, 5) == reason('MAX_QTY')
    assert bench.new(0, 3, 0, BUY, 4) == 0
    assert bench.replace(0, 3, 0, BUY, 3) == 0
    assert bench.reason(0, 0, 3, 0, BUY, 0, 1) == reason('OPCODE')
    bench.order(CANCEL, 0, 3, 0, BUY, 0, 0)
    assert bench.group_read(3, G_PASSED) == (2, OKAY)
    assert bench.group_read(3, G_REJECTED) == (1, OKAY)
    assert bench.read(REJECTS_BASE + 4 * reason('MAX_QTY')) == (1, OKAY)
    assert bench.read(CANCELS) == (1, OKAY)


# Reference feed

def test_reference_gap_and_snapshot(bench):
    bench.group_write(0, G_BAND, 0)
    bench.group_write(0, G_CTRL, 2)
    bench.ref(0, 0, 1, 100, 1, 50, snapshot=True, start=True, end=True)
    assert bench.reason(NEW, 0, 0, 0, BUY, 100, 1) == 0

    # In sequence, then a gap
    bench.ref(0, 0, 1, 90, 1, 51)
    assert bench.reason(NEW, 1, 0, 0, BUY, 91, 1) == reason('COLLAR')
    bench.ref(0, 0, 1, 95, 1, 53)
    assert bench.group_read(0, G_REF_STATE) == (0, OKAY)
    assert bench.reason(NEW, 1, 0, 0, BUY, 91, 1) == reason('NO_REF')
    bench.ref(0, 0, 1, 95, 1, 54)
    assert bench.group_read(0, G_REF_DROPS) == (2, OKAY)

    # A snapshot start clears the book: the old ask of 90 is gone
    bench.ref(0, 0, 0, 80, 1, 60, snapshot=True, start=True)
    bench.ref(0, 3, 1, 5, 1, 61, snapshot=True, end=True)
    assert bench.group_read(0, G_REF_STATE) == (2, OKAY)
    assert bench.reason(NEW, 1, 0, 0, BUY, 81, 1) == reason('COLLAR')
    assert bench.reason(NEW, 1, 0, 0, BUY, 80, 1) == 0

    # Old and duplicate snapshot start
    bench.ref(0, 0, 0, 70, 1, 61)
    bench.ref(0, 0, 0, 70, 1, 55, snapshot=True, start=True, end=True)
    assert bench.group_read(0, G_REF_DROPS) == (4, OKAY)
    assert bench.reason(NEW, 2, 0, 0, BUY, 80, 1) == 0


def test_reference_framing():
    bench = Bench(groups=4)
    configure(bench, 1, band=0)
    bench.write(CONTROL, 0)
    model = bench.model
    make_live(bench, 1, seq=1)

    def beat(data, last, dest):
        model.ref_beat(bench.edge, data, last, dest)
        bench.wait(1)

    head = 2 << 56 | 1 << 61 | 1 << 32 | 10

    # Lone tail, a head broken by the next head, a TDEST change
    beat(2, 1, 1)
    beat(head, 0, 1)
    beat(head, 0, 1)
    beat(2, 1, 2)
    beat(head | 21 << 56, 0, 1)
    beat(2, 1, 1)
    beat(head, 0, 1)
    beat(2 | 1 << 34, 1, 1)
    assert bench.group_read(1, G_REF_DROPS) == (5, OKAY)
    assert bench.group_read(2, G_REF_DROPS) == (0, OKAY)

    # Groups past the instance are dropped and not counted
    beat(head, 0, 9)
    beat(2, 1, 9)
    beat(2, 1, 12)
    beat(head, 0, 1)
    beat(2, 1, 1)
    assert [bench.group_read(g, G_REF_DROPS)[0] for g in range(4)] \
        == [0, 5, 0, 0]
    assert bench.group_read(1, G_REF_STATE) == (2, OKAY)
    assert bench.reason(NEW, 0, 1, 2, BUY, 11, 1) == reason('COLLAR')
    assert bench.reason(NEW, 0, 1, 2, BUY, 10, 1) == 0


# Self-consistency under random traffic

def test_random_reservations_add_up():
    """B and S always equal the sum of R over the slots on each leg."""
    rng = random.Random(7)
    bench = Bench(groups=2, slots=16)
    configure(bench, 0, long=300, short=300, max_qty=40)
    configure(bench, 1, long=300, short=300, max_qty=40)
    bench.write(CONTROL, 0)
    kinds = [FILL, OUT, REPLACED, REPLACE_REJECTED]
    for _ in range(5000):
        slot = rng.randrange(16)
        group = rng.randrange(2)
        instr = rng.choice([0, 3, SPREAD_0_1, SPREAD_1_3, SPREAD_4_5])
        side = rng.randrange(2)
        entry = bench.model.slot[slot]
        if entry.state != 'FREE' and rng.random() < 0.8:
            group, instr, side = entry.group, entry.instr, entry.side
        if rng.random() < 0.5:
            opcode = rng.choice([NEW, NEW, REPLACE, REPLACE, CANCEL])
            bench.order(opcode, slot, group, instr, side, 0,
                        rng.randrange(1, 45))
        else:
            bench.report(rng.choice(kinds), slot, group, instr, side,
                         qty=rng.randrange(0, 30),
                         done=rng.random() < 0.3)

        expected = {}
        for entry in bench.model.slot:
            if entry.state == 'CLOSING':
                assert entry.pending
            for expiration, direction in legs(entry.instr, entry.side):
                key = (entry.group, expiration, direction)
                expected[key] = expected.get(key, 0) + entry.reservation()
        for group in range(2):
            for expiration in range(6):
                _, bought, sold = bench.position(group, expiration)
                assert bought == expected.get((group, expiration, BUY), 0)
                assert sold == expected.get((group, expiration, SELL), 0)


def test_kill_on_error_judged_at_its_edge():
    # An error accepted at x kills at x + 5 when KILL_ON_ERROR is set just
    # before that edge, even if it was set after the error was accepted. A
    # write that takes effect at x + 5 itself comes too late.
    bench = Bench()
    x = bench.edge + 1
    bench.model.write(x - 1, CONTROL, 0x0)
    bench.model.report(x, report_beat(OUT, 0, 0, 0, BUY))
    bench.model.write(x + 1, CONTROL, 0x2)
    assert bench.model.read(CONTROL, edge=x + 4) == (0x2, OKAY)
    assert bench.model.read(CONTROL, edge=x + 5) == (0x3, OKAY)

    y = x + 10
    bench.model.write(y - 1, CONTROL, 0x0)
    bench.model.report(y, report_beat(OUT, 0, 0, 0, BUY))
    bench.model.write(y + 4, CONTROL, 0x2)
    assert bench.model.read(CONTROL, edge=y + 5) == (0x2, OKAY)
