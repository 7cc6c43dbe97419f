# Directed cases for faults that the drawn builder tests let through

import cocotb

from book import beats
from book.beats import ASK, BID
from book.directed import EngineView, expect, live_group, publish_one, settle
from book.env import cycles, open_env

# Cycles after a tail by which its change has been picked by the publisher
PICKED = 64


def dirty_order(dirty, last):
    """Order in which the publisher sends a group's dirty book sides: each
    pick takes the first dirty entry after the last one sent, wrapping to
    the lowest."""
    left = set(dirty)
    order = []
    while left:
        after = [entry for entry in left if entry > last]
        last = min(after) if after else min(left)
        order.append(last)
        left.remove(last)
    return order


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_quantity_down_in_place(dut):
    """A MODIFY that lowers an order's quantity at its own price takes the
    difference off the level once, on a level of two orders on each side."""
    env = await open_env(dut, seed=601)
    view = EngineView(env)
    group, instr = 5, 9
    await live_group(env, group)

    for side, price in ((ASK, 250), (BID, 240)):
        entry = beats.entry_of(instr, side)
        first = env.add(group, instr, side, price, 40)
        second = env.add(group, instr, side, price, 25)
        await second.wait()
        expect(first, "applied")
        expect(second, "applied")
        await env.quiesce()

        before = tuple(env.model.top(group, entry))
        message = env.modify(group, first.head.order_id, price, 15)
        update = await publish_one(env, view, message, entry, before)
        expect(message, "applied")
        assert update is not None and env.model.top(group, entry) == (price, 40), \
            f"{message} left the top at {env.model.top(group, entry)}, the case needs ({price}, 40)"
        await env.depth_read(group, entry, 0)
        await env.depth_read(group, entry, 1)

    await settle(env, groups=[group], sides=[(group, beats.entry_of(instr, side)) for side in (BID, ASK)])
    view.check_live(env, group)
    env.finish()


@cocotb.test(timeout_time=cycles(120000), timeout_unit="ns")
async def test_snapshot_clears_deep_book(dut):
    """A new snapshot start over a bid side of three leaves and a few ask
    levels leaves only the levels of the new snapshot, frees the old leaves
    and counts only the new orders."""
    env = await open_env(dut, seed=602)
    view = EngineView(env)
    group, instr = 2, 4
    bid, ask = beats.entry_of(instr, BID), beats.entry_of(instr, ASK)
    await live_group(env, group, {
        bid: [(5000 - 2 * level, 10 + level) for level in range(40)],
        ask: [(5100 + level, 3) for level in range(5)],
    })
    await env.quiesce()
    assert len(env.model.leaves(group, bid)) == 3, \
        f"the model holds {len(env.model.leaves(group, bid))} bid leaves, the case needs 3"
    leaf_count = beats.group_reg(group, beats.G_LEAF_COUNT)
    expected, _ = env.model.read_reg(leaf_count)
    assert expected == 4, f"the model counts {expected} leaves of the group, the case needs 4"
    await env.read_reg(leaf_count, check=True)

    # Fewer and other levels on the same sides, and one elsewhere
    message = env.snapshot_book(group, {
        bid: [(4990, 7)],
        ask: [(5103, 9), (5150, 1)],
        beats.entry_of(17, BID): [(-20, 4)],
    })
    await message.wait()
    expect(message, "applied")
    await env.quiesce()
    assert env.model.levels(group, bid) == [(4990, 7)]
    await settle(env, groups=[group], sides=[(group, entry) for entry in range(beats.ENTRIES)])
    view.check_live(env, group)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_dirty_order_after_last_sent(dut):
    """m_axis_tob stalls, six clean book sides change one at a time, then
    all six change again along with two more. The sides picked before the
    second round go out first with their first values. The rest go out
    from the one after the last side picked, wrapping to the lowest, so a
    side that was picked and changed again waits its turn."""
    env = await open_env(dut, seed=603)
    group = 3
    await live_group(env, group)
    await env.quiesce()
    before = [update for _, update in env.updates if update.group == group]
    last_sent = before[-1].entry

    def change(entry, price, qty):
        instr, side = beats.split_entry(entry)
        return env.add(group, instr, side, price if side == BID else 1100 - price, qty)

    env.set_tob_ready(0.0)
    stall = env.edge
    first = {}
    for entry in (10, 11, 20, 21, 26, 27):
        message = change(entry, 500, 1 + entry)
        await message.wait()
        expect(message, "applied")
        first[entry] = tuple(env.model.top(group, entry))
        await env.wait_cycles(PICKED)

    # Every side of the first round gets a better price, so a side sent
    # with its first value was picked before this round
    dirty = [10, 11, 20, 21, 26, 27, 30, 5]
    for entry in dirty:
        message = change(entry, 510, 100 + entry)
        await message.wait()
        expect(message, "applied")
    await env.wait_cycles(PICKED)
    assert not [update for _, update in env.updates if update.edge > stall], "an update left with TREADY low"

    release = env.edge
    env.set_tob_ready(1.0)
    await env.quiesce()
    sent = [update for _, update in env.updates if update.group == group and update.edge >= release]
    held = 0
    while held < len(sent) and sent[held].value == first.get(sent[held].entry):
        held += 1
    assert not [update for update in sent[held:] if update.value == first.get(update.entry)], \
        f"a first-round value sent after a newer one: {[str(update) for update in sent]}"
    assert held < len(first), f"all {held} sides of the first round were picked with TREADY low, " \
                              "so the second round did not meet a full publisher"
    last = sent[held - 1].entry if held else last_sent
    got = [update.entry for update in sent[held:]]
    want = dirty_order(dirty, last)
    assert got == want, f"{held} updates held, then entries {got}, the publishing order from entry {last} gives {want}"
    await settle(env, groups=[group], sides=[(group, entry) for entry in dirty])
    env.finish()
