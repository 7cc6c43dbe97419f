# Order table, stash, order and leaf ceilings and the leaf pool at their limits

import random
import time

import cocotb

from book import beats
from book.beats import ASK, BID, LEVEL_FULL, LIVE, ORDER_FULL
from book.directed import check_error, check_state, colliding_ids, expect, live_group, settle
from book.env import cycles, open_env

CAPACITY = 16384
LEAF_LEVELS = 16
SIDE_LEAVES = 16


def sides_of(groups, entries):
    return [(group, entry) for group in groups for entry in entries]


async def all_applied(messages):
    for message in messages:
        await message.wait()
    wrong = [f"{message}: {message.outcome}" for message in messages if message.outcome != "applied"]
    assert not wrong, f"{len(wrong)} messages not applied in the model, first: {wrong[:4]}"


async def fill(env, ids, rng):
    """ADDs of ids spread over every group, on both sides of instrument 0,
    at eight prices a side so that every book side stays in one leaf."""
    for group in range(env.groups):
        await live_group(env, group)
    started = time.time()
    first_edge = env.edge
    messages = []
    for index, order_id in enumerate(ids):
        group = index % env.groups
        side = rng.randrange(2)
        price = (1000 - rng.randrange(8)) if side == BID else (1010 + rng.randrange(8))
        messages.append(env.add(group, 0, side, price, rng.randrange(1, 500), order_id=order_id))
    await all_applied(messages)
    env.log.info("%d ADDs accepted in %d cycles, %.0f s of wall time", len(ids), env.edge - first_edge,
                 time.time() - started)
    counts = [env.model.order_count(group) for group in range(env.groups)]
    assert sum(counts) == len(ids), f"the model holds {sum(counts)} orders after {len(ids)} ADDs"
    return messages


async def lookups(env, ids, rng, count):
    """DELETEs and EXECUTEs of orders picked from the full table, each DELETE
    followed in the next slot by an ADD of a new ID, so the table stays at
    its capacity and every freed place is taken at once."""
    picked = rng.sample(range(len(ids)), count)
    messages = []
    for number, index in enumerate(picked):
        order_id = ids[index]
        group = index % env.groups
        order = env.model.order(group, order_id)
        if number % 2:
            messages.append(env.execute(group, order_id, max(1, order.qty // 2), instr=order.instr,
                                        side=order.side))
            continue
        messages.append(env.delete(group, order_id, instr=order.instr, side=order.side))
        fresh = rng.getrandbits(64) | 1
        ids[index] = fresh
        messages.append(env.add(group, order.instr, order.side, order.price, rng.randrange(1, 500),
                                order_id=fresh))
    await all_applied(messages)


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_fill_random_ids(dut):
    """16,384 random IDs in the table, then lookups and replacements at the
    full table, with no ORDER_FULL, and a DELETE of every order."""
    env = await open_env(dut, seed=101)
    assert env.bucket_bits == 12, f"the stated capacity holds at BUCKET_BITS 12, not {env.bucket_bits}"
    rng = random.Random(101)
    ids = []
    known = set()
    while len(ids) < CAPACITY:
        order_id = rng.getrandbits(64)
        if order_id and order_id not in known:
            known.add(order_id)
            ids.append(order_id)
    await fill(env, ids, rng)
    env.log.info("stash holds %d records in the model", env.model.stash_count())
    await lookups(env, ids, rng, 2048)
    await settle(env, depth=True, sides=sides_of((0, 7, 15), range(4)))

    # Every order is found once more, by its DELETE
    removals = []
    for index, order_id in enumerate(ids):
        group = index % env.groups
        if env.model.order(group, order_id) is not None:
            removals.append(env.delete(group, order_id))
    await all_applied(removals)
    assert sum(env.model.order_count(group) for group in range(env.groups)) == 0
    await settle(env, depth=True, sides=sides_of((0, 15), range(2)))
    env.finish()


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_fill_sequential_ids(dut):
    """16,384 consecutive IDs from a base aligned to the run, which need no
    stash, then lookups and replacements at the full table."""
    env = await open_env(dut, seed=102)
    assert env.bucket_bits == 12, f"the stated capacity holds at BUCKET_BITS 12, not {env.bucket_bits}"
    rng = random.Random(102)
    base = rng.getrandbits(48) << 16
    ids = [base + offset for offset in range(CAPACITY)]
    await fill(env, ids, rng)
    assert env.model.stash_count() == 0, \
        f"the model puts {env.model.stash_count()} consecutive IDs in the stash"
    await lookups(env, ids, rng, 2048)
    await settle(env, depth=True, sides=sides_of((0, 8, 15), range(4)))
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_two_buckets_and_stash(dut):
    """IDs that share both buckets fill them, then the stash, then fail with
    ORDER_FULL in whichever group sends the next one. Removals free their
    place for an ADD in the very next slot, and a snapshot start frees every
    place of its group."""
    env = await open_env(dut, seed=103)
    rng = random.Random(103)
    buckets = 1 << env.bucket_bits
    bucket0, bucket1 = rng.randrange(buckets), rng.randrange(buckets)
    ids = colliding_ids(env.bucket_bits, bucket0, bucket1, 32, rng)
    ids1 = colliding_ids(env.bucket_bits, bucket0, bucket1, 2, rng, group=1)
    env.log.info("bucket %d of bank 0 and bucket %d of bank 1, IDs %s ..., in group 1 %s", bucket0, bucket1,
                 ", ".join(f"{order_id:#x}" for order_id in ids[:3]),
                 ", ".join(f"{order_id:#x}" for order_id in ids1))
    for group in range(3):
        await live_group(env, group)
    model = env.model

    # Four records in each bucket, then sixteen in the stash
    messages = [env.add(0, 2, BID, 500 - index % 4, 10 + index, order_id=order_id)
                for index, order_id in enumerate(ids[:24])]
    await all_applied(messages)
    assert model.bucket_count(0, bucket0) == 4 and model.bucket_count(1, bucket1) == 4
    assert model.stash_count() == 16
    in_stash = [order_id for order_id in ids[:24] if model.order(0, order_id).place == ("stash",)]

    # A DELETE from a bucket, from the stash and an EXECUTE to zero, each
    # followed in the next slot by an ADD that needs the freed place. The
    # ADDs go to another book side, so that no same-side wait comes between.
    pairs = [
        (env.delete(0, ids[0], instr=2, side=BID), env.add(0, 3, BID, 501, 3, order_id=ids[24])),
        (env.delete(0, in_stash[0], instr=2, side=BID), env.add(0, 3, BID, 501, 4, order_id=ids[25])),
        (env.execute(0, ids[1], model.order(0, ids[1]).qty, instr=2, side=BID),
         env.add(0, 3, BID, 502, 5, order_id=ids[26])),
    ]
    for removal, addition in pairs:
        await all_applied([removal, addition])
        assert addition.edges[0] == removal.tail_edge + 1, \
            f"{addition} not offered in the slot after {removal}: edges {removal.edges} {addition.edges}"
    assert model.order(0, ids[25]).place == ("stash",)
    assert model.stash_count() == 16

    # Other IDs still go in, and the next colliding ADD fails in its own
    # group. The group is part of the hash, so group 1 needs IDs of its own
    # to reach the same two buckets.
    other = env.add(2, 0, ASK, 700, 1, order_id=ids[0] ^ 1)
    failed1 = env.add(1, 2, BID, 500, 1, order_id=ids1[0])
    failed0 = env.add(0, 2, BID, 500, 1, order_id=ids[28])
    await all_applied([other])
    await failed0.wait()
    expect(failed1, "order_full")
    expect(failed0, "order_full")
    await env.quiesce()
    await check_error(env, 0, ORDER_FULL)
    await check_error(env, 1, ORDER_FULL)
    await check_state(env, 2, LIVE)

    # A snapshot start of group 0 frees all 24 places at once
    snapshot = [(order_id, 2, BID, 500 - index % 4, 10 + index) for index, order_id in enumerate(ids[:24])]
    last = env.snapshot(0, snapshot)
    await last.wait()
    assert model.stash_count() == 16 and model.state(0) == LIVE
    failed = env.add(0, 2, BID, 500, 1, order_id=ids[29])
    await failed.wait()
    expect(failed, "order_full")
    await settle(env, groups=[0, 1, 2], sides=sides_of((0, 1, 2), (0, 1, 4, 5, 6)))
    await check_error(env, 0, ORDER_FULL, count=2)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_order_ceiling(dut):
    """A group at its ORDER_CEILING refuses the next ADD with ORDER_FULL,
    while the other groups go on."""
    env = await open_env(dut, seed=104)
    rng = random.Random(104)
    group, neighbour, ceiling = 3, 4, 12
    await live_group(env, group)
    await live_group(env, neighbour)
    await env.quiesce()
    await env.write_reg(beats.group_reg(group, beats.G_ORDER_CEILING), ceiling)

    ids = [env.new_id() for _ in range(ceiling + 4)]
    messages = [env.add(group, index % 5, index & 1, 300 + (index & 1) * 10, 7, order_id=order_id)
                for index, order_id in enumerate(ids[:ceiling])]
    await all_applied(messages)
    assert env.model.order_count(group) == ceiling

    # A DELETE makes room for an ADD in the next slot
    removal = env.delete(group, ids[0])
    addition = env.add(group, 6, BID, 290, 2, order_id=ids[ceiling])
    await all_applied([removal, addition])

    neighbour_adds = [env.add(neighbour, 1, ASK, 400 + index, 3) for index in range(ceiling + 4)]
    failed = env.add(group, 6, BID, 291, 2, order_id=ids[ceiling + 1])
    await all_applied(neighbour_adds)
    await failed.wait()
    expect(failed, "order_full")
    await env.quiesce()
    await check_error(env, group, ORDER_FULL)
    await check_state(env, neighbour, LIVE)
    count = await env.read_reg(beats.group_reg(group, beats.G_ORDER_COUNT))
    assert count == ceiling, f"ORDER_COUNT reads {count} at the ceiling of {ceiling}"

    # The snapshot rebuilds the group up to the ceiling, and one more fails
    book = [(None, rng.randrange(21), rng.randrange(2), 300 + index, 1 + index) for index in range(ceiling)]
    last = env.snapshot(group, book)
    await last.wait()
    expect(last, "applied")
    failed = env.add(group, 0, BID, 100, 1)
    await failed.wait()
    expect(failed, "order_full")
    await settle(env, groups=[group, neighbour])
    await check_error(env, group, ORDER_FULL, count=2)
    env.finish()


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_leaf_pool_empty(dut):
    """Every leaf of the pool owned: a level operation that needs a new leaf
    fails with LEVEL_FULL in the group that sent it, and a leaf freed by a
    DELETE serves an ADD in the next slot."""
    env = await open_env(dut, seed=105)
    pool = 1 << env.leaf_bits
    for group in range(4):
        await live_group(env, group)

    # One level on every side of group 0, and on the next sides of group 1,
    # until the pool is empty. Side 0 of group 0 gets a full leaf.
    owners = [(index // beats.ENTRIES, index % beats.ENTRIES) for index in range(pool)]
    messages = []
    for group, entry in owners:
        instr, side = beats.split_entry(entry)
        price = 100 if side == BID else 110
        messages.append(env.add(group, instr, side, price, 5 + entry))
    messages += [env.add(0, 0, BID, 100 - 2 * level, 1) for level in range(1, LEAF_LEVELS)]
    await all_applied(messages)
    assert env.model.free_leaves() == 0
    await env.quiesce()
    free = await env.read_reg(beats.FREE_LEAVES)
    assert free == 0, f"FREE_LEAVES reads {free} with all {pool} leaves owned"

    # Levels that need no leaf still go in
    inside = [env.add(0, 1, BID, 98, 4), env.add(1, 0, ASK, 110, 4)]
    await all_applied(inside)

    # A new side of group 2 fails
    failed2 = env.add(2, 0, BID, 100, 1)
    await failed2.wait()
    expect(failed2, "level_full")

    # Group 1 frees a leaf, and group 3 takes it in the next slot
    last_group, last_entry = owners[-1]
    instr, side = beats.split_entry(last_entry)
    order_id = next(oid for oid, order in env.orders[last_group].items() if order[:2] == [instr, side])
    removal = env.delete(last_group, order_id)
    addition = env.add(3, 4, ASK, 120, 9)
    await all_applied([removal, addition])
    assert addition.edges[0] == removal.tail_edge + 1

    # The pool is empty again, and a split of a full leaf fails as well
    failed3 = env.add(3, 5, ASK, 120, 9)
    split = env.add(0, 0, BID, 91, 1)
    await failed3.wait()
    await split.wait()
    expect(failed3, "level_full")
    expect(split, "level_full")

    await settle(env, groups=range(4), sides=sides_of(range(4), range(12)))
    for group in (0, 2, 3):
        await check_error(env, group, LEVEL_FULL)
    await check_state(env, 1, LIVE)
    env.finish()


@cocotb.test(timeout_time=cycles(120000), timeout_unit="ns")
async def test_side_sixteen_leaves(dut):
    """Book sides built best first to 16 full leaves, then a worse level, a
    level inside a full leaf and a level better than all, each failing with
    LEVEL_FULL."""
    env = await open_env(dut, seed=106)
    assert (1 << env.leaf_bits) >= 3 * SIDE_LEAVES
    levels = SIDE_LEAVES * LEAF_LEVELS
    cases = [
        # group, instr, side, prices best first, failing price
        (0, 0, BID, [10000 - 2 * k for k in range(levels)], 10000 - 2 * levels),
        (1, 4, ASK, [2000 + 2 * k for k in range(levels)], 2101),
        (2, 9, BID, [5000 - 2 * k for k in range(levels)], 5002),
    ]
    for group, _, _, _, _ in cases:
        await live_group(env, group)
    messages = []
    for group, instr, side, prices, _ in cases:
        messages += [env.add(group, instr, side, price, 1 + index % 50) for index, price in enumerate(prices)]
    await all_applied(messages)
    for group, instr, side, _, _ in cases:
        leaves = env.model.leaves(group, beats.entry_of(instr, side))
        assert len(leaves) == SIDE_LEAVES and all(len(leaf) == LEAF_LEVELS for leaf in leaves)

    # An existing level still takes quantity
    grown = [env.add(group, instr, side, prices[100], 3) for group, instr, side, prices, _ in cases]
    await all_applied(grown)

    failed = [env.add(group, instr, side, price, 7) for group, instr, side, _, price in cases]
    for message in failed:
        await message.wait()
        expect(message, "level_full")
    await settle(env, groups=[0, 1, 2], sides=[(0, beats.entry_of(0, BID))])
    for group, _, _, _, _ in cases:
        await check_error(env, group, LEVEL_FULL)
        count = await env.read_reg(beats.group_reg(group, beats.G_LEAF_COUNT))
        assert count == SIDE_LEAVES, f"group {group}: LEAF_COUNT reads {count}"
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_leaf_ceiling(dut):
    """A group at its LEAF_CEILING: a new side and a split fail with
    LEVEL_FULL, a freed leaf counts at once, and a snapshot rebuilds the
    group within its ceiling."""
    env = await open_env(dut, seed=107)
    for group in range(3):
        await live_group(env, group)
    await env.quiesce()
    ceilings = {0: 3, 1: 1, 2: 2}
    for group, ceiling in ceilings.items():
        await env.write_reg(beats.group_reg(group, beats.G_LEAF_CEILING), ceiling)

    # Group 0 on three sides, then a fourth
    sides0 = [env.add(0, instr, BID, 50, 5) for instr in range(3)]
    await all_applied(sides0)
    failed0 = env.add(0, 3, BID, 50, 5)
    await failed0.wait()
    expect(failed0, "level_full")

    # Group 1 fills its one leaf, then splits it
    side1 = [env.add(1, 7, ASK, 600 + level, 2) for level in range(LEAF_LEVELS)]
    await all_applied(side1)
    failed1 = env.add(1, 7, ASK, 599, 2)
    await failed1.wait()
    expect(failed1, "level_full")

    # Group 2 frees a leaf and takes one on another side in the next slot
    first = env.add(2, 0, ASK, 10, 1)
    second = env.add(2, 1, ASK, 10, 1)
    await all_applied([first, second])
    removal = env.delete(2, first.head.order_id)
    addition = env.add(2, 2, ASK, 11, 1)
    await all_applied([removal, addition])
    assert addition.edges[0] == removal.tail_edge + 1
    failed2 = env.add(2, 3, ASK, 12, 1)
    await failed2.wait()
    expect(failed2, "level_full")

    await env.quiesce()
    for group in ceilings:
        await check_error(env, group, LEVEL_FULL)

    # The snapshot start frees the group's leaves, so it rebuilds to its ceiling
    book = {beats.entry_of(instr, ASK): [(70 + instr, 1)] for instr in range(3)}
    last = env.snapshot_book(0, book)
    await last.wait()
    expect(last, "applied")
    await settle(env, groups=[0, 1, 2], sides=sides_of((0, 1, 2), range(16)))
    await check_state(env, 0, LIVE)
    env.finish()


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_fill_groups_numbered_alike(dut):
    """Every one of the 16 groups numbers its 1,024 orders from 1. The
    group bits of the hash keep the groups apart, so the 16,384 orders need
    no stash and no ADD fails. Then replacements of the same IDs and a
    DELETE of every order of two groups."""
    env = await open_env(dut, seed=108)
    assert env.groups == 16 and env.bucket_bits == 12, \
        f"the case needs 16 groups at BUCKET_BITS 12, not {env.groups} at {env.bucket_bits}"
    rng = random.Random(108)
    per_group = CAPACITY // env.groups
    for group in range(env.groups):
        await live_group(env, group)

    started = time.time()
    first_edge = env.edge
    messages = []
    for order_id in range(1, per_group + 1):
        for group in range(env.groups):
            side = rng.randrange(2)
            price = (1000 - rng.randrange(8)) if side == BID else (1010 + rng.randrange(8))
            messages.append(env.add(group, 0, side, price, rng.randrange(1, 500), order_id=order_id))
    await all_applied(messages)
    env.log.info("%d ADDs accepted in %d cycles, %.0f s of wall time", len(messages), env.edge - first_edge,
                 time.time() - started)
    assert env.model.stash_count() == 0, f"the model puts {env.model.stash_count()} records in the stash"
    assert all(env.model.order_count(group) == per_group for group in range(env.groups))

    # The same IDs leave and come back, the ADD in the slot after the DELETE
    replacements = []
    for _ in range(512):
        group, order_id = rng.randrange(env.groups), rng.randrange(1, per_group + 1)
        order = env.model.order(group, order_id)
        if order is None:
            continue
        replacements.append(env.delete(group, order_id, instr=order.instr, side=order.side))
        replacements.append(env.add(group, order.instr, order.side, order.price, rng.randrange(1, 500),
                                    order_id=order_id))
    await all_applied(replacements)
    await settle(env, depth=True, sides=sides_of((0, 1, 14, 15), range(2)))

    removals = []
    for group in (0, 9):
        for order_id in range(1, per_group + 1):
            order = env.model.order(group, order_id)
            removals.append(env.delete(group, order_id, instr=order.instr, side=order.side))
    await all_applied(removals)
    assert env.model.order_count(0) == 0 and env.model.order_count(9) == 0
    await settle(env, depth=True, sides=sides_of((0, 9, 10), range(2)))
    env.finish()
