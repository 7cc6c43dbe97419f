"""Order-book builder model checked against cases worked by hand."""

import pytest

from .model import (ADD, ASK, BID, DELETE, DEPTH_CTRL, DEPTH_PRICE, DEPTH_QTY,
                    DEPTH_QTY_HI, DEPTH_SIDE, DUPLICATE_ID, DUPLICATES, ERRORS,
                    EXECUTE, FRAMING, FREE_LEAVES, G_LEAF_CEILING,
                    G_LEAF_COUNT, G_ORDER_CEILING, G_ORDER_COUNT, G_OUT_SEQ,
                    G_STATE, GAPS, HASH_ROWS, ID, INFO, IRQ_ENABLE, LEVEL_FULL,
                    LIVE, MARK, MODIFY, ORDER_FULL, OVER_EXECUTE,
                    PUBLISH_ENABLE, RECOVERY, REPUBLISH, STALE, STALE_DROPS,
                    STATUS, STICKY, SYNC, UNKNOWN_ID, UNROUTED, UNROUTED_CODE,
                    BookModel, bucket_index, counter_register, group_register,
                    head_beat, tail_beat)

# Entries used below (2 x instrument + side)
E0_BID = 0
E0_ASK = 1
E3_BID = 6
E3_ASK = 7


class Feed:
    """Sends messages to the model with the next sequence of each group."""

    def __init__(self, model):
        self.model = model
        self.seq = {}

    def send(self, opcode, order_id=0, price=0, qty=0, instr=0, side=BID,
             group=0, seq=None, **flags):
        if seq is None:
            seq = self.seq.get(group, 1)
        self.seq[group] = seq + 1
        return self.model.send(group, opcode, order_id, price, qty, seq,
                               instr, side, **flags)

    def snapshot(self, group=0, seq=None, end=True, opcode=MARK, **fields):
        """A snapshot start, and also its end unless told otherwise."""
        return self.send(opcode, group=group, seq=seq, snapshot=True,
                         start=True, end=end, **fields)

    def add(self, order_id, price, qty, instr=0, side=BID, group=0, **kw):
        return self.send(ADD, order_id, price, qty, instr, side, group, **kw)

    def modify(self, order_id, price, qty, instr=0, side=BID, group=0, **kw):
        return self.send(MODIFY, order_id, price, qty, instr, side, group,
                         **kw)

    def delete(self, order_id, instr=0, side=BID, group=0, **kw):
        return self.send(DELETE, order_id, 0, 0, instr, side, group, **kw)

    def execute(self, order_id, qty, instr=0, side=BID, group=0, **kw):
        return self.send(EXECUTE, order_id, 0, qty, instr, side, group, **kw)


def live_feed(groups=16, bucket_bits=12, leaf_bits=10, live=(0,)):
    model = BookModel(groups=groups, bucket_bits=bucket_bits,
                      leaf_bits=leaf_bits)
    feed = Feed(model)
    for group in live:
        assert feed.snapshot(group=group) == 'applied'
        model.take_log(group)
    return model, feed


def reg(model, addr):
    value, ok = model.read_reg(addr)
    assert ok
    return value


def greg(model, group, offset):
    return reg(model, group_register(group, offset))


# Registers


def test_reset_values():
    model = BookModel()
    expected = {
        ID: 0x41444D30,
        INFO: 0xAC10,
        UNROUTED: 0,
        STATUS: 1,
        STICKY: 0,
        IRQ_ENABLE: 0,
        RECOVERY: 0xFFFF,
        PUBLISH_ENABLE: 0,
        REPUBLISH: 0,
        FREE_LEAVES: 1024,
        DEPTH_SIDE: 0,
        DEPTH_CTRL: 0,
        DEPTH_PRICE: 0,
        DEPTH_QTY: 0,
        DEPTH_QTY_HI: 0,
    }
    for addr, value in expected.items():
        assert model.read_reg(addr) == (value, True), hex(addr)
    for group in (0, 15):
        assert greg(model, group, G_STATE) == STALE
        assert greg(model, group, G_OUT_SEQ) == 0
        assert greg(model, group, G_ORDER_CEILING) == 16384
        assert greg(model, group, G_LEAF_CEILING) == 1024
        assert greg(model, group, G_ORDER_COUNT) == 0
        assert greg(model, group, G_LEAF_COUNT) == 0
        for code in range(10):
            assert reg(model, counter_register(group, code)) == 0
    assert model.irq == 0


def test_reduced_info_recovery_and_ceilings():
    model = BookModel(groups=4, bucket_bits=5, leaf_bits=6)
    assert reg(model, INFO) == 0x6504
    assert reg(model, RECOVERY) == 0xF
    assert reg(model, FREE_LEAVES) == 64
    assert greg(model, 3, G_LEAF_CEILING) == 64
    assert greg(model, 3, G_ORDER_CEILING) == 16384


def test_status_shows_the_sweep_until_the_feed_starts():
    model = BookModel()
    assert reg(model, STATUS) == 1
    model.sweep_done()
    assert reg(model, STATUS) == 0
    model.reset()
    assert reg(model, STATUS) == 1


def test_unmapped_addresses_and_read_only_refusals():
    model = BookModel(groups=4)
    for addr in (0x028, 0x02C, 0x044, 0x0FC, 0x200, 0x23C, 0x500, 0xFFC):
        assert model.read_reg(addr) == (0, False), hex(addr)
        assert not model.write_reg(addr, 1), hex(addr)

    for addr in (ID, INFO, STATUS, RECOVERY, FREE_LEAVES, DEPTH_PRICE,
                 DEPTH_QTY, DEPTH_QTY_HI):
        before = model.read_reg(addr)
        assert not model.write_reg(addr, 0x1234), hex(addr)
        assert model.read_reg(addr) == before
    for offset in (G_STATE, G_ORDER_COUNT, G_LEAF_COUNT):
        assert not model.write_reg(group_register(1, offset), 3)
        assert greg(model, 1, offset) == 0

    # Group block 3 is the last one mapped at 4 groups
    assert model.read_reg(group_register(3, G_LEAF_CEILING)) == (1024, True)


def test_ceiling_ranges():
    model = BookModel(leaf_bits=6)
    assert not model.write_reg(group_register(2, G_ORDER_CEILING), 16385)
    assert greg(model, 2, G_ORDER_CEILING) == 16384
    assert model.write_reg(group_register(2, G_ORDER_CEILING), 0)
    assert greg(model, 2, G_ORDER_CEILING) == 0
    assert model.write_reg(group_register(2, G_ORDER_CEILING), 16384)

    assert not model.write_reg(group_register(2, G_LEAF_CEILING), 65)
    assert not model.write_reg(group_register(2, G_LEAF_CEILING), 0xFFFFFFFF)
    assert greg(model, 2, G_LEAF_CEILING) == 64
    assert model.write_reg(group_register(2, G_LEAF_CEILING), 64)
    assert model.write_reg(group_register(2, G_LEAF_CEILING), 0)
    assert greg(model, 2, G_LEAF_CEILING) == 0


def test_address_low_bits_are_ignored():
    model = BookModel()
    assert model.write_reg(group_register(1, G_ORDER_CEILING) | 3, 77)
    assert reg(model, group_register(1, G_ORDER_CEILING) | 1) == 77
    assert model.read_reg(ID | 2) == (0x41444D30, True)


def test_depth_side_refusals():
    model = BookModel(groups=4)
    assert model.write_reg(DEPTH_SIDE, 0x00052903)
    assert reg(model, DEPTH_SIDE) == 0x00052903

    # Entry 42 and group 4 are out of range
    assert not model.write_reg(DEPTH_SIDE, 0x00002A00)
    assert not model.write_reg(DEPTH_SIDE, 0x00000004)
    assert reg(model, DEPTH_SIDE) == 0x00052903


def test_counters_clear_on_any_write_and_saturate():
    model = BookModel()
    for _ in range(3):
        model.beat(tail_beat(1), 1, 2)
    addr = counter_register(2, FRAMING)
    assert reg(model, addr) == 3
    assert model.write_reg(addr, 0xDEADBEEF)
    assert reg(model, addr) == 0

    for _ in range(0x10005):
        model.beat(tail_beat(1), 1, 2)
    assert reg(model, addr) == 0xFFFF
    assert model.write_reg(addr, 0)
    model.beat(tail_beat(1), 1, 2)
    assert reg(model, addr) == 1


def test_sticky_w1c_and_irq():
    model = BookModel(groups=4)
    model.beat(tail_beat(1), 1, 1)
    model.beat(tail_beat(1), 1, 9)
    assert reg(model, STICKY) == (1 << FRAMING) | (1 << UNROUTED_CODE)
    assert model.irq == 0

    assert model.write_reg(IRQ_ENABLE, 0xFFFFFFFF)
    assert reg(model, IRQ_ENABLE) == 0x7FF
    assert model.irq == 1

    assert model.write_reg(STICKY, 1 << FRAMING)
    assert reg(model, STICKY) == 1 << UNROUTED_CODE
    assert model.irq == 1
    assert model.write_reg(IRQ_ENABLE, 1 << FRAMING)
    assert model.irq == 0
    assert model.write_reg(STICKY, 0xFFFFFFFF)
    assert reg(model, STICKY) == 0


def test_unrouted_counter_clears():
    model = BookModel(groups=4)
    model.beat(tail_beat(1), 1, 4)
    model.beat(tail_beat(1), 1, 15)
    assert reg(model, UNROUTED) == 2
    assert model.unrouted == 2
    assert model.write_reg(UNROUTED, 5)
    assert reg(model, UNROUTED) == 0


def test_publish_enable_republish_and_out_seq_log():
    model = BookModel(groups=4)
    assert model.write_reg(PUBLISH_ENABLE, 0b0101)
    assert reg(model, PUBLISH_ENABLE) == 0b0101
    assert model.write_reg(PUBLISH_ENABLE, 0b0110)
    assert model.take_log(0) == [('enable',), ('disable',)]
    assert model.take_log(1) == [('enable',)]
    assert model.take_log(2) == [('enable',)]
    assert model.take_log(3) == []

    # Bits above the group count read 0
    assert model.write_reg(PUBLISH_ENABLE, 0xFFFF0006)
    assert reg(model, PUBLISH_ENABLE) == 0b0110
    assert model.take_log(1) == []

    assert model.write_reg(REPUBLISH, 0b1001)
    assert reg(model, REPUBLISH) == 0
    assert model.take_log(0) == [('republish',)]
    assert model.take_log(3) == [('republish',)]
    assert model.take_log(1) == []

    assert model.write_reg(group_register(2, G_OUT_SEQ), 0xFFFFFFFE)
    assert greg(model, 2, G_OUT_SEQ) == 0xFFFFFFFE
    assert model.take_log(2) == [('out_seq', 0xFFFFFFFE)]
    assert model.advance_out_seq(2, 2) == 0
    assert greg(model, 2, G_OUT_SEQ) == 0


def test_republish_names_only_existing_groups():
    model = BookModel(groups=4)
    assert model.write_reg(REPUBLISH, 0x1F2)
    assert model.take_log(1) == [('republish',)]
    assert [model.take_log(group) for group in (0, 2, 3)] == [[], [], []]


# Publisher log of clears, enables and republish


def enabled_feed(groups=4, enable=0xF, live=()):
    model = BookModel(groups=groups)
    feed = Feed(model)
    assert model.write_reg(PUBLISH_ENABLE, enable)
    for group in live:
        assert feed.snapshot(group=group) == 'applied'
    for group in range(groups):
        model.take_log(group)
    return model, feed


def test_clear_of_a_live_enabled_group_logs_a_gap():
    model, feed = enabled_feed(live=(0,))
    assert feed.add(1, 100, 5) == 'applied'
    assert model.take_log(0) == [('values', {0: (100, 5)})]

    # Start alone: LIVE to SYNC, gap owed, the new book from empty
    assert feed.snapshot(end=False, opcode=ADD, order_id=2, price=101,
                         qty=3) == 'applied'
    assert model.state(0) == SYNC
    assert model.take_log(0) == [('clear',), ('gap',),
                                 ('values', {0: (101, 3)})]

    # A clear in SYNC sends nothing
    assert feed.snapshot() == 'applied'
    assert model.take_log(0) == [('clear',), ('live',)]

    # Start and end in one message from LIVE: gap, then LIVE again
    assert feed.snapshot() == 'applied'
    assert model.take_log(0) == [('clear',), ('gap',), ('live',)]
    assert model.state(0) == LIVE


def test_clear_without_a_gap():
    # Group 1 LIVE but disabled, group 2 STALE after a gap
    model, feed = enabled_feed(enable=0b0101, live=(1, 2))
    assert feed.snapshot(group=1) == 'applied'
    assert model.take_log(1) == [('clear',), ('live',)]

    assert feed.send(MARK, group=2, seq=9) == 'gap'
    assert model.take_log(2) == [('stale',)]
    assert feed.snapshot(group=2) == 'applied'
    assert model.take_log(2) == [('clear',), ('live',)]

    # STALE from no history
    assert feed.snapshot(group=3) == 'applied'
    assert model.take_log(3) == [('clear',), ('live',)]


def test_clear_after_an_error_sends_no_second_gap():
    model, feed = enabled_feed(live=(0,))
    assert feed.delete(7) == 'unknown_id'
    assert model.take_log(0) == [('stale',)]
    assert feed.snapshot() == 'applied'
    assert model.take_log(0) == [('clear',), ('live',)]


def test_enable_of_a_live_group_logs_a_snapshot():
    model, feed = enabled_feed(enable=0, live=(0, 1))
    assert feed.send(MARK, group=1, seq=9) == 'gap'
    assert feed.snapshot(group=2, end=False) == 'applied'
    model.take_log(1)
    model.take_log(2)
    assert [model.state(group) for group in range(4)] == \
        [LIVE, STALE, SYNC, STALE]

    # Bits 4 and up are ignored
    assert model.write_reg(PUBLISH_ENABLE, 0xFFFFFFFF)
    assert reg(model, PUBLISH_ENABLE) == 0xF
    assert model.take_log(0) == [('enable',), ('snapshot',)]
    assert model.take_log(1) == [('enable',)]
    assert model.take_log(2) == [('enable',)]
    assert model.take_log(3) == [('enable',)]

    # Only a change from 0 to 1 is a set
    assert model.write_reg(PUBLISH_ENABLE, 0xF)
    assert [model.take_log(group) for group in range(4)] == [[]] * 4
    assert model.write_reg(PUBLISH_ENABLE, 0xE)
    assert model.write_reg(PUBLISH_ENABLE, 0x1F)
    assert model.take_log(0) == [('disable',), ('enable',), ('snapshot',)]
    assert model.write_reg(PUBLISH_ENABLE, 0x10)
    assert reg(model, PUBLISH_ENABLE) == 0
    assert model.take_log(0) == [('disable',)]


def test_builder_reset_then_snapshot_before_the_enable():
    model, feed = enabled_feed(enable=0)
    assert feed.snapshot(group=2, seq=50, opcode=ADD, order_id=1, price=99,
                         qty=4) == 'applied'
    assert model.take_log(2) == [('clear',), ('values', {0: (99, 4)}),
                                 ('live',)]
    assert model.write_reg(group_register(2, G_OUT_SEQ), 0x1233)
    assert model.write_reg(PUBLISH_ENABLE, 0xF)
    assert model.take_log(2) == [('out_seq', 0x1233), ('enable',),
                                 ('snapshot',)]
    assert model.take_log(0) == [('enable',)]


# Framing and validation


def test_lone_tail_and_broken_head():
    model, feed = live_feed(live=(1,))
    assert model.beat(tail_beat(5), 1, 3) == 'framing'
    assert model.counter(3, FRAMING) == 1

    # Group 1's head is broken by group 2's head, which then completes
    assert model.beat(head_beat(ADD, 7, 100, 5), 0, 1) is None
    assert model.beat(head_beat(MARK), 0, 2) == 'framing'
    assert model.beat(tail_beat(9), 1, 2) == 'stale'
    assert model.counter(1, FRAMING) == 1
    assert model.counter(2, STALE_DROPS) == 1

    # Group 1 used no sequence number, so 2 is still expected
    assert feed.add(7, 100, 5, group=1) == 'applied'
    assert model.levels(1, E0_BID) == [(100, 5)]


def test_tdest_change_counts_in_the_head_group():
    model, feed = live_feed(groups=4)
    model.beat(head_beat(ADD, 1, 100, 5), 0, 0)
    assert model.beat(tail_beat(2), 1, 1) == 'framing'
    model.beat(head_beat(ADD, 1, 100, 5), 0, 0)
    assert model.beat(tail_beat(2), 1, 9) == 'framing'
    assert model.counter(0, FRAMING) == 2
    assert model.counter(1, FRAMING) == 0
    assert model.unrouted == 0
    assert model.order_count(0) == 0


def test_unrouted_heads_and_tails():
    model = BookModel(groups=4)
    assert model.send(4, MARK, seq=1, snapshot=True, start=True) == 'unrouted'
    assert model.beat(tail_beat(1), 1, 12) == 'unrouted'
    model.beat(head_beat(MARK), 0, 5)
    assert model.beat(head_beat(MARK), 0, 0) == 'unrouted'
    assert model.beat(tail_beat(1), 1, 0) == 'stale'

    # A tail of group 6 closing group 0's head is group 0's framing error
    model.beat(head_beat(MARK), 0, 0)
    assert model.beat(tail_beat(1), 1, 6) == 'framing'
    assert model.unrouted == 3
    assert model.counter(0, FRAMING) == 1
    assert model.counter(0, STALE_DROPS) == 1


def test_malformed_fields():
    model, feed = live_feed()
    for opcode in (5, 6, 7):
        assert feed.send(opcode, 1, 100, 5, seq=2) == 'framing'
    assert feed.add(1, 100, 5, instr=21, seq=2) == 'framing'
    assert feed.add(1, 100, 5, instr=31, seq=2) == 'framing'
    assert feed.send(MARK, instr=21, seq=2) == 'framing'
    for opcode in (ADD, MODIFY, EXECUTE):
        assert feed.send(opcode, 1, 100, 0, seq=2) == 'framing'
    assert model.counter(0, FRAMING) == 9

    # Checked ahead of the error flag
    assert feed.send(6, 1, 100, 5, seq=2, error=True) == 'framing'
    assert feed.add(1, 100, 5, seq=2, error=True) == 'errors'
    assert model.counter(0, FRAMING) == 10
    assert model.counter(0, ERRORS) == 1

    # Quantity 0 is fine where it is not used, and instrument 20 is legal
    assert feed.add(1, 100, 5, instr=20, seq=2) == 'applied'
    assert feed.delete(1, instr=20) == 'applied'
    assert feed.send(MARK, qty=0) == 'applied'
    assert model.state(0) == LIVE
    assert model.messages(0) == 4


def test_reserved_bits_are_ignored():
    model, feed = live_feed()
    model.beat(head_beat(ADD, 3, 50, 4, reserved=0xF), 0, 0)
    tail = tail_beat(2, instr=1, side=ASK, reserved=(1 << 87) - 1)
    assert model.beat(tail, 1, 0) == 'applied'
    assert model.levels(0, 3) == [(50, 4)]


# Group state machine


def test_stale_after_reset_and_snapshot_build():
    model = BookModel()
    feed = Feed(model)
    assert feed.add(1, 100, 5, seq=10) == 'stale'
    assert feed.snapshot(seq=20, end=False, opcode=ADD, order_id=1,
                         price=100, qty=5) == 'applied'
    assert model.state(0) == SYNC
    assert feed.add(2, 99, 7, snapshot=True) == 'applied'
    assert model.state(0) == SYNC
    assert feed.add(3, 98, 1, snapshot=True, end=True) == 'applied'
    assert model.state(0) == LIVE
    assert model.levels(0, E0_BID) == [(100, 5), (99, 7), (98, 1)]
    assert model.counter(0, STALE_DROPS) == 1
    assert model.take_log(0) == [('clear',), ('values', {0: (100, 5)}),
                                 ('live',)]
    assert reg(model, RECOVERY) == 0xFFFE


def test_one_message_snapshot_and_live_rules():
    model, feed = live_feed()
    assert model.take_log(0) == []
    assert feed.add(1, 100, 5, seq=2) == 'applied'

    # Old, then a snapshot end in LIVE that changes nothing further
    assert feed.add(2, 100, 5, seq=2) == 'duplicate'
    assert feed.add(2, 101, 5, seq=3, snapshot=True, end=True) == 'applied'
    assert model.state(0) == LIVE
    assert model.counter(0, DUPLICATES) == 1
    assert model.take_log(0) == [('values', {0: (100, 5)}),
                                 ('values', {0: (101, 5)})]


def test_gap_makes_group_stale():
    model, feed = live_feed()
    feed.add(1, 100, 5, seq=2)
    model.take_log(0)
    assert feed.add(2, 101, 5, seq=4) == 'gap'
    assert model.state(0) == STALE
    assert model.counter(0, GAPS) == 1
    assert model.take_log(0) == [('stale',)]
    assert reg(model, RECOVERY) == 0xFFFF

    # Everything but a new snapshot start is dropped, the book stays
    assert feed.add(3, 102, 5, seq=5) == 'stale'
    assert feed.add(3, 102, 5, seq=3) == 'stale'
    assert model.counter(0, STALE_DROPS) == 2
    assert model.levels(0, E0_BID) == [(100, 5)]

    # The gap was an event, so a snapshot start at 4 is not new
    assert feed.snapshot(seq=4) == 'duplicate'
    assert model.counter(0, DUPLICATES) == 1
    assert feed.snapshot(seq=6) == 'applied'
    assert model.state(0) == LIVE
    assert model.levels(0, E0_BID) == []
    assert model.take_log(0) == [('clear',), ('live',)]


def test_gap_in_sync_and_broken_snapshot():
    model, feed = live_feed(live=())
    feed.snapshot(seq=10, end=False)
    assert feed.add(1, 100, 5, seq=12, snapshot=True) == 'gap'
    assert model.take_log(0) == [('clear',), ('stale',)]

    # The rest of the broken snapshot is ignored
    assert feed.add(2, 100, 5, seq=13, snapshot=True, end=True) == 'stale'
    assert model.state(0) == STALE


def test_serial_arithmetic_examples():
    # Last event 0x72: 0x80000071 is a gap, 0x80000072 is old
    model, feed = live_feed(live=())
    feed.snapshot(seq=0x72)
    assert feed.send(MARK, seq=0x80000072) == 'duplicate'
    assert model.state(0) == LIVE
    assert feed.send(MARK, seq=0x80000071) == 'gap'
    assert model.state(0) == STALE

    model, feed = live_feed(live=())
    feed.snapshot(seq=0x72)
    assert feed.snapshot(seq=0x80000072) == 'duplicate'
    assert feed.snapshot(seq=0x80000071) == 'applied'

    # Wrap from 0xFFFFFFFF to 0
    model, feed = live_feed(live=())
    feed.snapshot(seq=0xFFFFFFFF)
    assert feed.send(MARK, seq=0) == 'applied'
    assert feed.send(MARK, seq=0xFFFFFFFF) == 'duplicate'
    assert feed.send(MARK, seq=1) == 'applied'


def test_snapshot_start_with_no_history_is_new_at_any_sequence():
    model, feed = live_feed(live=())
    assert feed.snapshot(seq=0) == 'applied'
    assert feed.snapshot(seq=0) == 'duplicate'
    assert feed.snapshot(seq=0x80000000) == 'duplicate'
    assert feed.snapshot(seq=0x7FFFFFFF) == 'applied'


def test_snapshot_start_clears_books_orders_and_leaves():
    model, feed = live_feed(live=(0, 1))
    feed.add(1, 100, 5)
    feed.add(2, 99, 6, instr=3, side=ASK)
    feed.add(1, 100, 5, group=1)
    assert model.order_count(0) == 2
    assert model.leaf_count(0) == 2
    assert model.free_leaves() == 1021

    assert feed.snapshot(end=False, opcode=ADD, order_id=2, price=70,
                         qty=3) == 'applied'
    assert model.state(0) == SYNC
    assert model.levels(0, E0_BID) == [(70, 3)]
    assert model.levels(0, E3_ASK) == []
    assert model.order_count(0) == 1
    assert model.leaf_count(0) == 1
    assert model.free_leaves() == 1022

    # ID 1 is free again in group 0 and still live in group 1
    assert feed.add(1, 80, 1) == 'applied'
    assert model.levels(1, E0_BID) == [(100, 5)]
    assert feed.add(1, 80, 1, group=1) == 'duplicate_id'


# Opcodes


def test_every_opcode():
    model, feed = live_feed()
    assert feed.add(1, 100, 5) == 'applied'
    assert feed.add(2, 100, 3) == 'applied'
    assert feed.add(3, 98, 4) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 8), (98, 4)]
    assert model.order_count(0) == 3

    # Quantity-only MODIFY up, down and unchanged
    assert feed.modify(2, 100, 10) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 15), (98, 4)]
    assert feed.modify(2, 100, 1) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 6), (98, 4)]
    assert feed.modify(2, 100, 1) == 'applied'

    # Price-changing MODIFY onto an existing level
    assert feed.modify(2, 98, 2) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 5), (98, 6)]

    assert feed.execute(3, 1) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 5), (98, 5)]
    assert model.order(0, 3).qty == 3
    assert feed.execute(3, 3) == 'applied'
    assert model.order(0, 3) is None
    assert model.levels(0, E0_BID) == [(100, 5), (98, 2)]

    assert feed.delete(1) == 'applied'
    assert model.levels(0, E0_BID) == [(98, 2)]
    assert feed.send(MARK, instr=20, side=ASK) == 'applied'
    assert model.order_count(0) == 1
    assert model.messages(0) == 12
    assert model.take_log(0) == [
        ('values', {0: (100, 5)}),
        ('values', {0: (100, 8)}),
        ('values', {0: (100, 15)}),
        ('values', {0: (100, 6)}),
        ('values', {0: (100, 5)}),
        ('values', {0: (98, 2)}),
    ]


def test_ask_side_orders_lowest_first():
    model, feed = live_feed()
    feed.add(1, 105, 1, instr=3, side=ASK)
    feed.add(2, 103, 2, instr=3, side=ASK)
    feed.add(3, -4, 3, instr=3, side=ASK)
    feed.add(4, 104, 4, instr=3, side=BID)
    assert model.levels(0, E3_ASK) == [(-4, 3), (103, 2), (105, 1)]
    assert model.top(0, E3_ASK) == (-4, 3)
    assert model.top(0, E3_BID) == (104, 4)
    assert model.top(0, E0_ASK) == (0, 0)


def test_quantity_saturates_when_published():
    model, feed = live_feed()
    feed.add(1, 100, 0xFFFFFF)
    assert model.top(0, E0_BID) == (100, 0xFFFFFF)
    feed.add(2, 100, 1)
    assert model.levels(0, E0_BID) == [(100, 0x1000000)]
    assert model.top(0, E0_BID) == (100, 0xFFFFFF)

    # The published value did not change, so nothing is logged for ID 2
    assert model.take_log(0) == [('values', {0: (100, 0xFFFFFF)})]
    feed.delete(1)
    assert model.take_log(0) == [('values', {0: (100, 1)})]


def test_depth_reads_with_wide_aggregate():
    model, feed = live_feed()
    feed.add(1000, -3, 9, instr=3, side=ASK)
    for order_id in range(257):
        feed.add(order_id, -2, 0xFFFFFF, instr=3, side=ASK)

    # 257 x 0xFFFFFF = 0x1_00FF_FEFF
    assert model.depth(0, E3_ASK, 1) == (True, -2, 0x100FFFEFF)
    assert model.write_reg(DEPTH_SIDE, 0x00010700)
    assert model.write_reg(DEPTH_CTRL, 1)
    assert reg(model, DEPTH_CTRL) == 2
    assert reg(model, DEPTH_PRICE) == 0xFFFFFFFE
    assert reg(model, DEPTH_QTY) == 0x00FFFEFF
    assert reg(model, DEPTH_QTY_HI) == 1

    # Level 2 does not exist
    assert model.write_reg(DEPTH_SIDE, 0x00020700)
    assert model.write_reg(DEPTH_CTRL, 0)
    assert reg(model, DEPTH_CTRL) == 0
    assert reg(model, DEPTH_PRICE) == 0
    assert reg(model, DEPTH_QTY) == 0
    assert reg(model, DEPTH_QTY_HI) == 0
    assert model.depth(0, E3_ASK, 2) == (False, 0, 0)


# Order and level errors


def check_error(model, feed, outcome, code, group=0):
    """Counter, sticky bit, STALE, log and the drop of what follows."""
    assert outcome == {DUPLICATE_ID: 'duplicate_id',
                       UNKNOWN_ID: 'unknown_id',
                       OVER_EXECUTE: 'over_execute',
                       ORDER_FULL: 'order_full',
                       LEVEL_FULL: 'level_full'}[code]
    assert model.counter(group, code) == 1
    assert reg(model, STICKY) & (1 << code)
    assert model.state(group) == STALE
    assert reg(model, RECOVERY) & (1 << group)
    assert model.take_log(group)[-1] == ('stale',)
    assert feed.send(MARK, group=group) == 'stale'


def test_duplicate_id():
    model, feed = live_feed(live=(0, 1))
    feed.add(0x55, 100, 5)
    assert feed.add(0x55, 100, 5, group=1) == 'applied'
    outcome = feed.add(0x55, 90, 1)
    check_error(model, feed, outcome, DUPLICATE_ID)
    assert model.levels(0, E0_BID) == [(100, 5)]
    assert model.order_count(0) == 1
    assert model.state(1) == LIVE


@pytest.mark.parametrize('opcode', [MODIFY, DELETE, EXECUTE])
@pytest.mark.parametrize('case', ['unknown', 'side', 'instrument', 'group'])
def test_unknown_id(opcode, case):
    model, feed = live_feed(live=(0, 1))
    feed.add(7, 100, 5, instr=3, side=BID)
    feed.add(8, 100, 5, instr=3, side=BID, group=1)
    order_id, instr, side = {
        'unknown': (9, 3, BID),
        'side': (7, 3, ASK),
        'instrument': (7, 4, BID),
        'group': (8, 3, BID),
    }[case]
    outcome = feed.send(opcode, order_id, 101, 2, instr, side)
    check_error(model, feed, outcome, UNKNOWN_ID)
    assert model.levels(0, E3_BID) == [(100, 5)]
    assert model.order(0, 7).qty == 5
    assert model.order(0, 7).price == 100


def test_execute_at_and_above_the_remaining():
    model, feed = live_feed()
    feed.add(1, 100, 5)
    feed.add(2, 100, 3)
    assert feed.execute(1, 4) == 'applied'
    assert model.levels(0, E0_BID) == [(100, 4)]

    # One above the remaining: the order goes, the level stays at 4
    outcome = feed.execute(1, 2)
    check_error(model, feed, outcome, OVER_EXECUTE)
    assert model.order(0, 1) is None
    assert model.order_count(0) == 1
    assert model.levels(0, E0_BID) == [(100, 4)]
    assert model.top(0, E0_BID) == (100, 4)


def test_order_ceiling():
    model, feed = live_feed()
    assert model.write_reg(group_register(0, G_ORDER_CEILING), 2)
    feed.add(1, 100, 5)
    feed.add(2, 101, 5)
    outcome = feed.add(3, 102, 5)
    check_error(model, feed, outcome, ORDER_FULL)
    assert model.order_count(0) == 2
    assert model.levels(0, E0_BID) == [(101, 5), (100, 5)]

    # A delete makes room after the next snapshot
    feed.snapshot()
    feed.add(1, 100, 5)
    feed.add(2, 101, 5)
    feed.delete(1)
    assert feed.add(3, 102, 5) == 'applied'


def test_order_ceiling_zero_fails_the_snapshot_add():
    model, feed = live_feed(live=())
    assert model.write_reg(group_register(0, G_ORDER_CEILING), 0)
    outcome = feed.snapshot(opcode=ADD, order_id=1, price=100, qty=5)
    assert outcome == 'order_full'
    assert model.take_log(0) == [('clear',), ('stale',)]
    assert model.state(0) == STALE
    assert model.counter(0, ORDER_FULL) == 1


def test_snapshot_start_unknown_id():
    model, feed = live_feed()
    feed.add(1, 100, 5)
    outcome = feed.snapshot(opcode=DELETE, order_id=1)
    assert outcome == 'unknown_id'
    assert model.levels(0, E0_BID) == []
    assert model.state(0) == STALE


# Order table capacity


def parity(value):
    return bin(value).count('1') & 1


def hand_bucket(order_id, bank, bits, group=0):
    index = sum(parity(order_id & HASH_ROWS[row][bank]) << row
                for row in range(bits))
    reversed_group = int(f'{group:04b}'[::-1], 2)
    return index ^ (reversed_group << (bits - 4))


def test_hash_of_id_one():
    # Bit 0 of rows 0 to 11 of each bank
    assert hand_bucket(1, 0, 12) == 0x25D
    assert hand_bucket(1, 1, 12) == 0xEBD
    assert bucket_index(1, 0, 12, 0) == 0x25D
    assert bucket_index(1, 1, 12, 0) == 0xEBD
    assert bucket_index(1, 0, 4, 0) == 0xD
    assert bucket_index(1, 1, 4, 0) == 0xD


def test_hash_mixes_in_the_group():
    # Group bit k flips index bit BUCKET_BITS-1-k of both banks
    assert bucket_index(1, 0, 12, 1) == 0xA5D
    assert bucket_index(1, 1, 12, 1) == 0x6BD
    assert bucket_index(1, 0, 12, 2) == 0x65D
    assert bucket_index(1, 0, 12, 5) == 0x85D
    assert bucket_index(1, 0, 12, 8) == 0x35D
    assert bucket_index(1, 0, 12, 15) == 0xD5D
    assert bucket_index(1, 1, 12, 15) == 0x1BD
    assert bucket_index(1, 0, 4, 1) == 0x5
    assert bucket_index(1, 1, 4, 15) == 0x2
    for group in range(16):
        for bank in (0, 1):
            for bits in (4, 9, 12):
                assert bucket_index(0x1234, bank, bits, group) == \
                    hand_bucket(0x1234, bank, bits, group)

    # ID 1 of every group takes its own bucket in each bank
    for bank in (0, 1):
        assert len({bucket_index(1, bank, 12, group)
                    for group in range(16)}) == 16


def test_group_places_its_order_in_its_own_bucket():
    model, feed = live_feed(live=(0, 1))
    assert feed.add(1, 100, 5, group=0) == 'applied'
    assert feed.add(1, 100, 5, group=1) == 'applied'
    assert model.order(0, 1).place == ('bank', 0, 0x25D)
    assert model.order(1, 1).place == ('bank', 0, 0xA5D)
    assert model.bucket_count(0, 0x25D) == 1
    assert model.bucket_count(0, 0xA5D) == 1


@pytest.mark.parametrize('bits', [4, 12])
@pytest.mark.parametrize('group', [0, 9])
def test_aligned_runs_fill_every_bucket_once(bits, group):
    base = 0xFEDCBA9876543210 & ~((1 << bits) - 1)
    for bank in (0, 1):
        buckets = {bucket_index(base + i, bank, bits, group)
                   for i in range(1 << bits)}
        assert len(buckets) == 1 << bits


def test_sixteen_groups_numbered_from_one_fill_the_table():
    # Every group numbers its 1,024 orders 1 to 1,024. Each group's IDs
    # take distinct buckets of bank 0 and the group bits set them apart,
    # so the 16,384 orders need no stash.
    model, feed = live_feed(live=range(16))
    for order_id in range(1, 1025):
        for group in range(16):
            outcome = feed.add(order_id, 100 + (order_id & 1), 5, group=group)
            assert outcome == 'applied', (group, order_id, outcome)
    assert sum(model.order_count(group) for group in range(16)) == 16384
    assert all(model.order_count(group) == 1024 for group in range(16))
    assert model.stash_count() == 0
    assert model.counter(0, ORDER_FULL) == 0
    assert reg(model, STICKY) == 0
    assert model.order(0, 1).place == ('bank', 0, 0x25D)
    assert model.order(1, 1).place == ('bank', 0, 0xA5D)
    occupied = sum(model.bucket_count(bank, bucket)
                   for bank in (0, 1) for bucket in range(4096))
    assert occupied == 16384
    assert max(model.bucket_count(bank, bucket)
               for bank in (0, 1) for bucket in range(4096)) <= 4


def colliding_ids(count, bits=4, target=1):
    """IDs whose buckets in both banks equal those of the target in group
    0. The hash is a parity matrix, so colliding IDs are not obvious by
    eye. At 4 bucket bits about one ID in 256 shares both buckets, so a
    search of a few thousand IDs finds enough."""
    want = (hand_bucket(target, 0, bits), hand_bucket(target, 1, bits))
    found = []
    candidate = 0x1000
    while len(found) < count:
        if (hand_bucket(candidate, 0, bits),
                hand_bucket(candidate, 1, bits)) == want:
            found.append(candidate)
        candidate += 1
    return found


def test_two_full_buckets_then_the_stash():
    model, feed = live_feed(bucket_bits=4)
    ids = colliding_ids(25)
    bucket = hand_bucket(1, 0, 4)
    assert hand_bucket(1, 1, 4) == bucket

    # Ties go to bank 0, so the ADDs alternate 0, 1, 0, 1 ...
    for count, order_id in enumerate(ids[:8], 1):
        assert feed.add(order_id, 100 + count, 1) == 'applied'
        assert model.bucket_count(0, bucket) == (count + 1) // 2
        assert model.bucket_count(1, bucket) == count // 2
    assert model.order(0, ids[0]).place == ('bank', 0, bucket)
    assert model.order(0, ids[1]).place == ('bank', 1, bucket)

    # The ninth to the 24th go to the stash, the 25th fails
    for count, order_id in enumerate(ids[8:24], 1):
        assert feed.add(order_id, 200 + count, 1) == 'applied'
        assert model.order(0, order_id).place == ('stash',)
        assert model.stash_count() == count
    outcome = feed.add(ids[24], 300, 1)
    check_error(model, feed, outcome, ORDER_FULL)
    assert model.order_count(0) == 24
    assert model.order(0, ids[24]) is None


def test_removal_frees_at_once_and_records_never_move():
    model, feed = live_feed(bucket_bits=4, live=(0, 1))
    ids = colliding_ids(10)
    bucket = hand_bucket(1, 0, 4)
    for order_id in ids[:9]:
        feed.add(order_id, 100, 1)
    assert model.stash_count() == 1

    # Bank 0 drops to 3, so the next ADD goes there and the stash keeps
    # its record
    feed.delete(ids[0])
    assert model.bucket_count(0, bucket) == 3
    feed.add(ids[9], 100, 1)
    assert model.order(0, ids[9]).place == ('bank', 0, bucket)
    assert model.order(0, ids[8]).place == ('stash',)
    assert model.stash_count() == 1

    # Group 1 flips index bit 3, so its ADD of the same ID goes to the
    # empty bucket 0xD ^ 0x8 of bank 0
    assert feed.add(ids[0], 100, 1, group=1) == 'applied'
    assert model.order(1, ids[0]).place == ('bank', 0, bucket ^ 0x8)
    assert model.stash_count() == 1

    # A snapshot start frees every place of its group at once
    feed.snapshot()
    assert model.bucket_count(0, bucket) == 0
    assert model.bucket_count(1, bucket) == 0
    assert model.bucket_count(0, bucket ^ 0x8) == 1
    assert model.stash_count() == 0
    feed.add(ids[1], 100, 1)
    assert model.order(0, ids[1]).place == ('bank', 0, bucket)


def test_emptier_bucket_wins():
    # Bank 0 holds 2 and bank 1 holds 1 of the colliding IDs. An ID with
    # the same bank-0 bucket and an empty bank-1 bucket goes to bank 1.
    model, feed = live_feed(bucket_bits=4)
    ids = colliding_ids(3)
    other = next(candidate for candidate in range(0x2000, 0x3000)
                 if hand_bucket(candidate, 0, 4) == hand_bucket(1, 0, 4)
                 and hand_bucket(candidate, 1, 4) != hand_bucket(1, 1, 4))
    bucket = hand_bucket(1, 0, 4)
    other_bucket = hand_bucket(other, 1, 4)
    feed.add(ids[0], 100, 1)
    feed.add(ids[1], 100, 1)
    feed.add(ids[2], 100, 1)
    assert model.bucket_count(0, bucket) == 2
    feed.add(other, 100, 1)
    assert model.order(0, other).place == ('bank', 1, other_bucket)


# Leaves


def build_side(feed, prices, side=BID, instr=0, group=0, first_id=1):
    outcomes = []
    for offset, price in enumerate(prices):
        outcomes.append(feed.add(first_id + offset, price, 1, instr, side,
                                 group))
    return outcomes


def test_split_of_a_full_leaf_keeps_the_best_eight():
    model, feed = live_feed()
    prices = list(range(200, 168, -2))
    build_side(feed, prices)
    assert model.leaves(0, E0_BID) == [[(p, 1) for p in prices]]
    assert model.leaf_count(0) == 1

    assert feed.add(100, 185, 7) == 'applied'
    assert model.leaves(0, E0_BID) == [
        [(200, 1), (198, 1), (196, 1), (194, 1), (192, 1), (190, 1),
         (188, 1), (186, 1)],
        [(185, 7), (184, 1), (182, 1), (180, 1), (178, 1), (176, 1),
         (174, 1), (172, 1), (170, 1)],
    ]
    assert model.leaf_count(0) == 2
    assert model.free_leaves() == 1022
    assert greg(model, 0, G_LEAF_COUNT) == 2


def test_split_of_a_full_leaf_by_a_worse_price():
    model, feed = live_feed()
    prices = list(range(10, 26))
    build_side(feed, prices, side=ASK)
    assert feed.add(100, 26, 3, side=ASK) == 'applied'
    assert model.leaves(0, E0_ASK) == [[(p, 1) for p in prices], [(26, 3)]]

    # 9 is better than every first level, so it chooses the first leaf,
    # which is full and splits into 8 and 9 levels
    assert feed.add(101, 9, 2, side=ASK) == 'applied'
    assert model.leaves(0, E0_ASK) == [
        [(9, 2)] + [(p, 1) for p in range(10, 17)],
        [(p, 1) for p in range(17, 26)],
        [(26, 3)],
    ]


def test_leaf_choice_and_free():
    model, feed = live_feed()
    prices = list(range(200, 168, -2))
    build_side(feed, prices)
    feed.add(100, 168, 1)
    assert model.leaves(0, E0_BID)[1] == [(168, 1)]

    # 169 chooses leaf 0, whose first level 200 is the last one at or
    # better than it. It is worse than all 16 levels there, so it takes a
    # new leaf of its own between the two.
    feed.add(101, 169, 1)
    assert model.leaves(0, E0_BID) == [
        [(p, 1) for p in prices],
        [(169, 1)],
        [(168, 1)],
    ]

    # A price better than every first level chooses the first leaf, which
    # splits into 300 and 200 to 188, and 186 to 170
    feed.add(102, 300, 1)
    assert model.leaves(0, E0_BID) == [
        [(300, 1)] + [(p, 1) for p in range(200, 186, -2)],
        [(p, 1) for p in range(186, 168, -2)],
        [(169, 1)],
        [(168, 1)],
    ]
    assert model.leaf_count(0) == 4

    # Emptying a leaf frees it
    assert feed.delete(101) == 'applied'
    assert model.leaves(0, E0_BID)[2] == [(168, 1)]
    assert model.leaf_count(0) == 3
    assert model.free_leaves() == 1021


def test_256_levels_built_best_first():
    model, feed = live_feed()
    prices = list(range(1000, 743, -1))
    outcomes = build_side(feed, prices)
    assert outcomes[:256] == ['applied'] * 256
    assert len(model.levels(0, E0_BID)) == 256
    assert model.leaf_count(0) == 16
    assert all(len(leaf) == 16 for leaf in model.leaves(0, E0_BID))

    # The 257th level needs a 17th leaf
    check_error(model, feed, outcomes[256], LEVEL_FULL)
    assert model.order(0, 257).price == 744
    assert model.order_count(0) == 257
    assert len(model.levels(0, E0_BID)) == 256
    assert model.depth(0, E0_BID, 255) == (True, 745, 1)


def test_151_levels_built_worst_first():
    model, feed = live_feed()
    outcomes = build_side(feed, list(range(1, 200)))
    assert outcomes[:151] == ['applied'] * 151
    assert outcomes[151] == 'level_full'
    assert len(model.levels(0, E0_BID)) == 151
    assert model.leaf_count(0) == 16


def test_pool_empty():
    model, feed = live_feed(leaf_bits=4, live=(0, 1))
    for entry in range(16):
        assert feed.add(entry, 50, 1, entry // 2, entry % 2,
                        group=1) == 'applied'
    assert reg(model, FREE_LEAVES) == 0
    assert greg(model, 1, G_LEAF_COUNT) == 16

    # A level in an existing leaf needs no new leaf, a new side does
    assert feed.add(100, 49, 1, 0, BID, group=1) == 'applied'
    outcome = feed.add(1, 100, 5)
    check_error(model, feed, outcome, LEVEL_FULL)
    assert model.order(0, 1).qty == 5
    assert model.levels(0, E0_BID) == []

    # A leaf freed by a delete can be taken
    feed.delete(15, 7, ASK, group=1)
    assert reg(model, FREE_LEAVES) == 1
    feed.snapshot(end=False, opcode=ADD, order_id=1, price=100, qty=5)
    assert model.leaf_count(0) == 1
    assert reg(model, FREE_LEAVES) == 0


def test_leaf_ceiling():
    model, feed = live_feed()
    assert model.write_reg(group_register(0, G_LEAF_CEILING), 2)
    feed.add(1, 100, 5)
    feed.add(2, 100, 5, instr=3, side=ASK)
    assert feed.add(3, 99, 5) == 'applied'
    outcome = feed.add(4, 100, 5, instr=3, side=BID)
    check_error(model, feed, outcome, LEVEL_FULL)
    assert model.leaf_count(0) == 2
    assert model.free_leaves() == 1022


def test_reprice_whose_add_fails_skips_its_subtract():
    model, feed = live_feed()
    prices = list(range(200, 168, -2))
    build_side(feed, prices)
    assert model.write_reg(group_register(0, G_LEAF_CEILING), 1)
    model.take_log(0)

    # 185 would split the only leaf
    outcome = feed.modify(1, 185, 9)
    check_error(model, feed, outcome, LEVEL_FULL)
    assert model.order(0, 1).price == 185
    assert model.order(0, 1).qty == 9
    assert model.leaves(0, E0_BID) == [[(p, 1) for p in prices]]
    assert model.top(0, E0_BID) == (200, 1)


# Reprices of the top order (B1)


def b1_book():
    model, feed = live_feed()
    feed.add(1, 100, 5)
    feed.add(2, 99, 10)
    feed.add(3, 102, 4, side=ASK)
    model.take_log(0)
    return model, feed


def test_reprice_up():
    model, feed = b1_book()
    feed.modify(1, 101, 5)
    assert model.levels(0, E0_BID) == [(101, 5), (99, 10)]
    assert model.take_log(0) == [('values', {0: (101, 5)})]


def test_reprice_down():
    model, feed = b1_book()
    feed.modify(1, 98, 5)
    assert model.levels(0, E0_BID) == [(99, 10), (98, 5)]
    assert model.take_log(0) == [('values', {0: (99, 10)})]


def test_reprice_across_the_opposite_best():
    model, feed = b1_book()
    feed.modify(1, 103, 6)
    assert model.levels(0, E0_BID) == [(103, 6), (99, 10)]
    assert model.top(0, E0_ASK) == (102, 4)
    assert model.take_log(0) == [('values', {0: (103, 6)})]


def test_reprice_below_the_best_changes_nothing_published():
    model, feed = b1_book()
    feed.modify(2, 97, 10)
    assert model.levels(0, E0_BID) == [(100, 5), (97, 10)]
    assert model.take_log(0) == []


# Late errors without the window


def test_messages_after_a_level_error_count_as_stale():
    model, feed = live_feed()
    assert model.write_reg(group_register(0, G_LEAF_CEILING), 1)
    feed.add(1, 100, 5)
    assert feed.add(2, 101, 5, instr=3) == 'level_full'
    model.take_log(0)

    # A MARK and a MODIFY to the same price and quantity change no level
    assert feed.send(MARK) == 'stale'
    assert feed.modify(1, 100, 5) == 'stale'
    assert model.counter(0, STALE_DROPS) == 2
    assert model.counter(0, LEVEL_FULL) == 1
    assert model.order(0, 1).qty == 5
    assert model.take_log(0) == []


def test_error_takes_effect_at_its_message():
    model, feed = live_feed()
    feed.add(1, 100, 5, seq=2)
    assert feed.delete(9, seq=3) == 'unknown_id'

    # The in-sequence message right behind is dropped as STALE, the books
    # are frozen, and a depth read still sees them
    assert feed.add(2, 101, 5, seq=4) == 'stale'
    assert model.counter(0, STALE_DROPS) == 1
    assert model.counter(0, GAPS) == 0
    assert model.depth(0, E0_BID, 0) == (True, 100, 5)
    assert model.take_log(0) == [('values', {0: (100, 5)}), ('stale',)]

    # The errored message was applied, so a snapshot start at 3 is old
    assert feed.snapshot(seq=3) == 'duplicate'
    assert feed.snapshot(seq=5) == 'applied'
    assert model.state(0) == LIVE
    assert model.take_log(0) == [('clear',), ('live',)]


def test_error_in_sync_reports_stale_without_live():
    model, feed = live_feed(live=())
    feed.snapshot(seq=1, end=False)
    outcome = feed.execute(4, 1, seq=2, snapshot=True, end=True)
    assert outcome == 'unknown_id'
    assert model.state(0) == STALE
    assert model.take_log(0) == [('clear',), ('stale',)]


# Reset


def test_reset_forgets_everything():
    model, feed = live_feed(live=(0, 3))
    feed.add(1, 100, 5)
    feed.add(1, 100, 5, group=3)
    model.write_reg(PUBLISH_ENABLE, 0xFFFF)
    model.write_reg(group_register(3, G_LEAF_CEILING), 4)
    model.beat(tail_beat(1), 1, 3)
    model.beat(head_beat(ADD, 2, 100, 5), 0, 0)
    model.reset()

    assert model.state(0) == STALE
    assert model.order_count(0) == 0
    assert model.free_leaves() == 1024
    assert model.levels(3, E0_BID) == []
    assert reg(model, PUBLISH_ENABLE) == 0
    assert reg(model, STICKY) == 0
    assert greg(model, 3, G_LEAF_CEILING) == 1024
    assert model.counter(3, FRAMING) == 0
    assert model.take_log(0) == []

    # The open head is forgotten, so its tail is a lone tail
    assert model.beat(tail_beat(2), 1, 0) == 'framing'

    # No history, so any snapshot start is new and ID 1 is free
    assert feed.snapshot(seq=0, end=False, opcode=ADD, order_id=1,
                         price=7, qty=1) == 'applied'


# Scoreboard placing updates in the model's log


class Link:
    """The model's log going to a scoreboard, and updates made by hand
    with the sequence the publisher would give them."""

    def __init__(self, groups=2, enable=0x3, live=(0,)):
        from book.scoreboard import Scoreboard
        self.model, self.feed = enabled_feed(groups=groups, enable=0)
        self.board = Scoreboard(groups)
        self.seq = [0] * groups
        self.edge = 0
        assert self.model.write_reg(PUBLISH_ENABLE, enable)
        self.sync()
        for group in range(groups):
            if enable >> group & 1:
                assert self.gap(group) == 'gap'
        for group in live:
            assert self.feed.snapshot(group=group) == 'applied'
        self.sync()
        for group in live:
            if enable >> group & 1:
                self.snapshot(group)

    def sync(self):
        self.edge += 1
        for group in range(self.model.groups):
            events = self.model.take_log(group)
            tops = [self.model.top(group, entry) for entry in range(42)]
            self.board.record(group, events, self.edge, tops)

    def update(self, group, entry, value, snapshot=False, step=1, seq=None,
               offered=None):
        from book.beats import Update
        self.edge += 1
        self.seq[group] = self.seq[group] + step if seq is None else seq
        update = Update(group, entry, value[0], value[1], snapshot,
                        snapshot and entry == 0, snapshot and entry == 41,
                        self.seq[group], self.edge, offered)
        return self.board.observe(update)

    def snapshot_entry(self, group, entry, seq, offered):
        """Snapshot entry sent at an edge of its own, offered at offered."""
        self.edge = max(self.edge, offered)
        return self.update(group, entry, self.model.top(group, entry),
                           snapshot=True, seq=seq, offered=offered)

    def gap(self, group):
        return self.update(group, 0, (0, 0), step=2)

    def snapshot(self, group):
        for entry in range(42):
            kind = self.update(group, entry, self.model.top(group, entry),
                               snapshot=True)
            assert kind == 'snapshot'

    def final(self):
        return self.board.final(self.model)


def test_scoreboard_gap_before_the_snapshot_after_a_clear():
    link = Link()
    link.feed.add(1, 100, 5)
    link.sync()
    assert link.update(0, 0, (100, 5)) == 'change'
    link.feed.snapshot(opcode=ADD, order_id=2, price=90, qty=1)
    link.sync()
    assert link.gap(0) == 'gap'
    link.snapshot(0)
    assert link.final() == []


def test_scoreboard_refuses_a_gap_after_the_snapshot():
    from book.scoreboard import Mismatch
    link = Link()
    link.feed.snapshot(opcode=ADD, order_id=2, price=90, qty=1)
    link.sync()
    with pytest.raises(Mismatch, match='fits no state'):
        link.update(0, 0, (90, 1), snapshot=True)


def test_scoreboard_owes_the_gap_of_a_clear():
    link = Link()
    link.feed.snapshot(end=False)
    link.sync()
    assert link.final() == [
        f'group 0: gap update owed since edge {link.edge} never sent']
    assert link.gap(0) == 'gap'
    assert link.final() == []


def test_scoreboard_keeps_a_gap_through_a_later_clear():
    link = Link()
    link.feed.send(MARK, seq=9)
    link.sync()
    link.feed.snapshot(end=False)
    link.sync()
    assert link.gap(0) == 'gap'

    # Clears from LIVE twice before anything is sent owe one gap update
    link.feed.snapshot()
    link.feed.snapshot()
    link.sync()
    assert link.gap(0) == 'gap'
    link.snapshot(0)
    assert link.final() == []


def test_scoreboard_owes_the_snapshot_of_an_enable():
    link = Link(enable=0)
    assert link.model.write_reg(PUBLISH_ENABLE, 1)
    link.sync()
    assert link.final() == [
        f'group 0: no complete snapshot after the snapshot at edge {link.edge}']
    link.snapshot(0)
    assert link.final() == []


def test_scoreboard_republish_clears_dirty_bits():
    from book.scoreboard import Mismatch
    link = Link()
    link.feed.add(1, 100, 5)
    link.sync()
    assert link.model.write_reg(REPUBLISH, 1)
    link.sync()
    link.snapshot(0)
    assert link.final() == []
    with pytest.raises(Mismatch, match='fits no state'):
        link.update(0, 0, (100, 5))


def republish_then_out_seq(written):
    """Group 0 LIVE at OUT_SEQ 44, a republish whose entries 0 and 1 leave
    as 45 and 46, then OUT_SEQ written. Returns the link and the write's
    edge."""
    link = Link()
    assert link.seq[0] == 44
    assert link.model.write_reg(REPUBLISH, 1)
    link.sync()
    assert link.snapshot_entry(0, 0, 45, link.edge + 2) == 'snapshot'
    assert link.snapshot_entry(0, 1, 46, link.edge + 2) == 'snapshot'
    assert link.model.write_reg(group_register(0, G_OUT_SEQ), written)
    link.sync()
    return link, link.edge


def finish_snapshot(link, first, seq, edge):
    for entry in range(first, 42):
        assert link.snapshot_entry(0, entry, seq, edge) == 'snapshot'
        seq += 1
        edge += 2
    return seq - 1


def test_scoreboard_out_seq_write_meets_a_pick():
    # Entry 2 on the port in the cycle after the write keeps the old
    # numbering, and entry 3 counts from the written 46 again
    link, written_at = republish_then_out_seq(46)
    assert link.snapshot_entry(0, 2, 47, written_at + 1) == 'snapshot'
    assert link.snapshot_entry(0, 3, 47, written_at + 3) == 'snapshot'
    assert finish_snapshot(link, 4, 48, written_at + 5) == 85
    assert link.board.out_seq(0) == 85
    assert link.final() == []


def test_scoreboard_out_seq_write_in_effect():
    from book.scoreboard import Mismatch

    # An update on the port by the cycle after the write was picked
    # before it took effect
    link, written_at = republish_then_out_seq(0x80000000)
    with pytest.raises(Mismatch, match='fits no state'):
        link.snapshot_entry(0, 2, 0x80000001, written_at + 1)

    # One update offered later may still have been picked before it, and
    # the next must count from the written value
    link, written_at = republish_then_out_seq(0x80000000)
    assert link.snapshot_entry(0, 2, 47, written_at + 2) == 'snapshot'
    with pytest.raises(Mismatch, match='fits no state'):
        link.snapshot_entry(0, 3, 48, written_at + 4)
    link, written_at = republish_then_out_seq(0x80000000)
    assert link.snapshot_entry(0, 2, 47, written_at + 2) == 'snapshot'
    assert link.snapshot_entry(0, 3, 0x80000001, written_at + 4) == 'snapshot'
    assert finish_snapshot(link, 4, 0x80000002, written_at + 6) == 0x80000027
    assert link.final() == []

    # Once the written numbering is in use the old one never returns
    link, written_at = republish_then_out_seq(0x80000000)
    assert link.snapshot_entry(0, 2, 0x80000001, written_at + 2) == 'snapshot'
    with pytest.raises(Mismatch, match='fits no state'):
        link.snapshot_entry(0, 3, 48, written_at + 4)
