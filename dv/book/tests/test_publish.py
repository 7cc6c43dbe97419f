# The publisher under backpressure, republish, publish enables, gap updates and OUT_SEQ

import cocotb

from book import beats
from book.beats import ASK, BID, LIVE, STALE
from book.env import cycles, open_env


def book_orders(env, levels=3, instruments=(0, 1, 7, 20)):
    orders = []
    for instr in instruments:
        for level in range(levels):
            orders.append((None, instr, BID, 100 - level, 10 + level))
            orders.append((None, instr, ASK, 101 + level, 20 + level))
    return orders


async def go_live(env, groups, levels=3):
    for group in groups:
        env.snapshot(group, book_orders(env, levels))
    await env.quiesce()
    for group in groups:
        assert env.model.state(group) == LIVE


def updates_of(env, group, since=0, kind=None):
    return [update for seen, update in env.updates
            if update.group == group and update.edge >= since and (kind is None or seen == kind)]


def snapshot_starts(env, group, since=0):
    return [update for update in updates_of(env, group, since, "snapshot") if update.start]


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_long_stall(dut):
    """m_axis_tob stalled for a long run of changes on every group. The feed
    keeps going, the changes pile up in the dirty bits, and each changed
    side is sent once when the port opens."""
    env = await open_env(dut, seed=21)
    groups = list(range(env.groups))
    await go_live(env, groups)

    env.set_tob_ready(0.0)
    await env.wait_cycles(20)
    start = env.edge
    messages = [env.random_message(env.rng.choice(groups)) for _ in range(300)]
    await messages[-1].wait()
    taken = messages[-1].tail_edge - messages[0].edges[0]
    env.log.info("300 messages taken in %d cycles with m_axis_tob stalled", taken)
    assert taken < 300 * 8, f"the feed took {taken} cycles for 300 messages with m_axis_tob stalled"
    assert not [update for _, update in env.updates if update.edge > start], "updates left with TREADY low"
    await env.wait_cycles(200)
    release = env.edge
    env.set_tob_ready(1.0)
    await env.quiesce()
    # The updates already picked when the port stalled may be sent again
    # for later changes, so the first two after the release are left out
    after = [update for _, update in env.updates if update.edge >= release]
    held = {id(update) for update in after[:2]}
    for group in groups:
        sent = [update for update in updates_of(env, group, release) if id(update) not in held]
        entries = [update.entry for update in sent]
        assert len(entries) == len(set(entries)), f"group {group}: a side sent twice after the stall: {entries}"
    env.log.info("%d updates after the stall, first %s", len(after), [str(update) for update in after[:2]])
    await env.check_all(sides=[(group, entry) for group in groups for entry in (0, 1, 2, 3, 14, 15, 40, 41)])
    env.finish()


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_random_ready(dut):
    env = await open_env(dut, seed=22)
    groups = list(range(env.groups))
    await go_live(env, groups, levels=2)
    for ready in (0.5, 0.1, lambda edge: (edge // 37) % 3 != 0):
        env.set_tob_ready(ready)
        for _ in range(400):
            env.random_message(env.rng.choice(groups), idle=(0, 3))
        await env.quiesce()
        await env.check_all(depth=False)
    await env.check_all(sides=[(group, entry) for group in groups for entry in (0, 1, 2, 3, 14, 15, 40, 41)])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_republish(dut):
    env = await open_env(dut, seed=23)
    group = 1 % env.groups
    await go_live(env, [group])

    # After a snapshot: a fresh one with the current values
    since = env.edge
    await env.write_reg(beats.REPUBLISH, 1 << group)
    await env.quiesce()
    assert len(snapshot_starts(env, group, since)) == 1, "REPUBLISH of a LIVE group sent no snapshot"
    assert len(updates_of(env, group, since, "snapshot")) == beats.ENTRIES

    # During a snapshot held by a stall: it restarts from entry 0
    for index in range(3):
        env.random_message(group)
    await env.quiesce()
    await env.write_reg(beats.REPUBLISH, 1 << group)
    sent = len(env.updates)
    env.set_tob_ready(lambda edge: len(env.updates) < sent + 10)
    await env.wait_for(lambda: len(env.updates) >= sent + 10, 2000, "ten snapshot entries")
    await env.wait_cycles(50)
    since = env.edge
    changed = env.random_message(group)
    await env.write_reg(beats.REPUBLISH, 1 << group)
    env.set_tob_ready(1.0)
    await env.quiesce()
    starts = snapshot_starts(env, group, since)
    assert len(starts) == 1, f"{len(starts)} snapshot starts after a REPUBLISH in a snapshot"
    entries = [update.entry for update in updates_of(env, group, since, "snapshot")]
    assert entries[-beats.ENTRIES:] == list(range(beats.ENTRIES)), f"snapshot entries {entries}"
    assert changed.accepted

    # A group that is not LIVE ignores it, and sends its own when it goes LIVE
    env.add(group, 0, BID, 10, 1, skip=1)
    await env.quiesce()
    assert env.model.state(group) == STALE
    since = env.edge
    await env.write_reg(beats.REPUBLISH, 1 << group)
    await env.quiesce()
    assert not updates_of(env, group, since), "a STALE group sent something on REPUBLISH"
    await go_live(env, [group])
    assert len(snapshot_starts(env, group, since)) == 1

    await env.check_all(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_publish_enable(dut):
    env = await open_env(dut, seed=24, enable=False)
    group = 2 % env.groups
    other = 3 % env.groups
    mask = (1 << group) | (1 << other)

    def one_snapshot(target, since, what):
        sent = updates_of(env, target, since)
        entries = [update.entry for update in sent if update.snapshot]
        assert entries == list(range(beats.ENTRIES)) and len(sent) == beats.ENTRIES, \
            f"{what}: group {target} sent {len(sent)} updates, entries {[update.entry for update in sent]}, " \
            f"one whole snapshot expected"
        assert sent[0].start and sent[-1].end, f"{what}: snapshot flags {sent[0]} ... {sent[-1]}"
        wrong = [str(update) for update in sent if update.value != tuple(env.model.top(target, update.entry))]
        assert not wrong, f"{what}: snapshot entries that differ from the model's tops: {wrong[:4]}"

    # Disabled groups send nothing, also when they go LIVE
    await go_live(env, [group, other])
    assert not env.updates, "a disabled group sent updates"

    # Enable of LIVE groups sends their snapshots, and a republish one more
    since = env.edge
    await env.write_reg(beats.PUBLISH_ENABLE, mask)
    await env.quiesce()
    one_snapshot(group, since, "enable of a LIVE group")
    one_snapshot(other, since, "enable of a LIVE group")
    since = env.edge
    await env.write_reg(beats.REPUBLISH, mask)
    await env.quiesce()
    assert len(snapshot_starts(env, group, since)) == 1 and len(snapshot_starts(env, other, since)) == 1

    # Disable while LIVE: changes are dropped, not kept for later
    await env.write_reg(beats.PUBLISH_ENABLE, 1 << other)
    since = env.edge
    for _ in range(40):
        env.random_message(group)
        env.random_message(other)
    await env.quiesce()
    assert env.model.state(group) == LIVE
    assert not updates_of(env, group, since), "a disabled group sent updates"
    assert updates_of(env, other, since), "the enabled group sent nothing"

    # Enabling it again sends a snapshot of the current book and none of the
    # dropped changes. The group whose bit stays set sends nothing.
    since = env.edge
    await env.write_reg(beats.PUBLISH_ENABLE, mask)
    await env.quiesce()
    one_snapshot(group, since, "enable of a LIVE group after dropped changes")
    assert not updates_of(env, other, since), "a write that left a group's enable set sent updates"
    await env.write_reg(beats.REPUBLISH, 1 << group)
    env.random_message(group)
    await env.quiesce()

    # Enable of a STALE group and of a SYNC group sends one gap update each
    await env.write_reg(beats.PUBLISH_ENABLE, 0)
    env.add(group, 0, BID, 10, 1, skip=3)
    env.add(other, 0, BID, 10, 1, snapshot=True, start=True)
    await env.quiesce()
    assert env.model.state(group) == STALE and env.model.state(other) == beats.SYNC
    since = env.edge
    await env.write_reg(beats.PUBLISH_ENABLE, mask)
    await env.quiesce()
    for target in (group, other):
        gaps = updates_of(env, target, since, "gap")
        assert len(gaps) == 1 and len(updates_of(env, target, since)) == 1, \
            f"enable of group {target} in {beats.STATE_NAMES[env.model.state(target)]}: no lone gap update"

    # Enable, then the groups go LIVE and publish their snapshots
    since = env.edge
    await go_live(env, [group, other])
    assert len(snapshot_starts(env, group, since)) == 1 and len(snapshot_starts(env, other, since)) == 1

    await env.check_all(groups=[group, other])
    env.finish()


@cocotb.test(timeout_time=cycles(300000), timeout_unit="ns")
async def test_snapshot_abort(dut):
    """An order error during the publisher's snapshot, with m_axis_tob stalled
    and with it ready. The snapshot stops and the gap update goes next."""
    env = await open_env(dut, seed=25)
    group = 0
    for stalled in (True, False):
        since = env.edge
        env.snapshot(group, book_orders(env))
        if stalled:
            env.set_tob_ready(lambda edge: len(updates_of(env, group, since)) < 5)
            await env.wait_for(lambda: len(updates_of(env, group, since)) >= 5, 3000, "five snapshot entries")
            await env.wait_cycles(20)
        else:
            await env.wait_for(lambda: len(updates_of(env, group, since)) >= 1, 3000, "snapshot start")
        env.delete(group, 0xBAD, instr=0, side=BID)
        env.set_tob_ready(1.0)
        await env.quiesce()
        assert env.model.state(group) == STALE
        sent = updates_of(env, group, since)
        kinds = [update.snapshot for update in sent]
        assert not sent[-1].snapshot and sent[-1].is_gap_shape(), f"last update {sent[-1]}, not a gap update"
        if stalled:
            assert len(sent) < beats.ENTRIES + 1, f"the snapshot went on after the error ({len(sent)} updates)"
        env.log.info("%s: %d snapshot entries, then the gap update", "stalled" if stalled else "ready",
                     sum(kinds))

    # An error followed at once by a whole snapshot leaves the group LIVE
    for distance in (0, 2, 6):
        env.snapshot(group, book_orders(env, 1))
        await env.quiesce()
        env.execute(group, 0xBAD, 1, instr=0, side=BID)
        env.snapshot(group, book_orders(env, 2), idle=distance)
        await env.quiesce()
        assert env.model.state(group) == LIVE
        await env.check_all(groups=[group], depth=False)

    await env.check_all(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_out_seq(dut):
    env = await open_env(dut, seed=26)
    group = 3 % env.groups
    out_seq = beats.group_reg(group, beats.G_OUT_SEQ)
    await go_live(env, [group])

    # A LIVE group goes on from the written value, across the wrap
    await env.write_reg(out_seq, 0xFFFFFFFD)
    since = env.edge
    for step in range(4):
        env.add(group, 0, BID, 150 + step, 1)
    await env.quiesce()
    sent = updates_of(env, group, since)
    assert sent and sent[0].seq == 0xFFFFFFFE, f"first update after the OUT_SEQ write: {sent[0] if sent else None}"
    assert await env.read_reg(out_seq) == sent[-1].seq

    # A gap update skips two across the wrap
    await env.write_reg(out_seq, 0xFFFFFFFF)
    env.add(group, 0, BID, 10, 1, skip=1)
    await env.quiesce()
    gap = updates_of(env, group, since, "gap")
    assert gap and gap[-1].seq == 1, f"gap update after OUT_SEQ 0xFFFFFFFF: {gap[-1] if gap else None}"

    # The snapshot after a rebuild starts from the written value
    await env.write_reg(out_seq, 1000)
    since = env.edge
    await go_live(env, [group])
    starts = snapshot_starts(env, group, since)
    assert starts and starts[0].seq == 1001
    await env.check_all(groups=[group])
    env.finish()
