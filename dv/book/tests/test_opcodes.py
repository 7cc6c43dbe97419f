# Every opcode, and every ingress, order and level error at its boundary

import cocotb

from book import beats
from book.beats import (ADD, ASK, BID, DELETE, DUPLICATE_ID, DUPLICATES, ERRORS, EXECUTE, FRAMING, GAPS,
                        LEVEL_FULL, LIVE, MODIFY, ORDER_FULL, OVER_EXECUTE, STALE, STALE_DROPS,
                        UNKNOWN_ID, UNROUTED_CODE)
from book.env import cycles, open_env


async def rebuild(env, group, orders=None):
    """A snapshot that leaves the group LIVE with a few resting orders."""
    if orders is None:
        orders = [(None, 1, BID, 99, 5), (None, 1, BID, 98, 7), (None, 1, ASK, 101, 4), (None, 8, ASK, -3, 2)]
    env.snapshot(group, orders)
    await env.quiesce()
    assert env.model.state(group) == LIVE


async def expect(env, what, group, code, state, before, count=1):
    """After the stimulus: the counter of the code moved by count in the
    model and the builder agrees, its sticky bit is set and raises irq only
    with its enable, and STATE and RECOVERY match."""
    await env.quiesce()
    model = env.model
    moved = model.counter(group, code) - before
    assert moved == count, f"{what}: the model counts {moved} in {beats.CODE_NAMES[code]}, the case needs {count}"
    assert model.state(group) == state, f"{what}: the model leaves group {group} in " \
                                        f"{beats.STATE_NAMES[model.state(group)]}"
    await env.read_reg(beats.counter_reg(group, code), check=True)
    sticky = await env.read_reg(beats.STICKY, check=True)
    assert sticky >> code & 1, f"{what}: sticky bit {code} clear"
    assert await env.read_reg(beats.group_reg(group, beats.G_STATE), check=True) == state
    recovery = await env.read_reg(beats.RECOVERY, check=True)
    assert bool(recovery >> group & 1) == (state == STALE)

    await env.write_reg(beats.IRQ_ENABLE, 1 << code)
    await env.wait_cycles(1)
    assert int(env.dut.irq.value) == 1, f"{what}: irq low with sticky bit {code} enabled"
    await env.write_reg(beats.IRQ_ENABLE, ~(1 << code) & 0x7FF)
    await env.wait_cycles(1)
    expected = int(bool(sticky & ~(1 << code) & 0x7FF))
    assert int(env.dut.irq.value) == expected, f"{what}: irq {env.dut.irq.value} with only the other enables set"
    await env.write_reg(beats.IRQ_ENABLE, 0)
    await env.wait_cycles(1)
    assert int(env.dut.irq.value) == 0, f"{what}: irq high with every enable clear"
    await env.write_reg(beats.STICKY, sticky)
    env.log.info("%s: %s counted, group %d %s", what, beats.CODE_NAMES[code], group, beats.STATE_NAMES[state])


@cocotb.test(timeout_time=cycles(120000), timeout_unit="ns")
async def test_every_opcode(dut):
    """Each opcode applied at the edges of its fields, with the published
    values checked as they go out and the depth of every side at the end."""
    env = await open_env(dut, seed=11)
    group = 1
    model = env.model
    await rebuild(env, group, [(None, 3, BID, 50, 1)])

    bid = []
    for price, qty in ((100, 1), (100, beats.QTY_MAX), (-(1 << 31), 3), ((1 << 31) - 1, 2), (99, 10)):
        message = env.add(group, 2, BID, price, qty)
        bid.append(message.head.order_id)
    ask = env.add(group, 2, ASK, 120, 8).head.order_id
    await env.quiesce()
    assert model.levels(group, beats.entry_of(2, BID))[0] == ((1 << 31) - 1, 2)

    # MODIFY: quantity up, down, equal, then a reprice down and up across the book
    env.modify(group, bid[4], 99, 25)
    env.modify(group, bid[4], 99, 4)
    env.modify(group, bid[4], 99, 4)
    env.modify(group, bid[3], 98, 2)
    env.modify(group, bid[3], 200, 6)
    env.modify(group, ask, 90, 8)
    env.modify(group, ask, 130, 1)

    # EXECUTE below and at the remaining quantity, DELETE, MARK
    env.execute(group, bid[1], beats.QTY_MAX - 1)
    env.execute(group, bid[1], 1)
    env.execute(group, bid[0], 1)
    env.delete(group, bid[2])
    env.mark(group, 20, ASK)
    env.delete(group, ask)
    await env.quiesce()
    for code in range(beats.GROUP_CODES):
        assert model.counter(group, code) == 0, f"the model counts {beats.CODE_NAMES[code]} in a clean run"
    assert model.state(group) == LIVE
    assert model.levels(group, beats.entry_of(2, BID)) == [(200, 6), (99, 4)]
    assert model.levels(group, beats.entry_of(2, ASK)) == []

    # A reprice of the only order to the same level twice
    env.modify(group, bid[4], 200, 4)
    env.modify(group, bid[4], 99, 4)
    await env.quiesce()
    await env.check_all(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_malformed(dut):
    env = await open_env(dut, seed=12)
    model = env.model
    group = 2
    other = 3 % env.groups
    await rebuild(env, group)

    async def case(what, code, send, target=group, count=1):
        before = model.counter(target, code)
        send()
        await expect(env, what, target, code, model.state(target), before, count)

    # Quantity 0 on ADD, MODIFY and EXECUTE; 1 is taken
    live = env.add(group, 4, BID, 10, 1).head.order_id
    for opcode in (ADD, MODIFY, EXECUTE):
        await case(f"{beats.OPCODE_NAMES[opcode]} of quantity 0", FRAMING,
                   lambda: env.send(group, opcode, live, 10, 0, instr=4))
    env.modify(group, live, 10, 1)
    env.execute(group, live, 1)

    # Opcodes 5 to 7, MARK is the last one taken
    env.mark(group, 0, BID)
    for opcode in (5, 6, 7):
        await case(f"opcode {opcode}", FRAMING, lambda: env.send(group, opcode, 77, 10, 1, instr=0))

    # Instrument 21 and 31, 20 is taken
    env.add(group, 20, ASK, 10, 1)
    for instr in (21, 31):
        await case(f"instrument {instr}", FRAMING, lambda: env.add(group, instr, ASK, 10, 1))

    # TDEST change between head and tail counts in the head's group
    await case("TDEST change", FRAMING, lambda: env.add(group, 0, BID, 10, 1, tail_dest=other))

    # A lost tail, then a good message that the next head starts
    def lost_tail():
        env.add(group, 0, BID, 10, 1, lose_tail=True)
        env.add(group, 0, BID, 11, 1)

    await case("lost tail", FRAMING, lost_tail)
    assert model.levels(group, beats.entry_of(0, BID))[0] == (11, 1)

    # A lone tail, counted in its own TDEST's group
    await case("lone tail", FRAMING,
               lambda: env.send_beat(beats.feed_tail(env.next_seq(other), 0, BID), 1, other), target=other)

    # The upstream error flag
    await case("upstream error", ERRORS, lambda: env.add(group, 0, BID, 12, 1, error=True))
    env.add(group, 0, BID, 13, 1)

    # TDEST of GROUPS or above, as a message and as a lone tail
    if env.groups < 16:
        def unrouted():
            env.send_beat(beats.feed_head(ADD, 5, 10, 1), 0, env.groups)
            env.send_beat(beats.feed_tail(1, 0, BID), 1, env.groups)
            env.send_beat(beats.feed_tail(2, 0, BID), 1, 15)

        await case("unrouted TDEST", UNROUTED_CODE, unrouted, count=2)
        assert await env.read_reg(beats.UNROUTED, check=True) == 2
    else:
        env.log.warning("GROUPS is 16, so no TDEST is unrouted and that case is not run")

    assert model.state(group) == LIVE
    await env.quiesce()
    await env.check_all(groups=[group, other])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_sequence(dut):
    env = await open_env(dut, seed=13)
    model = env.model
    group = 0
    await rebuild(env, group)

    async def case(what, code, state, send):
        before = model.counter(group, code)
        send()
        await expect(env, what, group, code, state, before)

    await case("old sequence", DUPLICATES, LIVE, lambda: env.add(group, 3, BID, 10, 1, old=1))
    await case("snapshot start not new", DUPLICATES, LIVE,
               lambda: env.add(group, 3, BID, 10, 1, snapshot=True, start=True, end=True, old=2))
    await case("gap of one", GAPS, STALE, lambda: env.add(group, 3, BID, 10, 1, skip=1))
    await case("in sequence while STALE", STALE_DROPS, STALE, lambda: env.add(group, 3, BID, 10, 1))
    await case("snapshot end while STALE", STALE_DROPS, STALE,
               lambda: env.add(group, 3, BID, 10, 1, snapshot=True, end=True))

    # A snapshot broken by a gap, then a whole one
    env.add(group, 3, BID, 10, 1, snapshot=True, start=True)
    await case("gap in SYNC", GAPS, STALE, lambda: env.add(group, 3, BID, 10, 1, snapshot=True, skip=2))
    await rebuild(env, group)
    await case("sequence far after", GAPS, STALE, lambda: env.add(group, 3, BID, 10, 1, skip=0x7FFFFFFE))
    await rebuild(env, group)
    await case("sequence half a circle back", DUPLICATES, LIVE,
               lambda: env.add(group, 3, BID, 10, 1, old=0x80000001))

    await env.quiesce()
    await env.check_all(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(300000), timeout_unit="ns")
async def test_order_errors(dut):
    env = await open_env(dut, seed=14)
    model = env.model
    group = 1
    await rebuild(env, group)

    async def case(what, code, send):
        await rebuild(env, group)
        before = model.counter(group, code)
        send()
        await expect(env, what, group, code, STALE, before)
        # Frozen books still read back
        await env.check_depth([(group, entry) for entry in (2, 3, 17)])

    # Unknown IDs and the wrong instrument or side
    for opcode in (MODIFY, DELETE, EXECUTE):
        await case(f"{beats.OPCODE_NAMES[opcode]} of an unknown ID", UNKNOWN_ID,
                   lambda: env.send(group, opcode, 0xFEEDFACE12345678, 40, 1, instr=5, side=BID))

    def wrong_side():
        order = env.add(group, 5, BID, 40, 6).head.order_id
        env.delete(group, order, instr=5, side=ASK)

    def wrong_instrument():
        order = env.add(group, 5, BID, 40, 6).head.order_id
        env.execute(group, order, 1, instr=6, side=BID)

    await case("side mismatch", UNKNOWN_ID, wrong_side)
    await case("instrument mismatch", UNKNOWN_ID, wrong_instrument)

    # ADD of a live ID, and of the same ID in another group
    def duplicate():
        order = env.add(group, 5, BID, 40, 6).head.order_id
        env.add((group + 1) % env.groups, 5, BID, 40, 6, order_id=order)
        env.add(group, 6, ASK, 45, 1, order_id=order)

    await case("ADD of a live ID", DUPLICATE_ID, duplicate)

    # EXECUTE one above the remaining quantity
    def over():
        order = env.add(group, 5, BID, 41, 6).head.order_id
        env.execute(group, order, 2)
        env.execute(group, order, 5)

    await case("EXECUTE above the remaining quantity", OVER_EXECUTE, over)

    # Order ceiling: the last ADD that fits, then one more
    ceiling = beats.group_reg(group, beats.G_ORDER_CEILING)

    async def ceiling_case():
        await rebuild(env, group)
        await env.write_reg(ceiling, model.order_count(group) + 1)
        before = model.counter(group, ORDER_FULL)
        env.add(group, 9, ASK, 7, 1)
        env.add(group, 9, ASK, 8, 1)
        await expect(env, "ORDER_CEILING reached", group, ORDER_FULL, STALE, before)
        await env.write_reg(ceiling, beats.ORDER_CEILING_MAX)

    await ceiling_case()

    # Leaf ceiling: a new level in a side that has a leaf, then a new side
    leaf_ceiling = beats.group_reg(group, beats.G_LEAF_CEILING)
    await rebuild(env, group)
    await env.write_reg(leaf_ceiling, model.leaf_count(group))
    before = model.counter(group, LEVEL_FULL)
    env.add(group, 1, BID, 97, 1)
    env.add(group, 14, ASK, 97, 1)
    await expect(env, "LEAF_CEILING reached", group, LEVEL_FULL, STALE, before)
    await env.write_reg(leaf_ceiling, 1 << env.leaf_bits)

    # A reprice to the top of a full leaf needs a split, and when that fails
    # the order's old level stays
    ids = [env.new_id() for _ in range(16)]
    full = [(ids[level], 1, BID, 100 - level, 5) for level in range(16)]
    await rebuild(env, group, full)
    await env.write_reg(leaf_ceiling, model.leaf_count(group))
    levels = model.levels(group, beats.entry_of(1, BID))
    before = model.counter(group, LEVEL_FULL)
    env.modify(group, ids[2], 200, 5, instr=1, side=BID)
    await expect(env, "reprice whose add fails", group, LEVEL_FULL, STALE, before)
    assert model.levels(group, beats.entry_of(1, BID)) == levels
    await env.write_reg(leaf_ceiling, 1 << env.leaf_bits)

    await rebuild(env, group)
    await env.check_all(groups=[group])
    env.finish()
