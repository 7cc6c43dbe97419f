# Stamp order per entry across sequence jumps of 2^31 or more

import cocotb

from tb import beats
from tb.helpers import finish, full_book, new_rng, setup

BID = beats.BID
ASK = beats.ASK
SPREAD_01 = beats.spread_instr(0, 1)


async def settle(env, cycles=80):
    await env.drain()
    await env.wait_quiet(cycles)


def serial_before(a, b):
    """a looks older than b in 32-bit serial arithmetic."""
    return ((a - b) & beats.MASK32) >> 31 == 1


def expected_quotes(model, group, entry, stamps):
    """What conflation sends for one entry when every event is sent before
    the next: the model's value at each stamp where it changes."""
    sent = None
    wanted = []
    for stamp in stamps:
        value = model.implied_at(group, stamp)[entry]
        if value != sent:
            wanted.append((stamp, value))
            sent = value
    return wanted


def observed_quotes(env, group, entry, after=0):
    return [(q.stamp, None if q.delete else (q.price, q.qty, q.gen, q.legs))
            for q in env.quotes_of(group) if q.entry == entry and q.cycle > after]


@cocotb.test()
async def test_serial_jump(dut):
    env, model, board = await setup(dut, seed=91)
    group = 1
    entry = beats.entry_of(1, BID)

    # Outright 1's implied bid through outright 0 and spread 0-1 is the only
    # implied of this book. It needs two quotes, so the snapshot that brings
    # it back ends one sequence after its start.
    steps = [
        ("LIVE", dict(instr=0, side=BID, price=100000, qty=5, seq=0x10, snapshot=True, start=True, end=True)),
        ("implied present", dict(instr=SPREAD_01, side=ASK, price=40, qty=5, seq=0x11)),
        ("removed", dict(instr=SPREAD_01, side=ASK, price=40, qty=0, seq=0x12)),
        ("absent in the book", dict(instr=0, side=BID, price=100000, qty=5, seq=0x70000000, snapshot=True,
                                    start=True, end=True)),
        ("snapshot start", dict(instr=0, side=BID, price=100000, qty=5, seq=0xE0000000, snapshot=True, start=True)),
        ("back", dict(instr=SPREAD_01, side=ASK, price=40, qty=5, seq=0xE0000001, snapshot=True, end=True)),
    ]
    for name, update in steps:
        await env.send_update(group, **update)
        await settle(env)
        outcome = env.packets[-1].outcome
        assert outcome == "commit", f"{name}: update {update['seq']:#x} {outcome}"
        env.log.info("%s: %#x committed, %d quotes of group %d so far", name, update["seq"],
                     len(env.quotes_of(group)), group)

    # Each event is after the one before, yet the stamp of the implied's
    # return is not after that of its delete
    stamps = [update["seq"] for _, update in steps]
    assert all(not serial_before(b, a) and a != b for a, b in zip(stamps, stamps[1:]))
    wanted = expected_quotes(model, group, entry, stamps)
    assert [stamp for stamp, _ in wanted] == [0x11, 0x12, 0xE0000001], f"stimulus gives {wanted}"
    assert wanted[0][1] is not None and wanted[1][1] is None and wanted[2][1] == wanted[0][1]
    assert serial_before(wanted[2][0], wanted[1][0])

    observed = observed_quotes(env, group, entry)
    assert observed == wanted, f"entry {entry}: quotes {observed}, expected {wanted}"
    others = [q for q in env.quotes_of(group) if q.entry != entry]
    assert not others, f"quotes for other entries: {[(q.entry, q.stamp) for q in others]}"
    await finish(env, board)


@cocotb.test()
async def test_stamps_around_the_ring(dut):
    env, model, board = await setup(dut, seed=92)
    rng = new_rng(92)
    group = 2 % env.groups
    step = 0x60000000

    # Snapshots a little over a third of the ring apart, each holding a
    # random part of the book. An implied that is absent for two snapshots
    # and then back is next quoted with a stamp that looks older than its
    # delete in serial arithmetic.
    book = full_book(rng)
    first = 0x7FFFFF00
    quoted = {}
    looked_back = 0
    mark = 0
    for index in range(16):
        start = (first + index * step) & beats.MASK32
        for position, (instr, side, price, qty) in enumerate(book):
            book[position] = (instr, side, price + rng.choice([-1, 0, 0, 1]), qty)
        kept = [quote for quote in book if rng.random() < 0.6] or book[:2]
        for offset, (instr, side, price, qty) in enumerate(kept):
            await env.send_update(group, instr, side, price, qty, (start + offset) & beats.MASK32, snapshot=True,
                                  start=offset == 0, end=offset == len(kept) - 1)
        await settle(env)
        assert all(p.outcome == "commit" for p in env.packets[-len(kept):]), f"snapshot {index} not taken"
        for quote in env.quotes_of(group):
            if quote.cycle <= mark:
                continue
            previous = quoted.get(quote.entry)
            if previous is not None and serial_before(quote.stamp, previous):
                looked_back += 1
            quoted[quote.entry] = quote.stamp
        mark = env.cycle
    env.log.info("%d quotes of group %d, %d with a stamp serially before the entry's last", board.per_group[group],
                 group, looked_back)
    assert looked_back >= 5, f"only {looked_back} quotes went round the ring, the case needs more"
    await finish(env, board)


@cocotb.test()
async def test_farthest_gap(dut):
    env, model, board = await setup(dut, seed=93)
    rng = new_rng(93)
    group = 3 % env.groups

    # Entries quoted at a full book's snapshot and a few updates after it
    book = full_book(rng)
    first = 0x300
    for offset, (instr, side, price, qty) in enumerate(book):
        await env.send_update(group, instr, side, price, qty, first + offset, snapshot=True, start=offset == 0,
                              end=offset == len(book) - 1)
    last = first + len(book) - 1
    await settle(env)
    for index in range(3):
        instr, side, price, qty = book[index]
        last += 1
        await env.send_update(group, instr, side, price + 1, qty, last)
    await settle(env)
    stamps = {q.entry: q.stamp for q in env.quotes_of(group)}
    assert stamps and model.state(group) == beats.STATE_LIVE

    # The farthest gap is after the last event, but its deletes' stamp is
    # not after the stamps the entries were last quoted with
    gap = (last + 0x7FFFFFFF) & beats.MASK32
    mark = env.cycle
    await env.send_update(group, *book[5], gap)
    await settle(env)
    assert env.packets[-1].outcome == "gap", f"sequence {gap:#x} after {last:#x}: {env.packets[-1].outcome}"
    deletes = [q for q in env.quotes_of(group) if q.cycle > mark]
    assert deletes and all(q.delete and q.stamp == gap for q in deletes), "the gap sent no deletes"
    behind = [q.entry for q in deletes if serial_before(q.stamp, stamps[q.entry])]
    assert behind, "no delete went round the ring, the case needs one"
    env.log.info("%d deletes stamped %#x, %d of them serially before the entry's last stamp", len(deletes), gap,
                 len(behind))

    # The snapshot after the gap rebuilds the group
    for offset, (instr, side, price, qty) in enumerate(book):
        await env.send_update(group, instr, side, price, qty, (gap + 1 + offset) & beats.MASK32, snapshot=True,
                              start=offset == 0, end=offset == len(book) - 1)
    await settle(env)
    assert model.state(group) == beats.STATE_LIVE
    await finish(env, board)
