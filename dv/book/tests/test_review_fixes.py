# Fixes of the builder's specification review, one test per finding

import cocotb

from book import beats
from book.beats import ASK, BID, LEVEL_FULL, LIVE, STALE, STALE_DROPS, SYNC, UNKNOWN_ID
from book.directed import EngineView, check_error, check_state, expect, live_group, settle, updates_since
from book.env import cycles, open_env

STALL_CYCLES = 400

# Updates that may already be picked, or held on the port, when a clear or
# a republish reaches the publisher. They keep the values they were picked
# with.
PICKED_AHEAD = 2


def describe(sent):
    return ", ".join(f"{kind} {update}" for update, kind in sent)


def spread_book(group, count=6, base=200):
    """One or two levels on count book sides of both kinds."""
    book = {}
    for k in range(count):
        entry = beats.entry_of(2 * k + group % 2, k & 1)
        sign = -1 if entry & 1 == BID else 1
        book[entry] = [(base + 10 * k, 3 + k), (base + 10 * k + sign, 1 + k)]
    return book


def snapshot_orders(env, book):
    return [(env.new_id(), entry >> 1, entry & 1, price, qty)
            for entry in sorted(book) for price, qty in book[entry]]


def split_at_snapshot(sent):
    """The updates before the first snapshot entry, and from it on."""
    for index, (update, kind) in enumerate(sent):
        if kind == "snapshot":
            return sent[:index], sent[index:]
    return sent, []


def check_whole_snapshot(group, sent):
    entries = [update.entry for update, kind in sent if kind == "snapshot"]
    assert entries == list(range(beats.ENTRIES)), \
        f"group {group}: snapshot entries {entries}, one whole snapshot expected"
    assert len(sent) == beats.ENTRIES, \
        f"group {group}: updates after the snapshot: {describe(sent[beats.ENTRIES:])}"


def engine_states_since(view, group, edge):
    return [state for at, state in view.changes[group] if at > edge]


async def clear_of_live_case(env, view, group, stall):
    """A new snapshot of a LIVE enabled group, with m_axis_tob stalled or
    ready. A gap update goes out before the new snapshot, so the engine
    drops the old book, and the new snapshot rebuilds it."""
    await live_group(env, group, spread_book(group))
    await env.quiesce()
    view.check_live(env, group)

    if stall:
        env.set_tob_ready(0.0)

        # Changes that pile up behind the stall, one perhaps picked already
        for k in range(3):
            entry = beats.entry_of(2 * k + group % 2, k & 1)
            price = env.model.top(group, entry)[0] + (1 if entry & 1 == BID else -1)
            await env.add(group, entry >> 1, entry & 1, price, 9).wait()
        await env.wait_cycles(40)
    mark = env.edge

    new_book = {beats.entry_of(20, ASK): [(700, 2)], beats.entry_of(1, BID): [(150, 4), (149, 8)]}
    orders = snapshot_orders(env, new_book)
    last = env.snapshot(group, orders)
    await last.wait()
    expect(last, "applied")
    if stall:
        await env.wait_cycles(STALL_CYCLES)
    await env.quiesce()

    sent = updates_since(view, group, mark)
    before, rest = split_at_snapshot(sent)
    env.log.info("group %d, %s: %s", group, "stalled" if stall else "ready",
                 ", ".join(f"{kind} {update.entry} at {update.edge}" for update, kind in sent))
    gaps = [kind for _, kind in before].count("gap")
    assert gaps == 1 and before[-1][1] == "gap", \
        f"group {group}: a single gap update must come right before the new snapshot, got {describe(before)}"
    assert len(before) - 1 <= (PICKED_AHEAD if stall else 0), \
        f"group {group}: more updates ahead of the gap update than were picked: {describe(before)}"
    check_whole_snapshot(group, rest)
    assert engine_states_since(view, group, mark) == [STALE, SYNC, LIVE], \
        f"group {group}: the engine went {engine_states_since(view, group, mark)}"
    view.check_live(env, group)
    await check_state(env, group, LIVE)


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_clear_of_a_live_group(dut):
    """A snapshot start on a LIVE enabled group sends a gap update ahead of
    the group's new snapshot, with m_axis_tob ready and with it stalled."""
    env = await open_env(dut, seed=601)
    view = EngineView(env)
    for group, stall in ((1, False), (6, True), (1, True), (6, False)):
        await clear_of_live_case(env, view, group, stall)

    # Start and end in one message, twice back to back
    group = 9
    await live_group(env, group, spread_book(group))
    await env.quiesce()
    mark = env.edge
    first = env.snapshot(group, [(None, 3, ASK, 300, 1)])
    second = env.snapshot(group, [(None, 4, BID, 290, 2)])
    await second.wait()
    expect(first, "applied")
    expect(second, "applied")
    await env.quiesce()
    sent = updates_since(view, group, mark)
    before, _ = split_at_snapshot(sent)
    assert [kind for _, kind in before] == ["gap"], f"group {group}: {describe(before)}"
    view.check_live(env, group)
    await settle(env, groups=[1, 6, 9], sides=[(g, e) for g in (1, 6, 9) for e in (0, 1, 3, 4, 41)])
    env.finish()


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_enable_after_a_feed_snapshot(dut):
    """A builder reset, then a feed snapshot that makes a group LIVE before
    PUBLISH_ENABLE is written. The enable sends that group's snapshot, and
    a gap update for a group that is not LIVE."""
    env = await open_env(dut, seed=602)
    view = EngineView(env)
    live, stale = 2, 5
    for group in (live, stale):
        await live_group(env, group, spread_book(group))
    await env.quiesce()
    for group in (live, stale):
        view.check_live(env, group)

    await env.reset(cycles=4)
    mark = env.edge
    engine_last = list(view.last)
    for group in range(env.groups):
        await env.write_reg(beats.group_reg(group, beats.G_OUT_SEQ), engine_last[group])

    # The feed rebuilds one group before software enables publishing
    new_book = {beats.entry_of(7, BID): [(410, 6)], beats.entry_of(7, ASK): [(412, 5), (413, 1)]}
    last = env.snapshot(live, snapshot_orders(env, new_book))
    await last.wait()
    expect(last, "applied")
    await env.quiesce()
    assert not [update for _, update in env.updates if update.edge > mark], "updates before the enable"

    await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
    await env.quiesce()
    sent = updates_since(view, live, mark)
    check_whole_snapshot(live, sent)
    assert sent[0][0].seq == (engine_last[live] + 1) & beats.MASK32, \
        f"group {live}: the snapshot starts at {sent[0][0].seq:#x}, OUT_SEQ was {engine_last[live]:#x}"
    view.check_live(env, live)
    sent = updates_since(view, stale, mark)
    assert [kind for _, kind in sent] == ["gap"], f"group {stale}: {describe(sent)}"
    assert view.state[stale] == STALE
    await check_state(env, live, LIVE)
    await check_state(env, stale, STALE)

    # The other group recovers by its own snapshot
    await live_group(env, stale, {beats.entry_of(0, ASK): [(90, 1)]})
    await env.quiesce()
    view.check_live(env, stale)
    await settle(env, groups=[live, stale], sides=[(g, e) for g in (live, stale) for e in (0, 1, 14, 15)])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_republish_clears_dirty_bits(dut):
    """Sides changed while m_axis_tob is stalled, then a republish. The
    snapshot carries their values, and none is sent again after it."""
    env = await open_env(dut, seed=603)
    view = EngineView(env)
    group = 4
    book = spread_book(group, count=8)
    await live_group(env, group, book)
    await env.quiesce()

    env.set_tob_ready(0.0)
    await env.wait_cycles(10)
    mark = env.edge
    changed = []
    for entry in sorted(book)[:6]:
        price = env.model.top(group, entry)[0] + (1 if entry & 1 == BID else -1)
        changed.append(env.add(group, entry >> 1, entry & 1, price, 11))
    for message in changed:
        await message.wait()
        expect(message, "applied")
    await env.wait_cycles(60)
    assert not updates_since(view, group, mark), "updates left with TREADY low"

    await env.write_reg(beats.REPUBLISH, 1 << group)
    await env.wait_cycles(20)
    env.set_tob_ready(1.0)
    await env.quiesce()

    sent = updates_since(view, group, mark)
    env.log.info("after the republish: %s", ", ".join(f"{kind} {update.entry}" for update, kind in sent))
    before, rest = split_at_snapshot(sent)
    assert all(kind == "change" for _, kind in before) and len(before) <= PICKED_AHEAD, \
        f"ahead of the snapshot: {describe(before)}"
    check_whole_snapshot(group, rest)
    view.check_live(env, group)
    await settle(env, groups=[group], sides=[(group, entry) for entry in sorted(book)])
    env.finish()


def level_error(env, group):
    """A LEVEL_FULL from an ADD on a new side, with the group at its leaf
    ceiling of one."""
    entry = beats.entry_of(3, ASK)
    if env.model.levels(group, entry):
        entry = beats.entry_of(5, ASK)
    assert env.model.leaf_count(group) >= 1
    return env.add(group, entry >> 1, entry & 1, 333, 1)


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_no_level_operation_after_a_level_error(dut):
    """A MARK and a MODIFY to the same price and quantity right after a
    LEVEL_FULL, at several distances inside the window, each count in
    STALE."""
    env = await open_env(dut, seed=604)
    group = 3
    await env.write_reg(beats.group_reg(group, beats.G_LEAF_CEILING), 1)
    stale_count = 0
    for round_number, idle in enumerate((0, 0, 3, 11, 25)):
        order_id = env.new_id()
        last = env.snapshot(group, [(order_id, 0, BID, 100, 5)])
        await last.wait()
        expect(last, "applied")
        await env.quiesce()

        error = level_error(env, group)
        if round_number % 2:
            followers = [env.modify(group, order_id, 100, 5, idle=idle), env.mark(group, 4, ASK, idle=idle)]
        else:
            followers = [env.mark(group, 4, ASK, idle=idle), env.modify(group, order_id, 100, 5, idle=idle)]
        await followers[-1].wait()
        expect(error, "level_full")
        for message in followers:
            expect(message, "stale")
        env.log.info("idle %d: error tail at %d, then tails at %s", idle, error.tail_edge,
                     [message.tail_edge for message in followers])
        assert followers[-1].tail_edge - error.tail_edge <= 64, "the followers left the window"
        stale_count += 2
        await env.quiesce()
        await check_error(env, group, LEVEL_FULL, count=round_number + 1)
        value = await env.read_reg(beats.counter_reg(group, STALE_DROPS))
        assert value == stale_count, f"STALE reads {value}, expected {stale_count}"
        found = await env.depth_read(group, beats.entry_of(0, BID), 0)
        assert found == (True, 100, 5), f"frozen book's best {found}"

    await settle(env, groups=[group], sides=[(group, entry) for entry in (0, 1, 7, 9)])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_report_racing_a_snapshot_start(dut):
    """A level or order error followed by a new snapshot start of the same
    group after 0 to 40 idle cycles, so that the error report meets the
    start in every cycle of its window. The rebuilt group must end SYNC or
    LIVE, never STALE."""
    env = await open_env(dut, seed=605)
    view = EngineView(env)
    group = 7
    await env.write_reg(beats.group_reg(group, beats.G_LEAF_CEILING), 1)
    counts = {LEVEL_FULL: 0, UNKNOWN_ID: 0}
    rounds = [(LEVEL_FULL, idle) for idle in range(41)] + [(UNKNOWN_ID, idle) for idle in range(0, 41, 4)]
    for number, (code, idle) in enumerate(rounds):
        last = env.snapshot(group, [(None, 0, BID, 100 + number % 7, 5)])
        await last.wait()
        await env.quiesce()
        assert env.model.state(group) == LIVE

        if code == LEVEL_FULL:
            error = level_error(env, group)
        else:
            error = env.delete(group, env.new_id() | 1 << 60, instr=0, side=BID)
        end = number % 2 == 0
        start = env.add(group, 6, ASK, 250 + number, 2, snapshot=True, start=True, end=end, idle=idle)
        await start.wait()
        expect(error, beats.CODE_NAMES[code].lower())
        expect(start, "applied")
        counts[code] += 1
        env.log.info("%s, start %d idle cycles behind: error tail at %d, start tail at %d, end %s",
                     beats.CODE_NAMES[code], idle, error.tail_edge, start.tail_edge, end)
        await env.quiesce()

        state = LIVE if end else SYNC
        await check_state(env, group, state)
        if end:
            view.check_live(env, group)
        else:
            assert view.state[group] == STALE, \
                f"idle {idle}: the engine is {beats.STATE_NAMES[view.state[group]]} with the group in SYNC"

    await settle(env, groups=[group], sides=[(group, entry) for entry in (0, 13)])
    for code, count in counts.items():
        value = await env.read_reg(beats.counter_reg(group, code))
        assert value == count, f"{beats.CODE_NAMES[code]} reads {value}, expected {count}"
    env.finish()
