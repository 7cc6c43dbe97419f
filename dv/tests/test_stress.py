# Backpressure, reset under traffic and start from an unknown state

import cocotb

from tb import beats
from tb.helpers import Feed, check_status, finish, full_book, new_rng, setup

BID = beats.BID
ASK = beats.ASK


def spread_bid_entry(back):
    return beats.entry_of(beats.spread_instr(0, back), BID)


async def stalled_round(env, model, board, feed, group, steps, stall):
    """Hold m_axis for the given cycles while the steps are committed, then
    check what conflation lets out against the rule for each entry."""
    before = list(model.final(group))
    env.set_ready(0)
    for step in steps:
        await feed.update(group, *step)
        await env.drain()
        await env.cycles(60)
    await env.cycles(max(0, stall - 60 * len(steps)))
    held = env.held_beat()
    mark = len(env.quotes)
    env.set_ready(1)
    await env.drain()
    await env.wait_quiet(100)

    after = list(model.final(group))
    released = [q for q in env.quotes[mark:] if q.group == group]
    problems = []
    last_sent = list(before)
    if held is not None and held.group == group:
        if not released or released[0].entry != held.entry:
            problems.append("the held beat did not go out first")
        else:
            last_sent[held.entry] = held.value()
            released = released[1:]
    for entry in range(beats.ENTRIES):
        observed = [q.value() for q in released if q.entry == entry]
        expected = [] if after[entry] == last_sent[entry] else [after[entry]]
        if observed != expected:
            problems.append(f"entry {entry}: sent {observed}, rule gives {expected}")
    return problems, held


@cocotb.test()
async def test_long_stalls(dut):
    env, model, board = await setup(dut, seed=41)
    feed = Feed(env, first=1)
    group = 6

    # bid(0) against every other ask: five spread bids, one leg each
    book = [(0, BID, 100000, 50)] + [(k, ASK, 100000 - 40 * k, 20 + k) for k in range(1, 6)]
    await feed.snapshot(group, book)
    await env.drain()
    await env.wait_quiet(100)
    present = [e for e, value in enumerate(model.final(group)) if value is not None]
    assert present == sorted(spread_bid_entry(k) for k in range(1, 6)), present

    # Different, reverting, absent, equal and twice changed, then the held entry reverts
    rounds = [
        [
            (1, ASK, 99955, 21),
            (2, ASK, 99900, 22),
            (2, ASK, 99920, 22),
            (3, ASK, 99880, 0),
            (4, ASK, 99840, 24),
            (5, ASK, 99790, 25),
            (5, ASK, 99780, 26),
            (1, ASK, 99960, 21),
        ],
        [
            (3, ASK, 99880, 23),
            (1, ASK, 99950, 30),
            (1, ASK, 99950, 21),
            (4, ASK, 99840, 0),
            (4, ASK, 99840, 24),
            (2, ASK, 99910, 1),
        ],
    ]
    failures = []
    for index, steps in enumerate(rounds):
        problems, held = await stalled_round(env, model, board, feed, group, steps, stall=600)
        env.log.info("round %d: held beat %s", index, held)
        for text in problems:
            env.log.error("round %d: %s", index, text)
        failures += problems
    await finish(env, board)
    assert not failures, f"{len(failures)} conflation errors under stall, first: {failures[0]}"


@cocotb.test()
async def test_random_ready(dut):
    env, model, board = await setup(dut, seed=42)
    rng = new_rng(42)
    feed = Feed(env, first=1)
    groups = [0, 3, 8, 15]
    books = {group: full_book(rng) for group in groups}
    for group in groups:
        await feed.snapshot(group, books[group])

    # Random ready with long stalls now and then
    def ready(cycle):
        phase = (cycle // 500) % 4
        if phase == 3:
            return False
        return rng.random() < (0.2, 0.6, 0.95)[phase]

    env.set_ready(ready)
    for _ in range(1500):
        group = rng.choice(groups)
        index = rng.randrange(len(books[group]))
        instr, side, price, qty = books[group][index]
        if rng.random() < 0.1:
            qty = 0
        else:
            price += rng.randint(-4, 4)
            qty = rng.randint(1, 400)
        books[group][index] = (instr, side, price, qty)
        await feed.update(group, instr, side, price, qty, tail_delay=rng.choice([0, 0, 0, 3, 15]))
        if rng.random() < 0.05:
            await env.cycles(rng.randint(10, 100))
    await env.drain()
    env.set_ready(1)
    await finish(env, board)


@cocotb.test()
async def test_reset_in_traffic(dut):
    env, model, board = await setup(dut, seed=43)
    rng = new_rng(43)
    groups = [1, 2, 9]
    word = beats.cfg_word(5, 1, 2)
    for trial in range(3):
        feed = Feed(env, first=10 * trial + 1)
        for group in groups:
            await feed.snapshot(group, full_book(rng))
        for _ in range(30):
            group = rng.choice(groups)
            await feed.update(group, *full_book(rng)[rng.randrange(42)])

        # Reset with a head accepted, its tail pending and the quote port stalled
        env.set_ready(0 if trial != 1 else 0.5)
        await feed.update(groups[0], 0, BID, 1, 1, tail_delay=50)
        await env.wait_for(lambda: env.queued() == 1, what="head of the last update")
        await env.cycles(10 + 5 * trial)
        heads_before = len(env.head_cycles)
        env.set_ready(1)
        env.begin_reset(3 + trial)

        # Traffic on both ports from the first cycle after reset
        access = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(groups[1], beats.CFG), word),
                                               read=beats.group_reg(groups[1], beats.STATE)))
        feed = Feed(env, first=1000 + trial)
        snapshot = cocotb.start_soon(feed.snapshot(groups[1], full_book(rng)))
        await env.wait_reset_done()
        model.configure(groups[1], count=5, genlim=1, weight=2)
        await snapshot
        bresp, rdata, rresp, cycles = await access
        first = env.reset_edge() + 1
        env.log.info("trial %d: reset ends at %d, register access %s, next head %d", trial,
                     env.reset_edge(), cycles, env.head_cycles[heads_before])
        assert bresp == beats.RESP_OKAY and rresp == beats.RESP_OKAY
        assert rdata == beats.STATE_STALE, "STATE read in the first cycle after reset is not STALE"
        assert env.head_cycles[heads_before] == first, "first head after reset not accepted in its first cycle"
        await env.drain()
        await env.wait_quiet(150)
        await check_status(env, model, groups, f"trial {trial}")
        board.check_final()
    await finish(env, board)


@cocotb.test()
async def test_ready_low_in_reset(dut):
    env, model, board = await setup(dut, seed=44)
    rng = new_rng(44)

    # A beat offered all through reset must wait for its end
    env.offer_in_reset = True
    env.begin_reset(6)
    feed = Feed(env, first=1)
    await feed.snapshot(4, full_book(rng))
    await env.wait_reset_done()
    await env.drain()
    env.offer_in_reset = False
    assert env.packets[0].head_cycle == env.reset_edge() + 1
    await env.wait_quiet(100)
    await check_status(env, model, [4], "after reset")
    await finish(env, board)


@cocotb.test()
async def test_from_power_up(dut):
    """Run with the simulator's random initial state: reset alone must bring
    every port and register to its reset behaviour."""
    env, model, board = await setup(dut, seed=45, reset_cycles=8)
    rng = new_rng(45)
    problems = []
    for group in range(env.groups):
        for name, (offset, _, reset, _) in beats.GROUP_REGS.items():
            value = await env.group_reg(group, offset)
            if value != reset:
                problems.append(f"group {group} {name}: {value:#x}")
    assert not problems, "; ".join(problems[:10])
    assert not env.quotes, "quote sent before any update"

    feed = Feed(env, first=1)
    groups = list(range(env.groups))
    books = {group: full_book(rng) for group in groups}
    for group in groups:
        await feed.snapshot(group, books[group])
    for _ in range(400):
        group = rng.choice(groups)
        await feed.update(group, *books[group][rng.randrange(42)][:2], 100000 + rng.randint(-300, 0),
                          rng.randint(1, 100))
    await env.drain()
    await check_status(env, model, groups[:4], "power-up")
    await finish(env, board)
