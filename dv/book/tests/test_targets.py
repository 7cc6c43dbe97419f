# Throughput, same-book-side rate and latency, measured against the targets

import random
from collections import Counter

import cocotb

from book import beats
from book.beats import BID
from book.env import cycles, open_env
from book.traffic import bucket_family

MESSAGE_CYCLES = 2
OPERATION_CYCLES = 4
LATENCY_LIMIT = 24

# Messages left out at each end of a stream before the rate is taken
EDGE_MESSAGES = 32

# Resolution of a fitted slope over about a thousand operations, in cycles
# per operation
SLOPE_RESOLUTION = 0.01


def mid_price(group, entry):
    instr, side = beats.split_entry(entry)
    mid = 50000 + 1000 * group + 40 * instr
    return mid, (-1 if side == BID else 1)


def level_price(group, entry, depth):
    mid, sign = mid_price(group, entry)
    return mid + sign * (1 + depth)


class Orders:
    """The orders the test has sent, to choose valid messages."""

    def __init__(self, env):
        self.env = env
        self.live = {}

    def add(self, group, entry, price, qty, order_id, **options):
        self.live[(group, order_id)] = [entry, price, qty]
        instr, side = beats.split_entry(entry)
        return self.env.add(group, instr, side, price, qty, order_id=order_id, **options)

    def delete(self, group, order_id, **options):
        entry, _, _ = self.live.pop((group, order_id))
        instr, side = beats.split_entry(entry)
        return self.env.delete(group, order_id, instr=instr, side=side, **options)

    def execute(self, group, order_id, qty, **options):
        order = self.live[(group, order_id)]
        instr, side = beats.split_entry(order[0])
        if qty >= order[2]:
            del self.live[(group, order_id)]
        else:
            order[2] -= qty
        return self.env.execute(group, order_id, qty, instr=instr, side=side, **options)

    def modify(self, group, order_id, price, qty, **options):
        order = self.live[(group, order_id)]
        operations = 2 if price != order[1] else int(qty != order[2])
        order[1], order[2] = price, qty
        instr, side = beats.split_entry(order[0])
        message = self.env.modify(group, order_id, price, qty, instr=instr, side=side, **options)
        message.operations = operations
        return message

    def on_side(self, group, entry):
        return [order_id for (g, order_id), order in self.live.items() if g == group and order[0] == entry]

    def best(self, group, entry):
        """(price, total quantity, IDs) of the best level of a book side."""
        side = entry & 1
        prices = [self.live[(group, order_id)][1] for order_id in self.on_side(group, entry)]
        if not prices:
            return None
        best = max(prices) if side == BID else min(prices)
        ids = [order_id for order_id in self.on_side(group, entry) if self.live[(group, order_id)][1] == best]
        return best, sum(self.live[(group, order_id)][2] for order_id in ids), ids


async def start_books(env, orders, rng, groups, entries, levels=3, first_id=1 << 32):
    """A snapshot per group with a few levels on each of the entries."""
    order_id = first_id
    for group in groups:
        snapshot = []
        for entry in entries:
            for depth in range(levels):
                order_id += 1
                price = level_price(group, entry, depth)
                qty = rng.randint(10, 400)
                orders.live[(group, order_id)] = [entry, price, qty]
                snapshot.append((order_id, entry >> 1, entry & 1, price, qty))
        env.snapshot(group, snapshot)
    await env.quiesce()
    for group in groups:
        assert env.model.state(group) == beats.LIVE, f"group {group} not LIVE after its snapshot"
    return order_id


def rate(messages, weights=None):
    """(units, cycles) between the tails of the window's first and last
    messages, leaving out EDGE_MESSAGES at each end."""
    first = EDGE_MESSAGES
    last = len(messages) - 1 - EDGE_MESSAGES
    assert last > first, "stream too short for its window"
    for message in messages:
        assert message.outcome == "applied", f"stream message not applied ({message.outcome}): {message}"
    units = sum(weights[index] if weights else 1 for index in range(first + 1, last + 1))
    return units, messages[last].tail_edge - messages[first].tail_edge


def sustained_cycles(messages, weights):
    """Cycles per unit as the least-squares slope of the tail edges of the
    window against the units sent before them. The ends of one window can
    catch the pipeline ahead of the level stage with more or fewer
    operations in it, and the slope is not moved by that."""
    window = range(EDGE_MESSAGES, len(messages) - EDGE_MESSAGES)
    points = []
    total = 0
    for index in window:
        points.append((total, messages[index].tail_edge))
        total += weights[index]
    count = len(points)
    mean_x = sum(x for x, _ in points) / count
    mean_y = sum(y for _, y in points) / count
    spread = sum((x - mean_x) ** 2 for x, _ in points)
    return sum((x - mean_x) * (y - mean_y) for x, y in points) / spread


def longest_spacing(messages):
    edges = [message.tail_edge for message in messages[EDGE_MESSAGES:-EDGE_MESSAGES]]
    return max(b - a for a, b in zip(edges, edges[1:]))


def slow_messages(messages, weights, cycles_per_unit, shown=6):
    """Messages of the window whose tail came later after the one before
    than their own operations take."""
    slow = []
    for index in range(EDGE_MESSAGES + 1, len(messages) - EDGE_MESSAGES):
        spacing = messages[index].tail_edge - messages[index - 1].tail_edge
        if spacing > cycles_per_unit * max(weights[index - 1], 1):
            slow.append(f"{spacing} cycles before {messages[index]} (after {messages[index - 1]})")
    return slow[:shown], len(slow)


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_throughput_different_sides(dut):
    """ADD, DELETE, EXECUTE and quantity-only MODIFY back to back, each on
    another book side than the last 47, in runs of six whose IDs share
    buckets, must keep one message every two cycles."""
    rng = random.Random(7)
    env = await open_env(dut, seed=7)
    orders = Orders(env)
    groups = list(range(min(4, env.groups)))
    entries = rng.sample(range(beats.ENTRIES), min(beats.ENTRIES, max(12, 48 // len(groups))))
    sides = [(group, entry) for group in groups for entry in entries]
    await start_books(env, orders, rng, groups, entries, levels=2)

    # Families of six IDs sharing a bucket in both banks, in bank 0 or in bank 1
    kinds = ((0, 1), (0,), (1,))
    families = [bucket_family(rng, rng.getrandbits(64), kinds[index % 3], 6, env.bucket_bits)
                for index in range(len(sides) // 6)]

    stream = []
    counts = Counter()
    for _ in range(25):
        for index, family in enumerate(families):
            for member, order_id in enumerate(family):
                group, entry = sides[(6 * index + member) % len(sides)]
                order = orders.live.get((group, order_id))
                if order is None:
                    price = level_price(group, entry, rng.randrange(4))
                    stream.append(orders.add(group, entry, price, rng.randint(2, 300), order_id))
                    counts["ADD"] += 1
                    continue
                roll = rng.random()
                if roll < 0.3:
                    stream.append(orders.delete(group, order_id))
                    counts["DELETE"] += 1
                elif roll < 0.6 and order[2] > 1:
                    stream.append(orders.execute(group, order_id, rng.randint(1, order[2] - 1)))
                    counts["EXECUTE"] += 1
                elif roll < 0.7:
                    stream.append(orders.execute(group, order_id, order[2]))
                    counts["EXECUTE"] += 1
                else:
                    qty = rng.randint(1, 350)
                    if qty == order[2]:
                        qty += 1
                    stream.append(orders.modify(group, order_id, order[1], qty))
                    counts["MODIFY"] += 1
    await stream[-1].wait()

    messages, span = rate(stream)
    measured = messages / span
    env.log.info("throughput: %d messages in %d cycles, %.3f messages per cycle (target %.3f), longest tail "
                 "spacing %d cycles, mix %s", messages, span, measured, 1 / MESSAGE_CYCLES,
                 longest_spacing(stream), dict(counts))
    await env.quiesce()
    await env.check_all(depth=True, sides=sides[:4])
    assert span <= MESSAGE_CYCLES * messages, (
        f"throughput {measured:.3f} messages per cycle, the target is one every {MESSAGE_CYCLES} cycles")
    env.finish()


async def one_side_stream(env, orders, rng, group, entry, count, reprice, first_id):
    """count messages on one book side over 12 prices, so that it never
    needs a second leaf. reprice is the share of price-changing MODIFY."""
    stream = []
    weights = []
    order_id = first_id
    for _ in range(count):
        ids = orders.on_side(group, entry)
        roll = rng.random()
        if roll < reprice and ids:
            target = rng.choice(ids)
            price = orders.live[(group, target)][1]
            while price == orders.live[(group, target)][1]:
                price = level_price(group, entry, rng.randrange(12))
            message = orders.modify(group, target, price, orders.live[(group, target)][2])
        elif not ids or (len(ids) < 30 and rng.random() < 0.45):
            order_id += 1
            message = orders.add(group, entry, level_price(group, entry, rng.randrange(12)), rng.randint(1, 300),
                                 order_id)
        else:
            target = rng.choice(ids)
            qty = orders.live[(group, target)][2]
            kind = rng.random()
            if kind < 0.4 or len(ids) > 40:
                message = orders.delete(group, target)
            elif kind < 0.7:
                message = orders.execute(group, target, rng.randint(1, qty))
            else:
                message = orders.modify(group, target, orders.live[(group, target)][1], qty + rng.randint(1, 40))
        stream.append(message)
        weights.append(getattr(message, "operations", 1))
    await stream[-1].wait()
    return stream, weights, order_id


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_same_book_side(dut):
    """Every message on one book side, saturating the feed: at least one
    level operation every four cycles, a price-changing MODIFY counting as
    two, with no price changes, with some and with MODIFY only."""
    rng = random.Random(11)
    env = await open_env(dut, seed=11)
    orders = Orders(env)
    group = env.groups - 1
    entries = [4, 33, 17]
    order_id = await start_books(env, orders, rng, [group], entries, levels=8)

    failures = []
    for entry, reprice, name in ((4, 0.0, "no price change"), (33, 0.3, "30% price-changing MODIFY"),
                                 (17, 1.0, "price-changing MODIFY only")):
        stream, weights, order_id = await one_side_stream(env, orders, rng, group, entry, 1200, reprice,
                                                          order_id)
        operations, span = rate(stream, weights)
        slope = sustained_cycles(stream, weights)
        env.log.info("same book side, %s: %d level operations in %d cycles between the window's ends, "
                     "sustained %.4f cycles per operation, %.4f per cycle (target %.3f), longest tail spacing "
                     "%d cycles", name, operations, span, slope, 1 / slope, 1 / OPERATION_CYCLES,
                     longest_spacing(stream))
        if slope > OPERATION_CYCLES + SLOPE_RESOLUTION:
            failures.append(f"{name}: sustained {1 / slope:.4f} level operations per cycle")
            shown, count = slow_messages(stream, weights, OPERATION_CYCLES)
            env.log.info("%d messages later than their operations allow, first ones:\n  %s", count,
                         "\n  ".join(shown))
        await env.quiesce()

    await env.check_all(depth=True, sides=[(group, entry) for entry in entries])
    assert not failures, ("below one level operation every four cycles on one book side: "
                          + "; ".join(failures))
    env.finish()


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_latency(dut):
    """One-operation messages to an idle builder with m_axis_tob ready: the
    head of the update each causes comes at most 24 cycles after its tail."""
    rng = random.Random(13)
    env = await open_env(dut, seed=13)
    orders = Orders(env)
    groups = list(range(min(4, env.groups)))
    entries = list(range(beats.ENTRIES))
    order_id = await start_books(env, orders, rng, groups, entries, levels=3)

    heads = []
    updates = []

    def on_edge(edge):
        sample = env.sample
        if sample["tob_valid"] and sample["tob_ready"] and not sample["tob_last"]:
            heads.append(edge)

    env.on_edge(on_edge)
    env.on_update(lambda update, kind: updates.append(update))

    latencies = Counter()
    by_kind = {}
    kinds = ("ADD better", "ADD at best", "DELETE at best", "EXECUTE part", "EXECUTE whole", "MODIFY quantity")
    for trial in range(252):
        group = groups[trial % len(groups)]
        entry = entries[(trial * 5) % len(entries)]
        kind = kinds[trial % len(kinds)]
        best = orders.best(group, entry)
        if best is None:
            kind = "ADD better"
        options = {"tail_idle": rng.choice((0, 0, 0, 1, 3))}

        # Idle builder, nothing in flight or waiting to be sent
        await env.wait_for(lambda: env.pending_beats() == 0, 1000, "feed idle")
        await env.wait_cycles(40)
        assert env.sample["tob_valid"] == 0, "m_axis_tob busy before a latency trial"
        seen = len(updates)

        if kind == "ADD better":
            order_id += 1
            price = best[0] + (1 if entry & 1 == BID else -1) if best else level_price(group, entry, 0)
            message = orders.add(group, entry, price, rng.randint(1, 300), order_id, **options)
        elif kind == "ADD at best":
            order_id += 1
            message = orders.add(group, entry, best[0], rng.randint(1, 300), order_id, **options)
        elif kind == "DELETE at best":
            message = orders.delete(group, rng.choice(best[2]), **options)
        elif kind.startswith("EXECUTE"):
            target = rng.choice(best[2])
            qty = orders.live[(group, target)][2]
            if kind == "EXECUTE part" and qty > 1:
                qty = rng.randint(1, qty - 1)
            message = orders.execute(group, target, qty, **options)
        else:
            target = rng.choice(best[2])
            order = orders.live[(group, target)]
            message = orders.modify(group, target, order[1], order[2] + rng.randint(1, 90), **options)
        await message.wait()
        tail = message.tail_edge
        assert message.outcome == "applied", f"trial {trial} message not applied: {message}"

        await env.wait_for(lambda: any(u.group == group and u.entry == entry for u in updates[seen:]), 300,
                           f"update for group {group} entry {entry} after {kind}")
        update = next(u for u in updates[seen:] if u.group == group and u.entry == entry)
        head = max(edge for edge in heads if edge <= update.edge)
        latency = head - tail
        latencies[latency] += 1
        by_kind[kind] = max(by_kind.get(kind, 0), latency)

    worst = max(latencies)
    env.log.info("latency, tail handshake to update head, %d messages: worst %d cycles (limit %d), "
                 "distribution %s, worst by kind %s", sum(latencies.values()), worst, LATENCY_LIMIT,
                 dict(sorted(latencies.items())), by_kind)
    await env.quiesce()
    await env.check_all(depth=False)
    assert worst <= LATENCY_LIMIT, f"latency {worst} cycles, the limit is {LATENCY_LIMIT}"
    env.finish()


LEAF_LEVELS = 16


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_throughput_full_leaves(dut):
    """Twelve book sides built best first to 16 levels, each a full leaf,
    then ADDs at their existing prices and quantity-only MODIFYs back to
    back, round robin over the sides. None needs a new leaf, so one message
    every two cycles must hold."""
    rng = random.Random(17)
    env = await open_env(dut, seed=17)
    orders = Orders(env)
    groups = list(range(min(4, env.groups)))
    entries = [3, 10, 25]
    sides = [(group, entry) for entry in entries for group in groups]
    order_id = await start_books(env, orders, rng, groups, entries, levels=LEAF_LEVELS)
    for group, entry in sides:
        leaves = env.model.leaves(group, entry)
        assert len(leaves) == 1 and len(leaves[0]) == LEAF_LEVELS, \
            f"group {group} entry {entry}: leaves of {[len(leaf) for leaf in leaves]} levels"

    stream = []
    counts = Counter()
    for index in range(1200):
        group, entry = sides[index % len(sides)]
        if index // len(sides) % 2 == 0:
            order_id += 1
            price = level_price(group, entry, rng.randrange(LEAF_LEVELS))
            stream.append(orders.add(group, entry, price, rng.randint(1, 300), order_id))
            counts["ADD"] += 1
        else:
            target = rng.choice(orders.on_side(group, entry))
            price, qty = orders.live[(group, target)][1:]
            new_qty = rng.randint(1, 400)
            if new_qty == qty:
                new_qty += 1
            stream.append(orders.modify(group, target, price, new_qty))
            counts["MODIFY"] += 1
    await stream[-1].wait()

    messages, span = rate(stream)
    measured = messages / span
    env.log.info("full leaves: %d messages in %d cycles, %.3f messages per cycle (target %.3f), longest tail "
                 "spacing %d cycles, mix %s", messages, span, measured, 1 / MESSAGE_CYCLES,
                 longest_spacing(stream), dict(counts))
    for group, entry in sides:
        leaves = env.model.leaves(group, entry)
        assert len(leaves) == 1 and len(leaves[0]) == LEAF_LEVELS, "the stream changed the leaves"
    await env.quiesce()
    await env.check_all(depth=True, sides=sides[:3])
    if span > MESSAGE_CYCLES * messages:
        shown, count = slow_messages(stream, [1] * len(stream), MESSAGE_CYCLES)
        env.log.info("%d messages later than two cycles after the one before, first ones:\n  %s", count,
                     "\n  ".join(shown))
    assert span <= MESSAGE_CYCLES * messages, (
        f"throughput {measured:.3f} messages per cycle on full leaves, the target is one every "
        f"{MESSAGE_CYCLES} cycles")
    env.finish()
