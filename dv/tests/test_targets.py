# Performance targets, isolation and the reduced expiration count

import bisect

import cocotb

from tb import beats
from tb.helpers import Feed, finish, full_book, new_rng, serial_ge, setup, write_cfg

IDLE_TARGET = 32
SATURATED_TARGET = 160
SHARE_TOLERANCE = 2
WINDOW = 256
SLOT = 6

BID = beats.BID
ASK = beats.ASK


def single_path(entry, price):
    """A base quote and an update that together give exactly one implied,
    the one of the entry, through its generation-1 path."""
    instr, side = beats.split_entry(entry)
    if instr < beats.OUTRIGHTS:
        target = instr
        other = (target + 1) % beats.OUTRIGHTS
        low, high = min(target, other), max(target, other)
        spread = beats.spread_instr(low, high)
        # Bid of the target: bid(other) + conv(other -> target)
        if side == BID:
            base = (other, BID, price, 40)
            leg = (spread, ASK, price - 7, 30) if other < target else (spread, BID, 7, 30)
        else:
            base = (other, ASK, price, 40)
            leg = (spread, BID, price - 7, 30) if other < target else (spread, ASK, 7, 30)
        return base, leg
    front, back = beats.instr_legs(instr)
    if side == BID:
        return (front, BID, price, 40), (back, ASK, price - 9, 30)
    return (front, ASK, price, 40), (back, BID, price - 9, 30)


@cocotb.test()
async def test_idle_latency(dut):
    env, model, board = await setup(dut, seed=31)
    feed = Feed(env, first=1)
    group = 3
    latencies = {}
    wrong_first = []
    for entry in range(beats.ENTRIES):
        base, leg = single_path(entry, 100000 + entry)

        # The base leg alone, as a complete snapshot: no implied at all
        await feed.update(group, *base, snapshot=True, start=True, end=True)
        await env.drain()
        await env.wait_quiet(60)
        expected = model.current(group)
        present = [index for index, value in enumerate(expected) if value is not None]
        assert not present, f"entry {entry}: base leg alone gives implieds {present}"

        # The second leg, tail right behind the head
        mark = len(env.quotes)
        await feed.update(group, *leg)
        await env.drain()
        await env.wait_quiet(60)
        expected = model.current(group)
        present = [index for index, value in enumerate(expected) if value is not None]
        assert present == [entry], f"entry {entry}: stimulus gives implieds {present}"
        head = env.packets[-1].head_cycle
        produced = [q for q in env.quotes[mark:] if q.group == group]
        assert produced, f"entry {entry}: no quote"
        if produced[0].entry != entry:
            wrong_first.append(entry)
        latencies[entry] = produced[0].cycle - head

    values = sorted(set(latencies.values()))
    by_latency = {value: [e for e, lat in latencies.items() if lat == value] for value in values}
    env.log.info("idle latency by entry: %s", by_latency)
    worst = max(latencies.values())
    print(f"FIGURE: idle latency {min(latencies.values())} to {worst} cycles over the 42 entries "
          f"(target {IDLE_TARGET}), distinct values {values}")
    assert not wrong_first, f"first quote was not the changed entry for {wrong_first}"
    assert worst <= IDLE_TARGET, f"idle latency {worst} cycles above the target of {IDLE_TARGET}"
    await finish(env, board)


async def make_groups_live(env, feed, rng, groups, books=None):
    for group in groups:
        await feed.snapshot(group, books[group] if books else full_book(rng))
    await env.drain()
    await env.wait_quiet(200)


def drift(rng, book_entry):
    instr, side, price, qty = book_entry
    return instr, side, price + rng.randint(-3, 3), max(1, qty + rng.randint(-50, 50))


def visible_commits(env, model, mark):
    """Commits after the mark that changed at least one implied of their
    group, according to the model. Only these must show up in a quote."""
    previous = {}
    visible = []
    for index, packet in enumerate(env.packets):
        if packet.outcome != "commit":
            continue
        before = previous.get(packet.group)
        previous[packet.group] = packet.seq
        if index < mark or before is None:
            continue
        if model.implied_at(packet.group, packet.seq) != model.implied_at(packet.group, before):
            visible.append(packet)
    return visible


def reflecting_latencies(env, packets):
    """Cycles from each head to the first quote of its group that reflects
    it, and the heads no quote reflects."""
    by_group = {}
    for quote in env.quotes:
        by_group.setdefault(quote.group, []).append(quote)
    cycles = {group: [q.cycle for q in quotes] for group, quotes in by_group.items()}
    latencies = []
    unreflected = []
    for packet in packets:
        quotes = by_group.get(packet.group, [])
        start = bisect.bisect_right(cycles.get(packet.group, []), packet.head_cycle)
        for quote in quotes[start:]:
            if serial_ge(quote.stamp, packet.seq):
                latencies.append((quote.cycle - packet.head_cycle, packet))
                break
        else:
            unreflected.append(packet)
    return latencies, unreflected


@cocotb.test()
async def test_saturated_latency(dut):
    env, model, board = await setup(dut, seed=32)
    rng = new_rng(32)
    feed = Feed(env, first=100)
    groups = list(range(16))
    books = {group: full_book(rng) for group in groups}
    await make_groups_live(env, feed, rng, groups, books)

    # Full-rate updates in random group order
    start = env.cycle
    mark = len(env.packets)
    for _ in range(3000):
        group = rng.choice(groups)
        index = rng.randrange(len(books[group]))
        books[group][index] = drift(rng, books[group][index])
        await feed.update(group, *books[group][index])
    await env.drain()
    busy = env.cycle - start
    await env.wait_quiet(300)

    committed = [p for p in env.packets[mark:] if p.outcome == "commit"]
    assert len(committed) == 3000
    visible = visible_commits(env, model, mark)
    latencies, unreflected = reflecting_latencies(env, visible)
    worst, worst_packet = max(latencies, key=lambda item: item[0])
    average = sum(lat for lat, _ in latencies) / len(latencies)
    print(f"FIGURE: saturated latency max {worst} cycles, mean {average:.1f}, over {len(latencies)} heads "
          f"that changed an implied, in {busy} cycles at full input rate (target {SATURATED_TARGET})")
    env.log.info("slowest head: group %d seq %d at cycle %d; %d visible heads never reflected",
                 worst_packet.group, worst_packet.seq, worst_packet.head_cycle, len(unreflected))
    assert not unreflected, f"{len(unreflected)} commits that changed an implied never reached a quote"
    await finish(env, board)
    assert worst <= SATURATED_TARGET, f"saturated latency {worst} cycles above {SATURATED_TARGET}"


SHARE_MIXES = [
    [8] + [1] * 15,
    [7, 1, 7, 3, 7, 3, 1, 5, 7, 7, 1, 1, 1, 1, 1, 1],
    [1] * 15 + [2],
    [8, 2] + [1] * 14,
]


async def share_run(env, model, board, feed, weights, slots=640):
    """All groups requesting at every grant. Returns the grants as slots."""
    await env.reset(4)
    groups = range(len(weights))
    for group, weight in enumerate(weights):
        await write_cfg(env, model, board, group, weight=weight)
    for group in groups:
        await feed.update(group, group % 6, BID, 100000 - group, 10, snapshot=True, start=True, end=True)
    await env.drain()
    await env.wait_quiet(200)
    for group in groups:
        board.close_window(group)

    # Re-arm a group right after the snapshot of each of its grants, so it
    # has an event pending before it can be granted again.
    due = []

    def rearm(cycle, group):
        due.append((cycle + SLOT + 1, group))

    env.on_launch(rearm)
    first = len(env.launches)
    for group in groups:
        await feed.update(group, group % 6, BID, 100000 - group + 1, 11)
    price = 0
    while len(env.launches) - first < slots:
        ready = sorted(item for item in due if item[0] <= env.cycle + 2)
        if ready and not env.queued():
            due.remove(ready[0])
            group = ready[0][1]
            price += 1
            await feed.update(group, group % 6, BID, 100000 + price % 50, 10 + price % 7)
        else:
            await env.edge()
    env.off_launch(rearm)
    grants = env.launches[first:]
    await env.drain()
    await env.wait_quiet(100)
    return grants


def share_errors(grants, weights, skip=32):
    """Check every 256-slot window after the first rounds."""
    origin = grants[0][0]
    slots = {}
    problems = []
    for cycle, group in grants:
        offset = cycle - origin
        if offset % SLOT:
            problems.append(f"grant at cycle {cycle} off the slot grid")
        slots[offset // SLOT] = group
    last = max(slots)
    missing = [slot for slot in range(last + 1) if slot not in slots]
    if missing:
        problems.append(f"{len(missing)} slots without a grant, first {missing[:5]}")
    total = sum(weights)
    shares = [WINDOW * weight / total for weight in weights]
    series = [slots.get(slot) for slot in range(skip, last + 1)]
    worst = 0.0
    windows = 0
    for begin in range(0, len(series) - WINDOW + 1):
        window = series[begin:begin + WINDOW]
        windows += 1
        for group, share in enumerate(shares):
            error = abs(window.count(group) - share)
            worst = max(worst, error)
            if error > SHARE_TOLERANCE and len(problems) < 10:
                problems.append(f"window at slot {begin + skip}: group {group} granted "
                                f"{window.count(group)}, share {share:.1f}")
    return problems, worst, windows


@cocotb.test()
async def test_weighted_share(dut):
    env, model, board = await setup(dut, seed=33)
    feed = Feed(env, first=1)
    failures = []
    for weights in SHARE_MIXES:
        grants = await share_run(env, model, board, feed, weights)
        problems, worst, windows = share_errors(grants, weights)
        print(f"FIGURE: weighted share, weights {weights}: worst deviation {worst:.2f} slots "
              f"over {windows} windows of {WINDOW} slots (target {SHARE_TOLERANCE})")
        for text in problems:
            env.log.error("weights %s: %s", weights, text)
        if problems:
            failures.append(f"weights {weights}: {problems[0]}")
        board.check_final()
    env.check()
    assert not failures, "; ".join(failures)


DISTURBED = 5


async def disturb(env, model, board, rng, feed, stop):
    """Gap storm, bad tails, broken framing and configuration rewrites on one
    group, until told to stop."""
    group = DISTURBED
    book = full_book(rng)
    round_index = 0
    while not stop():
        round_index += 1
        kind = round_index % 6
        if kind == 0:
            await feed.snapshot(group, book)
        elif kind == 1:
            for _ in range(6):
                feed.skip(group, rng.randint(1, 4))
                await feed.update(group, *drift(rng, rng.choice(book)))
        elif kind == 2:
            for _ in range(6):
                await env.send_update(group, *drift(rng, rng.choice(book)), feed.next[group], error=True,
                                      tail_delay=rng.randint(0, 20))
        elif kind == 3:
            other = rng.choice([g for g in range(16) if g != group])
            await env.send_beats([(beats.head(1, BID, 5, 5), 0, group)])
            await env.send_beats([(beats.tail(feed.next[group]), 1, group)])
            await env.send_update(group, 2, ASK, 5, 5, feed.next[group], tail_dest=other)
            await env.send_update(group, 25, ASK, 5, 5, feed.next[group])
        elif kind == 4:
            await feed.snapshot(group, book[:10], complete=False)
            await feed.update(group, *drift(rng, rng.choice(book)), tail_delay=30)
        else:
            count = rng.randint(2, 6)
            genlim = rng.randint(0, 2)
            await write_cfg(env, model, board, group, count=count, genlim=genlim,
                            bid_mask=rng.getrandbits(21), ask_mask=rng.getrandbits(21))
        await env.cycles(rng.randint(0, 20))


async def isolation_run(env, model, board, seed, disturbed):
    await env.reset(4)
    rng = new_rng(seed)
    feed = Feed(env, first=1)
    quiet_groups = [g for g in range(16) if g != DISTURBED]
    books = {group: full_book(rng) for group in quiet_groups}
    await make_groups_live(env, feed, rng, quiet_groups, books)
    mark_quotes = len(env.quotes)
    mark_packets = len(env.packets)

    done = []
    task = None
    if disturbed:
        task = cocotb.start_soon(disturb(env, model, board, new_rng(seed + 1), Feed(env, first=7000), lambda: done))

    # Paced updates on the other groups
    for _ in range(80):
        group = rng.choice(quiet_groups)
        index = rng.randrange(len(books[group]))
        books[group][index] = drift(rng, books[group][index])
        await feed.update(group, *books[group][index])
        await env.cycles(SATURATED_TARGET + 40)
    done.append(True)
    if task is not None:
        await task
    await env.drain()
    await env.wait_quiet(300)
    board.check_final()
    board.close_window(DISTURBED)

    sequences = {
        group: [(q.entry, q.delete, q.price, q.qty, q.gen, q.legs, q.stamp)
                for q in env.quotes[mark_quotes:] if q.group == group]
        for group in quiet_groups
    }
    visible = [p for p in visible_commits(env, model, mark_packets) if p.group != DISTURBED]
    latencies, _ = reflecting_latencies(env, visible)
    worst = max(lat for lat, _ in latencies)
    disturbed_packets = sum(1 for p in env.packets[mark_packets:] if p.group == DISTURBED)
    return sequences, worst, disturbed_packets


@cocotb.test()
async def test_isolation(dut):
    env, model, board = await setup(dut, seed=34)
    alone, worst_alone, _ = await isolation_run(env, model, board, 34, disturbed=False)
    shared, worst_shared, noise = await isolation_run(env, model, board, 34, disturbed=True)
    differ = [group for group in alone if alone[group] != shared[group]]
    total = sum(len(quotes) for quotes in alone.values())
    print(f"FIGURE: isolation, {total} quotes on 15 groups, {len(differ)} groups differ with "
          f"{noise} disturbing packets on group {DISTURBED}; service {worst_alone} cycles alone, "
          f"{worst_shared} disturbed (bound {SATURATED_TARGET})")
    for group in differ:
        first = next(i for i, (a, b) in enumerate(zip(alone[group] + [None], shared[group] + [None])) if a != b)
        env.log.error("group %d: first difference at quote %d", group, first)
    env.check()
    assert total > 0, "the paced groups produced no quotes"
    assert not differ, f"quote sequences of groups {differ} changed by another group's traffic"
    assert worst_shared <= SATURATED_TARGET, f"service time {worst_shared} above {SATURATED_TARGET}"


@cocotb.test()
async def test_count_reduced_with_unsent(dut):
    env, model, board = await setup(dut, seed=35)
    rng = new_rng(35)
    feed = Feed(env, first=1)
    group = 9

    # Implieds everywhere but on expiration 5, all sent
    book = full_book(rng)
    late = [quote for quote in book if 5 in beats.instr_legs(quote[0])]
    book = [quote for quote in book if 5 not in beats.instr_legs(quote[0])]
    await feed.snapshot(group, book)
    await env.drain()
    await env.wait_quiet(100)

    # New values held back behind a stalled quote port, and expiration 5's
    # implieds appear without ever being sent
    env.set_ready(0)
    for index in range(0, len(book), 3):
        book[index] = drift(rng, book[index])
        await feed.update(group, *book[index])
    for quote in late:
        await feed.update(group, *quote)
    await env.drain()
    await env.cycles(150)
    sent = {}
    for quote in env.quotes_of(group):
        sent[quote.entry] = quote.value()
    pending = board.pending(group)
    assert pending, "nothing left unsent for the count reduction"
    board.sample_count_change(group, 6, 3)

    # Count down to 3 while the port is still stalled, then release it
    await write_cfg(env, model, board, group, count=3)
    await env.cycles(150)
    mark = len(env.quotes)
    held = env.held_beat()
    env.set_ready(1)
    await env.drain()
    await env.wait_quiet(200)
    board.close_window(group)

    # A beat offered before the stall stays offered and goes out first
    released = [q for q in env.quotes[mark:] if q.group == group]
    if held is not None and held.group == group:
        assert released and released[0].entry == held.entry, "the held beat did not go out first"
        if not held.delete:
            sent[held.entry] = held.value()
        released = released[1:]

    env.log.info("held beat %s; released after it: %s", held,
                 [(q.entry, q.delete, q.stamp) for q in released])
    outside = [e for e in range(beats.ENTRIES) if max(beats.instr_legs(beats.split_entry(e)[0])) >= 3]
    problems = []
    for entry in outside:
        after = [q.value() for q in released if q.entry == entry]
        if sent.get(entry) is not None:
            if after != [None]:
                problems.append(f"entry {entry}: sent present, then {after}")
        elif after:
            problems.append(f"entry {entry}: never sent, then {after}")
    deleted = [q.entry for q in released if q.delete and q.entry in outside]
    unsent = [e for e in outside if sent.get(e) is None]
    print(f"FIGURE: count reduced from 6 to 3 with {len(pending)} entries unsent: "
          f"{len(deleted)} deletes outside the count, {len(unsent)} entries there never sent")
    assert not problems, "; ".join(problems[:5])
    await finish(env, board)
