# Snapshot starts, recovery from STALE, epochs and the scrubber

import random
from collections import Counter

import cocotb

from book import beats
from book.beats import ASK, BID, DUPLICATE_ID, GAPS, LIVE, STALE, STALE_DROPS, UNKNOWN_ID
from book.directed import EngineView, check_error, check_state, expect, live_group, settle
from book.env import cycles, open_env

# Snapshot starts that advance a group's epoch all the way round
EPOCHS = 64


def random_orders(rng, count, instruments=(0, 1, 2, 3)):
    return [(None, rng.choice(instruments), rng.randrange(2), rng.randrange(100, 120), rng.randrange(1, 100))
            for _ in range(count)]


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_snapshot_starts_in_a_row(dut):
    """Snapshots of one group back to back: single MARKs with start and end,
    snapshots of several ADDs, MARK start and end around ADDs, and starts
    that a new start abandons in SYNC, with changes between them and traffic
    of another group alongside."""
    env = await open_env(dut, seed=301)
    view = EngineView(env)
    rng = random.Random(301)
    group, other = 1, 2
    await live_group(env, other)

    for index in range(24):
        kind = index % 4
        if kind == 0:
            env.snapshot(group, [])
        elif kind == 1:
            env.snapshot(group, random_orders(rng, 3))
        elif kind == 2:
            env.mark(group, snapshot=True, start=True)
            for order in random_orders(rng, 2):
                env.add(group, *order[1:], snapshot=True)
            env.mark(group, snapshot=True, end=True)
        else:
            env.mark(group, snapshot=True, start=True)
            env.add(group, 5, ASK, 130, 4, snapshot=True)
        if kind != 3 and rng.random() < 0.5:
            env.add(group, 6, BID, rng.randrange(90, 100), 3)
        env.add(other, rng.randrange(4), rng.randrange(2), rng.randrange(50, 60), 2)
    last = env.snapshot(group, random_orders(rng, 4))
    await last.wait()
    expect(last, "applied")
    assert env.model.messages(group) > 60

    await settle(env, groups=[group, other], sides=[(g, e) for g in (group, other) for e in range(14)])
    for number in (group, other):
        await check_state(env, number, LIVE)
        view.check_live(env, number)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_recovery_from_stale(dut):
    """A gap and then a DUPLICATE_ID make the group STALE, each with its gap
    update and RECOVERY bit, and a snapshot brings it back LIVE."""
    env = await open_env(dut, seed=302)
    view = EngineView(env)
    rng = random.Random(302)
    group = 3
    await live_group(env, group, {0: [(100, 5)], 3: [(104, 6)]})
    first = env.add(group, 4, BID, 99, 7)
    await first.wait()

    # Gap, then messages dropped in STALE
    gap = env.add(group, 4, BID, 98, 7, skip=3)
    await gap.wait()
    expect(gap, "gap")
    dropped = [env.add(group, 4, BID, 97 - k, 1) for k in range(3)]
    await dropped[-1].wait()
    for message in dropped:
        expect(message, "stale")
    await env.quiesce()
    await check_state(env, group, STALE)
    assert view.state[group] == STALE, "no gap update reached the engine"
    assert await env.read_reg(beats.counter_reg(group, GAPS)) == 1
    assert await env.read_reg(beats.counter_reg(group, STALE_DROPS)) == 3

    # Snapshot back to LIVE
    last = env.snapshot(group, random_orders(rng, 5))
    await last.wait()
    await env.quiesce()
    await check_state(env, group, LIVE)
    view.check_live(env, group)

    # An order error, then a snapshot again
    duplicate = env.add(group, 0, ASK, 200, 1, order_id=last.head.order_id)
    await duplicate.wait()
    expect(duplicate, "duplicate_id")
    await env.quiesce()
    await check_error(env, group, DUPLICATE_ID)
    assert view.state[group] == STALE, "no gap update reached the engine"
    last = env.snapshot(group, random_orders(rng, 5))
    await settle(env, groups=[group])
    await check_state(env, group, LIVE)
    view.check_live(env, group)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_cleared_orders_invisible(dut):
    """Orders of a group before its snapshot start are gone at once: their
    IDs can be added again one slot behind the start, and a DELETE, MODIFY
    or EXECUTE of one finds UNKNOWN_ID."""
    env = await open_env(dut, seed=303)
    view = EngineView(env)
    group = 2
    await live_group(env, group)
    old = [env.add(group, k % 3, k & 1, 500 + k, 10 + k) for k in range(8)]
    await old[-1].wait()
    ids = [message.head.order_id for message in old]

    # Start, then the old IDs again in the slots right behind it
    start = env.add(group, 7, BID, 300, 3, snapshot=True, start=True)
    again = [env.add(group, 8, ASK, 310 + k, 4, order_id=ids[k], snapshot=True) for k in range(2)]
    end = env.mark(group, snapshot=True, end=True)
    await end.wait()
    for message in [start] + again + [end]:
        expect(message, "applied")
    env.log.info("old ID accepted %d cycles after the snapshot start", again[0].edges[0] - start.tail_edge)

    # Each of the other old IDs is unknown, one error per snapshot
    probes = [
        lambda: env.delete(group, ids[2], instr=2, side=BID),
        lambda: env.modify(group, ids[3], 520, 5, instr=0, side=ASK),
        lambda: env.execute(group, ids[4], 1, instr=1, side=BID),
    ]
    for count, probe in enumerate(probes, start=1):
        message = probe()
        await message.wait()
        expect(message, "unknown_id")
        await env.quiesce()
        await check_error(env, group, UNKNOWN_ID, count=count)
        recovery = env.snapshot(group, [(None, 9, ASK, 400 + count, 1)])
        await recovery.wait()
        expect(recovery, "applied")

    await settle(env, groups=[group])
    count = await env.read_reg(beats.group_reg(group, beats.G_ORDER_COUNT))
    assert count == 1, f"ORDER_COUNT reads {count}, one order after the last snapshot"
    view.check_live(env, group)
    env.finish()


async def epoch_round(env, group, other, starts, carry_orders, busy):
    """Orders placed in one epoch, then `starts` snapshot starts of the group
    in a row, then the old IDs. With busy, four messages of another group go
    between the starts, so the feed leaves the scrubber no slots. Returns
    the tail edges of the opening start and the others, and the number of
    messages accepted between the opening and the start that reuses its
    epoch."""
    opening = env.snapshot(group, [])
    placed = [env.add(group, k, BID, 700 + k, 5) for k in range(4)]
    ids = [message.head.order_id for message in placed]
    messages = []
    fillers = []
    for number in range(starts):
        if carry_orders:
            messages.append(env.add(group, 5, ASK, 800, 1, snapshot=True, start=True, end=True))
        else:
            messages.append(env.snapshot(group, []))
        if busy and number < starts - 1:
            first = env.add(other, 0, BID, 50, 1)
            second = env.add(other, 1, ASK, 60, 1)
            fillers += [first, second, env.delete(other, first.head.order_id),
                        env.delete(other, second.head.order_id)]

    # The epoch of the placed orders comes round again. Their IDs are free,
    # and an order of theirs is unknown.
    readd = env.add(group, 6, BID, 600, 2, order_id=ids[0])
    probe = env.delete(group, ids[1], instr=1, side=BID)
    await probe.wait()
    for message in [opening] + placed + messages + fillers + [readd]:
        expect(message, "applied")
    expect(probe, "unknown_id")
    edges = [opening.tail_edge] + [message.tail_edge for message in messages]
    reuse = edges[EPOCHS]
    between = sum(edges[0] < message.tail_edge <= reuse for message in placed + messages + fillers)
    return edges, between


@cocotb.test(timeout_time=cycles(100000), timeout_unit="ns")
async def test_epoch_wait(dut):
    """More than 63 snapshot starts of one group within one scrubber sweep:
    the ingress must hold the feed until the sweep completes, for no longer
    than two sweeps, and orders of the reused epoch must stay gone."""
    env = await open_env(dut, seed=304)
    view = EngineView(env)
    rng = random.Random(304)
    group, other = 0, 3
    await live_group(env, other)
    sweep = 1 << env.bucket_bits
    bound = 1 << (env.bucket_bits + 2)

    # A start takes about five slots here, so the sweep must be longer than
    # 63 x 4 free slots for a round of starts to outrun it
    assert sweep > 4 * (EPOCHS - 1), f"a sweep of {sweep} slots is too short to be outrun"

    waits = []
    free_slots = []
    rounds = [(EPOCHS, False, False), (EPOCHS + 1, False, False), (EPOCHS, True, False), (EPOCHS, False, True)]
    for number, (starts, carry, busy) in enumerate(rounds):
        edges, between = await epoch_round(env, group, other, starts, carry, busy)
        steps = [later - earlier for earlier, later in zip(edges, edges[1:])][1:]
        usual = sorted(steps)[len(steps) // 2]
        waits.append(max(steps) - usual if max(steps) > 2 * usual else 0)

        # Slots that the feed left free, at most, between the opening start
        # and the one that reuses its epoch
        free_slots.append((edges[EPOCHS] - edges[0]) // 2 - between)
        env.log.info("round %d: starts every %s cycles, %d free slots at most", number,
                     dict(sorted(Counter(steps).items())), free_slots[-1])
        await env.wait_cycles(20)

    env.log.info("FIGURE epoch wait: %s cycles past the usual distance of starts, bound %d", waits, bound)
    assert max(waits) <= bound, f"a snapshot start waited {max(waits)} cycles, past two sweeps of {bound} cycles"
    assert all(free >= sweep for free in free_slots), \
        f"an epoch reused with fewer free slots than one sweep of {sweep} since it was left: {free_slots}"

    # Without its stall a round would have left less than a sweep free
    needed = [wait for wait, free in zip(waits, free_slots) if free - wait // 2 < sweep]
    assert needed, f"no round outran a sweep of {sweep} slots, so no epoch wait was exercised: {free_slots}"
    assert all(needed), f"a round of starts did not stall the feed: waits {waits}"

    last = env.snapshot(group, random_orders(rng, 3))
    await last.wait()
    await settle(env, groups=[group, other], sides=[(g, e) for g in (group, other) for e in range(14)])
    view.check_live(env, group)
    view.check_live(env, other)
    env.finish()
