# EXPECTED after a gap, and groups rebuilt by a snapshot that starts there

import cocotb

from model.engine import STATE_NAMES
from tb import beats
from tb.helpers import Feed, check_status, finish, full_book, new_rng, setup

BID = beats.BID
ASK = beats.ASK
SPREAD_01 = beats.spread_instr(0, 1)
FAR_GAP = 0x40000000


async def settle(env, cycles=80):
    await env.drain()
    await env.wait_quiet(cycles)


async def read_expected(env, model, group, where, problems):
    """Read EXPECTED and hold it against the rule (the last event + 1) and
    the model. Returns the value read."""
    value = await env.group_reg(group, beats.EXPECTED)
    rule = (model.last_event(group) + 1) & beats.MASK32
    assert model.expected(group) == rule, f"{where}: the model has EXPECTED {model.expected(group):#x}, rule {rule:#x}"
    if value != rule:
        text = (f"{where}: EXPECTED reads {value:#x}, the last event is {model.last_event(group):#x} "
                f"so it must read {rule:#x}")
        problems.append(text)
        env.log.error("%s", text)
    return value


async def snapshot_from(env, feed, group, first, book):
    """The book as one snapshot with sequences from first on, as a builder
    sends it after software wrote OUT_SEQ = first - 1. Returns its packets."""
    mark = len(env.packets)
    feed.next[group] = first & beats.MASK32
    await feed.snapshot(group, book)
    await settle(env)
    return env.packets[mark:]


async def check_rebuilt(env, model, board, group, packets, where, problems):
    """The snapshot's start is new and the group is LIVE, quoting the model's
    implieds at the snapshot's end."""
    start = packets[0]
    if start.outcome != "commit":
        text = (f"{where}: snapshot start {start.seq:#x} dropped as {start.outcome}, the last event was "
                f"{model.last_event(group):#x} and the group stays {STATE_NAMES[model.state(group)]}")
        problems.append(text)
        env.log.error("%s", text)
        return
    state = await env.group_reg(group, beats.STATE)
    if state != beats.STATE_LIVE or model.state(group) != beats.STATE_LIVE:
        problems.append(f"{where}: STATE {state}, model {STATE_NAMES[model.state(group)]} after the snapshot")
        return
    last = packets[-1].seq
    final = model.final(group)
    quotes = [q for q in env.quotes_of(group) if q.stamp == last]
    if not quotes or not any(final):
        problems.append(f"{where}: {len(quotes)} quotes stamped {last:#x}, "
                        f"{sum(1 for value in final if value)} implieds in the model")
    board.check_final()


@cocotb.test()
async def test_expected_after_live_gap(dut):
    env, model, board = await setup(dut, seed=81)
    rng = new_rng(81)
    feed = Feed(env, groups=env.groups)
    group = 3 % env.groups
    problems = []

    # LIVE from a one-update snapshot, one commit, then 0x1002 lost
    await env.send_update(group, 0, BID, 100000, 5, 0x1000, snapshot=True, start=True, end=True)
    await env.send_update(group, SPREAD_01, ASK, 40, 5, 0x1001)
    await settle(env)
    assert model.state(group) == beats.STATE_LIVE and env.packets[-1].outcome == "commit"
    await env.send_update(group, 1, ASK, 99970, 4, 0x1003)
    await settle(env)
    assert env.packets[-1].outcome == "gap" and model.state(group) == beats.STATE_STALE
    assert await env.group_reg(group, beats.STATE) == beats.STATE_STALE
    assert await env.group_reg(group, beats.LAST) == 0x1001

    value = await read_expected(env, model, group, "gap at 0x1003", problems)
    if value != 0x1004:
        problems.append(f"EXPECTED {value:#x} after the gap at 0x1003, wanted 0x1004")

    # A snapshot from 0x1004 onwards is new and rebuilds the group
    packets = await snapshot_from(env, feed, group, 0x1004, full_book(rng))
    await check_rebuilt(env, model, board, group, packets, "snapshot from 0x1004", problems)
    await check_status(env, model, [group], "after the rebuild")
    await finish(env, board)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


@cocotb.test()
async def test_expected_after_sync_gap(dut):
    env, model, board = await setup(dut, seed=82)
    rng = new_rng(82)
    feed = Feed(env, groups=env.groups)
    group = 7 % env.groups
    problems = []
    book = full_book(rng)

    # A snapshot broken by a gap
    feed.next[group] = 0x2000
    await feed.update(group, *book[0], snapshot=True, start=True)
    await feed.update(group, *book[1], snapshot=True)
    await settle(env)
    assert model.state(group) == beats.STATE_SYNC
    feed.skip(group, 3)
    await feed.update(group, *book[2], snapshot=True)
    await settle(env)
    assert env.packets[-1].outcome == "gap" and env.packets[-1].seq == 0x2005
    assert await env.group_reg(group, beats.STATE) == beats.STATE_STALE
    await read_expected(env, model, group, "gap at 0x2005 in SYNC", problems)

    # Drops in STALE leave it: a lost update, a start at the gap, an error
    await env.send_update(group, *book[3], 0x2002)
    await env.send_update(group, *book[3], 0x2005, snapshot=True, start=True, end=True)
    await env.send_update(group, *book[3], 0x2006, snapshot=True, start=True, error=True)
    await settle(env)
    assert [p.outcome for p in env.packets[-3:]] == ["stale", "duplicate", "error"]
    await read_expected(env, model, group, "drops after the gap in SYNC", problems)

    # The snapshot that software asks for starts at EXPECTED
    packets = await snapshot_from(env, feed, group, 0x2006, book)
    await check_rebuilt(env, model, board, group, packets, "snapshot from 0x2006", problems)
    await check_status(env, model, [group], "after the rebuild")
    await finish(env, board)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


async def reach_gap(env, feed, model, group, kind, book):
    """Bring the group to a gap of the given kind from a full LIVE book."""
    await feed.snapshot(group, book)
    await settle(env)
    for quote in book[:3]:
        await feed.update(group, quote[0], quote[1], quote[2] + 1, quote[3])
    if kind == "SYNC gap":
        await feed.update(group, *book[0], snapshot=True, start=True)
        await feed.update(group, *book[1], snapshot=True)
        feed.skip(group, 2)
        await feed.update(group, *book[2], snapshot=True)
    elif kind == "LIVE gap":
        feed.skip(group, 1)
        await feed.update(group, *book[3])
    elif kind == "far gap":
        last = (feed.next[group] - 1) & beats.MASK32
        await env.send_update(group, *book[3], (last + FAR_GAP) & beats.MASK32)
    elif kind == "gap with a late tail":
        feed.skip(group, 4)
        await feed.update(group, *book[3], tail_delay=60)
    elif kind == "gap then stale drops":
        feed.skip(group, 2)
        await feed.update(group, *book[3])
        await feed.update(group, *book[4])
        await feed.update(group, *book[5])
    await settle(env)
    outcomes = [p.outcome for p in env.packets if p.group == group]
    assert "gap" in outcomes[-4:], f"{kind}: no gap, last outcomes {outcomes[-4:]}"
    assert model.state(group) == beats.STATE_STALE


@cocotb.test()
async def test_recovery_from_expected(dut):
    env, model, board = await setup(dut, seed=83)
    rng = new_rng(83)
    feed = Feed(env, groups=env.groups, first=0x5000)
    problems = []
    kinds = ["LIVE gap", "SYNC gap", "far gap", "gap with a late tail", "gap then stale drops"]
    groups = [(4 + 2 * index) % env.groups for index in range(len(kinds))]

    # Software's step after a reset of the builder alone: read EXPECTED and
    # write OUT_SEQ = EXPECTED - 1, so the builder's snapshot starts at
    # EXPECTED. It must rebuild the group from every state that a gap leaves.
    for kind, group in zip(kinds, groups):
        book = full_book(rng)
        await reach_gap(env, feed, model, group, kind, book)
        value = await read_expected(env, model, group, kind, problems)
        packets = await snapshot_from(env, feed, group, value, full_book(rng))
        env.log.info("%s: last event %#x, EXPECTED %#x, snapshot start %s", kind, model.last_event(group), value,
                     packets[0].outcome)
        await check_rebuilt(env, model, board, group, packets, f"{kind}, snapshot from EXPECTED {value:#x}",
                            problems)

    # The same step on a LIVE group with no gap
    group = 1 % env.groups
    await feed.snapshot(group, full_book(rng))
    await settle(env)
    value = await read_expected(env, model, group, "LIVE", problems)
    packets = await snapshot_from(env, feed, group, value, full_book(rng))
    await check_rebuilt(env, model, board, group, packets, "LIVE, snapshot from EXPECTED", problems)

    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    await check_status(env, model, groups + [group], "after the rebuilds")
    await finish(env, board)
