# Update framing and the group state machine at the top level

import cocotb

from tb import beats
from tb.helpers import Feed, check_status, finish, full_book, new_rng, setup

STALE = beats.STATE_STALE
SYNC = beats.STATE_SYNC
LIVE = beats.STATE_LIVE


async def settle(env, cycles=80):
    await env.drain()
    await env.wait_quiet(cycles)


def expect(env, model, group, state, outcome=None):
    """Cross-check the model's step against the transition table."""
    packet = env.packets[-1]
    assert model.state(group) == state, (
        f"group {group}: model state {model.state(group)}, table says {state}"
    )
    if outcome is not None:
        assert packet.outcome == outcome, f"packet outcome {packet.outcome}, table says {outcome}"


async def make_live(env, feed, group, rng, quotes=None):
    await feed.snapshot(group, quotes if quotes is not None else full_book(rng))
    await settle(env)


@cocotb.test()
async def test_framing(dut):
    env, model, board = await setup(dut, seed=11)
    rng = new_rng(11)
    feed = Feed(env)
    group = 2
    other = 3
    neighbour = 1
    for g in (group, other, neighbour):
        await make_live(env, feed, g, rng)
    await check_status(env, model, [group, other, neighbour], "after snapshots")

    # Lone tail
    await env.send_beats([(beats.tail(feed.next[group]), 1, group)])
    await settle(env)
    assert env.packets[-1].lone and env.packets[-1].outcome == "framing"
    await check_status(env, model, [group], "lone tail")

    # TDEST changes between head and tail
    await env.send_update(group, 0, beats.BID, 99990, 7, feed.next[group], tail_dest=other)
    await settle(env)
    assert env.packets[-1].outcome == "framing"
    await check_status(env, model, [group, other], "TDEST change")

    # Instruments 21 to 31
    for instr in range(21, 32):
        await env.send_update(group, instr, instr & 1, 5, 5, feed.next[group])
    await settle(env)
    assert [p.outcome for p in env.packets[-11:]] == ["framing"] * 11
    await check_status(env, model, [group], "instrument above 20")

    # Missing tail, then another group's update at once
    await env.send_beats([(beats.head(1, beats.ASK, 99950, 3), 0, group)])
    await feed.update(neighbour, 1, beats.ASK, 99949, 4)
    await settle(env)
    assert env.packets[-2].outcome == "framing" and env.packets[-2].group == group
    assert env.packets[-1].outcome == "commit" and env.packets[-1].group == neighbour
    await check_status(env, model, [group, neighbour], "missing tail")

    # The group still takes its next sequence
    await feed.update(group, 1, beats.ASK, 99951, 9)
    await settle(env)
    assert env.packets[-1].outcome == "commit"

    # TDEST at or above GROUPS, only reachable when GROUPS is below 16
    if env.groups < 16:
        stray = env.groups
        await env.send_update(stray, 0, beats.BID, 1, 1, 1)
        await env.send_beats([(beats.tail(2), 1, stray)])
        await settle(env)
        assert [p.outcome for p in env.packets[-2:]] == ["unrouted", "unrouted"]
    else:
        env.log.info("TDEST >= GROUPS cannot be driven with GROUPS=16 and a 4-bit TDEST")

    await check_status(env, model, range(env.groups), "end")
    await finish(env, board)


@cocotb.test()
async def test_state_table(dut):
    env, model, board = await setup(dut, seed=12)
    rng = new_rng(12)
    feed = Feed(env, first=100)
    group = 5 % env.groups

    # STALE, no history: only a snapshot start is taken
    await feed.update(group, 0, beats.BID, 99990, 5)
    await feed.update(group, 0, beats.BID, 99990, 5, snapshot=True)
    await feed.update(group, 0, beats.BID, 99990, 5, snapshot=True, end=True)
    await settle(env)
    assert [p.outcome for p in env.packets[-3:]] == ["stale"] * 3
    expect(env, model, group, STALE)
    await check_status(env, model, [group], "STALE without history")

    # Snapshot start in STALE opens SYNC
    book = full_book(rng)
    await feed.update(group, *book[0], snapshot=True, start=True)
    await settle(env)
    expect(env, model, group, SYNC, "commit")
    await check_status(env, model, [group], "snapshot start from STALE")

    # SYNC: in sequence, old, snapshot start not new, error
    await feed.update(group, *book[1], snapshot=True)
    await settle(env)
    expect(env, model, group, SYNC, "commit")
    await env.send_update(group, *book[2], feed.next[group] - 1, snapshot=True)
    await settle(env)
    expect(env, model, group, SYNC, "duplicate")
    await env.send_update(group, *book[2], feed.next[group] - 1, snapshot=True, start=True)
    await settle(env)
    expect(env, model, group, SYNC, "duplicate")
    await env.send_update(group, *book[2], feed.next[group], snapshot=True, error=True)
    await settle(env)
    expect(env, model, group, SYNC, "error")
    await check_status(env, model, [group], "SYNC drops")

    # SYNC: in sequence, snapshot end opens LIVE
    for quote in book[2:-1]:
        await feed.update(group, *quote, snapshot=True)
    await feed.update(group, *book[-1], snapshot=True, end=True)
    await settle(env)
    expect(env, model, group, LIVE, "commit")
    await check_status(env, model, [group], "snapshot end")

    # LIVE: in sequence, with the snapshot flag alone, with a stray end
    await feed.update(group, 0, beats.BID, book[0][2] + 1, 11)
    await feed.update(group, 0, beats.ASK, book[1][2] - 1, 12, snapshot=True)
    await feed.update(group, 1, beats.BID, book[2][2] + 1, 13, snapshot=True, end=True)
    await settle(env)
    assert [p.outcome for p in env.packets[-3:]] == ["commit"] * 3
    expect(env, model, group, LIVE)

    # LIVE: old and not-new snapshot start are duplicates
    await env.send_update(group, 2, beats.BID, 5, 5, feed.next[group] - 2)
    await env.send_update(group, 2, beats.BID, 5, 5, feed.next[group] - 1, snapshot=True, start=True, end=True)
    await env.send_update(group, 2, beats.BID, 5, 5, feed.next[group] ^ 0x80000000)
    await settle(env)
    assert [p.outcome for p in env.packets[-3:]] == ["duplicate"] * 3
    expect(env, model, group, LIVE)
    await env.send_update(group, 2, beats.BID, 5, 5, feed.next[group], error=True)
    await settle(env)
    expect(env, model, group, LIVE, "error")
    await check_status(env, model, [group], "LIVE drops")

    # LIVE: gap
    feed.skip(group, 3)
    gap_seq = await feed.update(group, 2, beats.BID, 5, 5)
    await settle(env)
    expect(env, model, group, STALE, "gap")
    await check_status(env, model, [group], "LIVE gap")

    # STALE with history: the gap's sequence is the last event
    await env.send_update(group, 3, beats.BID, 5, 5, gap_seq, snapshot=True, start=True, end=True)
    await settle(env)
    expect(env, model, group, STALE, "duplicate")
    await feed.update(group, 3, beats.BID, 5, 5)
    await feed.update(group, 3, beats.BID, 5, 5, snapshot=True, end=True)
    await settle(env)
    expect(env, model, group, STALE, "stale")

    # Snapshot start that is also its end opens LIVE at once
    await feed.update(group, 3, beats.BID, 99870, 8, snapshot=True, start=True, end=True)
    await settle(env)
    expect(env, model, group, LIVE, "commit")
    await check_status(env, model, [group], "one-update snapshot")

    # New snapshot start while LIVE restarts SYNC
    await feed.update(group, 4, beats.ASK, 99850, 8, snapshot=True, start=True)
    await settle(env)
    expect(env, model, group, SYNC, "commit")

    # SYNC gap
    feed.skip(group, 1)
    await feed.update(group, 4, beats.BID, 99830, 8, snapshot=True)
    await settle(env)
    expect(env, model, group, STALE, "gap")
    await check_status(env, model, [group], "SYNC gap")

    # Serial arithmetic across the wrap, on a group without history
    fresh = 6 % env.groups
    feed.next[fresh] = 0xFFFFFFFE
    await feed.update(fresh, 0, beats.BID, 99990, 2, snapshot=True, start=True)
    await feed.update(fresh, 0, beats.ASK, 99995, 2, snapshot=True)
    await feed.update(fresh, 1, beats.BID, 99950, 2, snapshot=True, end=True)
    await feed.update(fresh, 1, beats.ASK, 99955, 2)
    await settle(env)
    assert [p.outcome for p in env.packets[-4:]] == ["commit"] * 4
    expect(env, model, fresh, LIVE)
    await check_status(env, model, [group, fresh], "sequence wrap")

    await finish(env, board)


@cocotb.test()
async def test_gap_then_snapshot(dut):
    env, model, board = await setup(dut, seed=13)
    rng = new_rng(13)
    feed = Feed(env, first=1000)
    group = 7 % env.groups
    await make_live(env, feed, group, rng)
    sent = {q.entry: q for q in env.quotes_of(group)}
    present = {entry for entry, q in sent.items() if not q.delete}
    assert present, "the snapshot produced no implied quote"

    # Gap: deletes for every sent entry, stamped with the gap's sequence
    mark = len(env.quotes)
    feed.skip(group, 5)
    gap_seq = await feed.update(group, 0, beats.BID, 1, 1)
    await settle(env)
    after = [q for q in env.quotes[mark:] if q.group == group]
    assert all(q.delete for q in after), "a quote other than a delete followed the gap"
    assert all(q.stamp == gap_seq for q in after), "delete not stamped with the gap's sequence"
    assert {q.entry for q in after} == present, "deletes differ from the entries sent present"
    assert len(after) == len(present), "an entry was deleted twice"
    await check_status(env, model, [group], "gap")

    # A complete snapshot rebuilds the group
    await make_live(env, feed, group, rng)
    await check_status(env, model, [group], "rebuilt")
    await finish(env, board)


@cocotb.test()
async def test_gap_inside_snapshot(dut):
    env, model, board = await setup(dut, seed=14)
    rng = new_rng(14)
    feed = Feed(env, first=10)
    group = 1 % env.groups
    book = full_book(rng)

    # Snapshot 10, 11, then 12 lost: the rest of it is ignored
    await feed.update(group, *book[0], snapshot=True, start=True)
    await feed.update(group, *book[1], snapshot=True)
    feed.skip(group)
    for quote in book[2:-1]:
        await feed.update(group, *quote, snapshot=True)
    await feed.update(group, *book[-1], snapshot=True, end=True)
    await settle(env)
    outcomes = [p.outcome for p in env.packets if p.group == group]
    assert outcomes[:3] == ["commit", "commit", "gap"]
    assert set(outcomes[3:]) == {"stale"}
    expect(env, model, group, STALE)
    await check_status(env, model, [group], "broken snapshot")

    # The next complete snapshot rebuilds it
    await make_live(env, feed, group, rng)
    expect(env, model, group, LIVE)
    await check_status(env, model, [group], "complete snapshot")
    await finish(env, board)


@cocotb.test()
async def test_snapshot_after_loss(dut):
    env, model, board = await setup(dut, seed=15)
    rng = new_rng(15)
    feed = Feed(env)
    sync_group = 8 % env.groups
    live_group = 9 % env.groups

    # SYNC: snapshot 200 to 204, 205 lost, new snapshot from 230
    feed.next[sync_group] = 200
    book = full_book(rng)
    await feed.update(sync_group, *book[0], snapshot=True, start=True)
    for quote in book[1:5]:
        await feed.update(sync_group, *quote, snapshot=True)
    await settle(env)
    expect(env, model, sync_group, SYNC)
    feed.next[sync_group] = 230
    await feed.snapshot(sync_group, full_book(rng))
    await settle(env)
    outcomes = [p.outcome for p in env.packets if p.group == sync_group]
    assert set(outcomes) == {"commit"}, outcomes
    expect(env, model, sync_group, LIVE)
    await check_status(env, model, [sync_group], "snapshot after loss in SYNC")

    # LIVE: 100 to 103 received, 104 lost, snapshot from 105
    feed.next[live_group] = 58
    await make_live(env, feed, live_group, rng)
    feed.next[live_group] = 100
    for step in range(4):
        await feed.update(live_group, step % 6, beats.BID, 99990 - 40 * (step % 6) - 5, 10 + step)
    feed.skip(live_group)
    await feed.snapshot(live_group, full_book(rng))
    await settle(env)
    expect(env, model, live_group, LIVE)
    assert all(p.outcome == "commit" for p in env.packets if p.group == live_group)
    await check_status(env, model, [sync_group, live_group], "snapshot after loss in LIVE")
    await finish(env, board)


@cocotb.test()
async def test_duplicates(dut):
    env, model, board = await setup(dut, seed=16)
    rng = new_rng(16)
    feed = Feed(env, first=500)
    group = 12 % env.groups
    await make_live(env, feed, group, rng)
    last = feed.next[group] - 1

    # Replays of old updates, a replayed snapshot and an old snapshot start
    for seq in range(last - 10, last + 1):
        await env.send_update(group, 0, beats.BID, 1, 1, seq)
    await env.send_update(group, 0, beats.BID, 1, 1, 500, snapshot=True, start=True, end=True)
    await env.send_update(group, 0, beats.BID, 1, 1, last - 0x7FFFFFFF)
    await settle(env)
    assert all(p.outcome == "duplicate" for p in env.packets[-13:])
    expect(env, model, group, LIVE)
    await check_status(env, model, [group], "duplicates")

    # The group carries on in sequence
    await feed.update(group, 0, beats.BID, 99999, 1)
    await settle(env)
    assert env.packets[-1].outcome == "commit"
    await check_status(env, model, [group], "after duplicates")
    await finish(env, board)
