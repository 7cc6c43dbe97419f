# Cases of the builder's design review, one test per finding

import random

import cocotb

from book import beats
from book.beats import ASK, BID, LEVEL_FULL, LIVE, ORDER_FULL, STALE, UNKNOWN_ID
from book.directed import (EngineView, check_error, check_state, expect, live_group, publish_one, settle,
                           updates_since)
from book.env import cycles, open_env

LEAF_LEVELS = 16
STALL_CYCLES = 300


async def build(env, group, orders):
    """A snapshot of (name, instr, side, price, qty) orders. Returns the IDs
    by name."""
    ids = {name: env.new_id() for name, *_ in orders}
    last = env.snapshot(group, [(ids[name], instr, side, price, qty) for name, instr, side, price, qty in orders])
    await last.wait()
    expect(last, "applied")
    return ids


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_b1_reprices(dut):
    """Reprices of the top order up, down and across the opposite best, one
    at a time with the publisher idle. Each must publish the top after the
    whole message once, or nothing when the top stays."""
    env = await open_env(dut, seed=401)
    view = EngineView(env)
    group, instr = 0, 3
    bid, ask = beats.entry_of(instr, BID), beats.entry_of(instr, ASK)
    ids = await build(env, group, [
        ("A", instr, BID, 100, 5), ("B", instr, BID, 99, 10), ("C", instr, BID, 97, 4),
        ("D", instr, ASK, 103, 7), ("E", instr, ASK, 104, 2), ("F", instr, ASK, 106, 1),
    ])
    await env.quiesce()

    steps = [
        # order, side's entry, new price, new quantity, the top after it
        ("A", bid, 101, 5, (101, 5)),
        ("A", bid, 98, 5, (99, 10)),
        ("B", bid, 105, 10, (105, 10)),
        ("B", bid, 99, 3, (99, 3)),
        ("A", bid, 99, 5, (99, 8)),
        ("C", bid, 96, 4, (99, 8)),
        ("B", bid, 99, 9, (99, 14)),
        ("B", bid, 99, 1, (99, 6)),
        ("B", bid, 100, 1, (100, 1)),
        ("D", ask, 102, 7, (102, 7)),
        ("D", ask, 105, 7, (104, 2)),
        ("E", ask, 95, 2, (95, 2)),
        ("F", ask, 104, 1, (95, 2)),
        ("E", ask, 104, 6, (104, 7)),
        ("A", bid, 106, 5, (106, 5)),
    ]
    for name, entry, price, qty, top in steps:
        before = tuple(env.model.top(group, entry))
        message = env.modify(group, ids[name], price, qty)
        await publish_one(env, view, message, entry, before)
        expect(message, "applied")
        assert tuple(env.model.top(group, entry)) == top, \
            f"{message}: the model's top is {env.model.top(group, entry)}, the case was built for {top}"

    await settle(env, groups=[group], sides=[(group, bid), (group, ask)])
    view.check_live(env, group)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_b1_reprice_add_fails(dut):
    """A reprice of the top order whose add needs a leaf past the group's
    LEAF_CEILING fails with LEVEL_FULL. Nothing of the half-done reprice is
    published, only the gap update, and the frozen book keeps the order at
    its old price."""
    env = await open_env(dut, seed=402)
    view = EngineView(env)
    cases = [
        # group, instr, side, levels best first, reprice of the top order to
        (1, 0, BID, [200 - 2 * k for k in range(LEAF_LEVELS)], 201),
        (2, 4, ASK, [300 + 2 * k for k in range(LEAF_LEVELS)], 311),
    ]
    for group, *_ in cases:
        await env.write_reg(beats.group_reg(group, beats.G_LEAF_CEILING), 1)
    tops = {}
    for group, instr, side, prices, _ in cases:
        ids = await build(env, group, [(k, instr, side, price, 5 if k == 0 else 10)
                                        for k, price in enumerate(prices)])
        tops[group] = ids[0]
    await env.quiesce()

    for group, instr, side, prices, price in cases:
        entry = beats.entry_of(instr, side)
        before = tuple(env.model.top(group, entry))
        message = env.modify(group, tops[group], price, 5)
        await message.wait()
        expect(message, "level_full")
        await env.quiesce()
        sent = updates_since(view, group, message.tail_edge)
        assert [kind for _, kind in sent] == ["gap"], \
            f"{message}: published " + ", ".join(f"{kind} {update}" for update, kind in sent)
        assert view.book[group][entry] == before
        await check_error(env, group, LEVEL_FULL)
        found, top_price, top_qty = await env.depth_read(group, entry, 0)
        assert (found, top_price, top_qty) == (True, prices[0], 5), \
            f"the frozen book's best is {top_price} x {top_qty}"

    await settle(env, groups=[group for group, *_ in cases],
                 sides=[(group, beats.entry_of(instr, side)) for group, instr, side, _, _ in cases])
    env.finish()


async def b2_case(env, view, rng, group, neighbour, kind, distance):
    """An operation of the group, distance - 1 more of its messages, then a
    snapshot start on the same book side and the rest of a new snapshot, all
    back to back."""
    split_entry = beats.entry_of(5, BID)
    book = {split_entry: [(500 - 2 * k, 3 + k) for k in range(LEAF_LEVELS)],
            beats.entry_of(1, ASK): [(520, 4), (522, 6)],
            beats.entry_of(rng.randrange(6, 21), rng.randrange(2)): [(rng.randrange(400, 600), 9)]}
    last = env.snapshot_book(group, book)
    await last.wait()
    await env.quiesce()

    orders = env.orders[group]
    if kind == "add":
        operation = env.add(group, 1, ASK, 521, 8)
    elif kind == "delete":
        order_id = next(oid for oid, order in orders.items() if order[:3] == [1, ASK, 520])
        operation = env.delete(group, order_id)
    else:
        operation = env.add(group, 5, BID, 491, 8)
    instr, side = operation.tail.instr, operation.tail.side
    fillers = [env.add(group, 2, BID, 450 + k, 1) for k in range(distance - 1)]
    start = env.add(group, instr, side, 510, 2, snapshot=True, start=True)
    body = [env.add(group, instr, side, 509 - k if side == BID else 511 + k, 1, snapshot=True) for k in range(3)]
    end = env.add(group, 3, ASK, 530, 5, snapshot=True, end=True)
    await end.wait()
    for message in [operation] + fillers + [start] + body + [end]:
        expect(message, "applied")
    env.log.info("%s, start %d slots behind: tails at %s", kind, distance,
                 [message.tail_edge for message in [operation] + fillers + [start]])

    # The neighbour takes leaves right after the clear
    grow = [env.add(neighbour, 10 + k, ASK, 700 + k, 1) for k in range(2)]
    grow += [env.add(neighbour, 9, BID, 650 - 2 * k, 1) for k in range(LEAF_LEVELS + 1)]
    await grow[-1].wait()
    await settle(env, groups=[group, neighbour],
                 sides=[(g, e) for g in (group, neighbour) for e in (2, 3, 4, 7, 10, 11, 18, 19, 20, 21)])
    view.check_live(env, group)
    view.check_live(env, neighbour)


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_b2_snapshot_behind_operations(dut):
    """Snapshot starts one and two slots behind an ADD, a DELETE and a split
    of the same group, on the same book side. The new book must be exactly
    the snapshot's, the leaves must be counted right, and a neighbour taking
    leaves at once must keep its own."""
    env = await open_env(dut, seed=403)
    view = EngineView(env)
    rng = random.Random(403)
    group, neighbour = 1, 2
    await live_group(env, neighbour)
    for kind in ("add", "delete", "split"):
        for distance in (1, 2):
            await b2_case(env, view, rng, group, neighbour, kind, distance)
    env.finish()


def last_snapshot(view, group):
    """Values of the last complete snapshot that the group published."""
    updates = view.updates[group]
    for index in range(len(updates) - 1, -1, -1):
        update, _ = updates[index]
        if update.snapshot and update.end:
            chunk = [u for u, _ in updates[index - beats.ENTRIES + 1:index + 1]]
            assert [u.entry for u in chunk] == list(range(beats.ENTRIES)) and chunk[0].start, \
                f"group {group}: the snapshot ending at {update} is not whole"
            return [u.value for u in chunk]
    raise AssertionError(f"group {group} published no complete snapshot")


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_b2_empty_sides(dut):
    """Snapshots that leave sides empty which held levels before, and one of
    a single MARK that empties the group. Those sides publish quantity 0."""
    env = await open_env(dut, seed=404)
    view = EngineView(env)
    group = 3
    full = {entry: [(100 + entry, 5 + entry), (99 + entry, 1)] for entry in range(0, 24, 2)}
    full[beats.entry_of(11, ASK)] = [(300 + 2 * k, 1) for k in range(40)]
    await live_group(env, group, full)
    await env.quiesce()
    assert sum(value != (0, 0) for value in last_snapshot(view, group)) == len(full)

    kept = {beats.entry_of(0, BID): [(90, 2)], beats.entry_of(30 // 2, ASK): [(95, 3)]}
    await live_group(env, group, kept)
    await env.quiesce()
    values = last_snapshot(view, group)
    expected = [tuple(env.model.top(group, entry)) for entry in range(beats.ENTRIES)]
    assert values == expected, f"snapshot {values}, the model's tops {expected}"
    assert sum(value != (0, 0) for value in values) == len(kept)

    await live_group(env, group)
    await env.quiesce()
    assert last_snapshot(view, group) == [(0, 0)] * beats.ENTRIES
    await settle(env, groups=[group], sides=[(group, entry) for entry in list(full) + list(kept)])
    view.check_live(env, group)
    env.finish()


async def b3_case(env, view, rng, group, kind, distance):
    """An order or level error, distance - 1 in-sequence messages of the
    group, then a snapshot start and end, all back to back. The late error
    report must not make the rebuilt group STALE."""
    await live_group(env, group, {beats.entry_of(k, BID): [(100 + k, 2)] for k in range(4)})
    await env.quiesce()
    ceiling = None
    if kind == "order_full":
        ceiling = (beats.G_ORDER_CEILING, beats.ORDER_CEILING_MAX)
        await env.write_reg(beats.group_reg(group, beats.G_ORDER_CEILING), env.model.order_count(group))
        error = env.add(group, 0, ASK, 120, 1)
    elif kind == "level_full":
        ceiling = (beats.G_LEAF_CEILING, 1 << env.leaf_bits)
        await env.write_reg(beats.group_reg(group, beats.G_LEAF_CEILING), env.model.leaf_count(group))
        error = env.add(group, 7, ASK, 120, 1)
    else:
        error = env.delete(group, rng.getrandbits(63) | 1 << 63, instr=2, side=BID)
    fillers = [env.add(group, 1, BID, 90 + k, 1) for k in range(distance - 1)]
    if distance == 1:
        snapshot = [env.add(group, k, ASK, 200 + k, 3, snapshot=True, start=k == 0, end=k == 3)
                    for k in range(4)]
    else:
        snapshot = [env.add(group, 8, ASK, 210, 3, snapshot=True, start=True, end=True)]
    await snapshot[-1].wait()
    expect(error, kind)
    for message in fillers:
        expect(message, "stale")
    for message in snapshot:
        expect(message, "applied")
    env.log.info("%s, snapshot start %d slots behind: tails at %s", kind, distance,
                 [message.tail_edge for message in [error] + fillers + snapshot])

    await env.quiesce()
    await check_state(env, group, LIVE)
    view.check_live(env, group)
    if ceiling is not None:
        await env.write_reg(beats.group_reg(group, ceiling[0]), ceiling[1])


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_b3_error_then_snapshot(dut):
    """ORDER_FULL, LEVEL_FULL and UNKNOWN_ID followed one and two slots
    later by a snapshot start and end. The group ends LIVE on the new book,
    and each report still counts."""
    env = await open_env(dut, seed=405)
    view = EngineView(env)
    rng = random.Random(405)
    group = 2
    counts = {ORDER_FULL: 0, LEVEL_FULL: 0, UNKNOWN_ID: 0}
    codes = {"order_full": ORDER_FULL, "level_full": LEVEL_FULL, "unknown_id": UNKNOWN_ID}
    for kind in ("order_full", "level_full", "unknown_id"):
        for distance in (1, 2):
            await b3_case(env, view, rng, group, kind, distance)
            counts[codes[kind]] += 1
    await settle(env, groups=[group])
    for code, count in counts.items():
        value = await env.read_reg(beats.counter_reg(group, code))
        assert value == count, f"{beats.CODE_NAMES[code]} reads {value}, expected {count}"
    sticky = await env.read_reg(beats.STICKY)
    assert all(sticky >> code & 1 for code in counts), f"STICKY reads {sticky:#x}"
    env.finish()


async def b3_during_snapshot(env, view, group, stall):
    """An UNKNOWN_ID sent when the third entry of the group's snapshot has
    left, with m_axis_tob stalled from then on or left ready. The snapshot
    must stop, the gap update follow, and nothing else of the group be sent."""
    await live_group(env, group, {beats.entry_of(k, k & 1): [(40 + k, 1 + k)] for k in range(0, 21, 3)})
    await env.quiesce()
    marks = {}

    def on_update(update, kind):
        if update.group == group and kind == "snapshot" and update.entry == 2 and "error" not in marks:
            if stall:
                env.stall_tob(STALL_CYCLES)
            marks["error"] = env.delete(group, 1 << 62, instr=0, side=BID)
            marks["edge"] = update.edge

    env.on_update(on_update)
    republish = await env.write_reg(beats.REPUBLISH, 1 << group)
    assert republish == beats.RESP_OKAY
    await env.wait_for(lambda: "error" in marks, 400, f"entry 2 of the snapshot of group {group}")
    error = marks["error"]
    await error.wait()
    expect(error, "unknown_id")
    if stall:
        await env.wait_edge(marks["edge"] + STALL_CYCLES)
    await env.quiesce()

    sent = updates_since(view, group, marks["edge"])
    kinds = [kind for _, kind in sent]
    entries = kinds.count("snapshot")
    env.log.info("%s: entry 2 at edge %d, error tail at edge %d, then %s", "stalled" if stall else "ready",
                 marks["edge"], error.tail_edge,
                 ", ".join(f"{kind} {update.entry} at {update.edge}" for update, kind in sent))
    assert kinds == ["snapshot"] * entries + ["gap"], \
        "after the error the group sent " + ", ".join(f"{kind} {update}" for update, kind in sent)
    assert not any(update.end for update, _ in sent), "the snapshot reached its end after the error"
    if stall:
        assert entries <= 2, f"{entries} snapshot entries sent after a stall that began before the error"
    assert view.state[group] == STALE
    await check_error(env, group, UNKNOWN_ID)


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_b3_error_during_snapshot(dut):
    """Errors while the publisher sends a republished snapshot, with
    m_axis_tob ready and with it stalled. The snapshot is abandoned and the
    gap update follows, and a new snapshot then brings the group back."""
    env = await open_env(dut, seed=406)
    view = EngineView(env)
    for group, stall in ((1, False), (3, True)):
        await b3_during_snapshot(env, view, group, stall)
        await live_group(env, group, {beats.entry_of(4, ASK): [(77, 7)]})
    await settle(env, groups=[1, 3])
    for group in (1, 3):
        await check_state(env, group, LIVE)
        view.check_live(env, group)
    env.finish()
