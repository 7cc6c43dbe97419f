# Deep book sides: 256 levels best first, 151 worst first, random depth

import random

import cocotb

from book import beats
from book.beats import ASK, BID, LEVEL_FULL, LIVE
from book.directed import EngineView, check_error, check_state, expect, live_group, publish_one, settle
from book.env import cycles, open_env

SIDE_LEVELS = 256
WORST_FIRST_LEVELS = 151


async def depth_sweep(env, group, entry):
    """Depth reads of every level of a book side and of the one past it."""
    levels = len(env.model.levels(group, entry))
    for level in range(levels + 1):
        await env.depth_read(group, entry, level)
    return levels


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_best_first_and_sweep(dut):
    """256 levels built best first on one bid side, two orders a level, then
    taken from the top one message at a time by partial EXECUTEs, DELETEs
    and full EXECUTEs. Every message moves the best and must publish it."""
    env = await open_env(dut, seed=201)
    view = EngineView(env)
    rng = random.Random(201)
    group, instr, side = 1, 6, BID
    entry = beats.entry_of(instr, side)
    await live_group(env, group)

    prices = []
    price = 40000
    for _ in range(SIDE_LEVELS):
        prices.append(price)
        price -= rng.randrange(1, 4)
    levels = []
    for price in prices:
        first = env.add(group, instr, side, price, rng.randrange(2, 5000))
        second = env.add(group, instr, side, price, rng.randrange(1, 5000))
        levels.append((first, second))
    await levels[-1][1].wait()
    for first, second in levels:
        expect(first, "applied")
        expect(second, "applied")
    leaves = env.model.leaves(group, entry)
    assert len(leaves) == 16 and all(len(leaf) == 16 for leaf in leaves), \
        f"the model holds leaves of {[len(leaf) for leaf in leaves]} levels"
    await env.quiesce()
    assert await depth_sweep(env, group, entry) == SIDE_LEVELS

    for index, (first, second) in enumerate(levels):
        one = first.head.order_id
        other = second.head.order_id
        for make in (lambda: env.execute(group, one, 1),
                     lambda: env.delete(group, one),
                     lambda: env.execute(group, other, env.model.order(group, other).qty)):
            before = tuple(env.model.top(group, entry))
            message = make()
            update = await publish_one(env, view, message, entry, before)
            expect(message, "applied")
            assert update is not None, f"{message} changed no top"
        if index in (63, 127, 200):
            await depth_sweep(env, group, entry)

    assert env.model.levels(group, entry) == []
    await settle(env, groups=[group], sides=[(group, entry)])
    view.check_live(env, group)
    free = await env.read_reg(beats.FREE_LEAVES)
    assert free == 1 << env.leaf_bits, f"FREE_LEAVES reads {free} with every book empty"
    env.finish()


@cocotb.test(timeout_time=cycles(100000), timeout_unit="ns")
async def test_worst_first_capacity(dut):
    """An ask side built worst first, each ADD a new best, holds 151 levels
    and refuses the 152nd with LEVEL_FULL."""
    env = await open_env(dut, seed=202)
    view = EngineView(env)
    group, instr, side = 2, 13, ASK
    entry = beats.entry_of(instr, side)
    await live_group(env, group)
    await env.quiesce()

    price = 90000
    for count in range(WORST_FIRST_LEVELS):
        before = tuple(env.model.top(group, entry))
        message = env.add(group, instr, side, price, 1 + count)
        await publish_one(env, view, message, entry, before)
        expect(message, "applied")
        price -= 3
    assert len(env.model.levels(group, entry)) == WORST_FIRST_LEVELS
    await depth_sweep(env, group, entry)

    before = tuple(env.model.top(group, entry))
    failed = env.add(group, instr, side, price, 5)
    await failed.wait()
    expect(failed, "level_full")
    await settle(env, groups=[group], sides=[(group, entry)])
    await check_error(env, group, LEVEL_FULL)
    assert view.book[group][entry] == before
    env.finish()


def random_message(env, rng, group, instr, side, mids):
    """One random ADD, MODIFY, DELETE or EXECUTE on a book side. New prices
    stop once the side has 12 leaves, so that the up to 50 messages not yet
    accepted cannot take it to its 16."""
    mid = mids[(group, instr)]
    book = env.orders.get(group, {})
    mine = [order_id for order_id, order in book.items() if order[:2] == [instr, side]]
    entry = beats.entry_of(instr, side)
    crowded = len(env.model.leaves(group, entry)) >= 12
    existing = [price for price, _ in env.model.levels(group, entry)]

    def price():
        if crowded and existing:
            return rng.choice(existing)
        offset = rng.randrange(400)
        return mid - 1 - offset if side == BID else mid + offset - 20

    choice = rng.random()
    if not mine or choice < 0.5:
        return env.add(group, instr, side, price(), rng.randrange(1, 1 << 16))
    order_id = rng.choice(mine)
    qty = book[order_id][3]
    if choice < 0.7:
        new_price = price() if rng.random() < 0.7 else book[order_id][2]
        return env.modify(group, order_id, new_price, rng.randrange(1, 1 << 16))
    if choice < 0.85:
        return env.delete(group, order_id)
    return env.execute(group, order_id, rng.randrange(1, qty + 1))


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_random_deep_books(dut):
    """Random traffic building deep books on both sides of three instruments
    of two groups, with backpressure on m_axis_tob in the second half."""
    env = await open_env(dut, seed=203)
    view = EngineView(env)
    rng = random.Random(203)
    groups = (0, 3)
    instruments = (2, 11, 20)
    mids = {(group, instr): rng.randrange(-500, 500) for group in groups for instr in instruments}
    for group in groups:
        await live_group(env, group)

    messages = []
    for round_ in range(3):
        if round_ == 2:
            env.set_tob_ready(0.3)
        for _ in range(2500):
            group = rng.choice(groups)
            messages.append(random_message(env, rng, group, rng.choice(instruments), rng.randrange(2), mids))
            if len(messages) % 50 == 0:
                await messages[-1].wait()
        await messages[-1].wait()
        depths = [len(env.model.levels(group, beats.entry_of(instr, side)))
                  for group in groups for instr in instruments for side in (BID, ASK)]
        env.log.info("round %d: levels per side %s", round_, depths)

    wrong = [f"{message}: {message.outcome}" for message in messages if message.outcome != "applied"]
    assert not wrong, f"{len(wrong)} messages not applied, first {wrong[:3]}"
    assert min(depths) >= 60, f"books not deep: {depths}"
    sides = [(group, beats.entry_of(instr, side)) for group in groups for instr in instruments
             for side in (BID, ASK)]
    await settle(env, groups=list(groups), sides=sides)
    for group in groups:
        await check_state(env, group, LIVE)
        view.check_live(env, group)
    env.finish()
