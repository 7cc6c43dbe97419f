# Speculative launches on the head and their commit or squash on the tail

import cocotb

from tb import beats
from tb.helpers import Feed, check_status, finish, full_book, new_rng, setup

BID = beats.BID
ASK = beats.ASK
SLOT = 6

SQUASHES = ["error", "tdest", "new head", "gap", "duplicate"]


class Busy:
    """Keeps the other groups requesting, so a grant for the group under
    test waits its turn."""

    def __init__(self, env, groups, first=50000):
        self.env = env
        self.groups = groups
        self.next = {group: first for group in groups}
        self.due = []
        self.active = False
        env.on_launch(self.rearm)

    def rearm(self, cycle, group):
        if self.active and group in self.next:
            self.due.append((cycle + SLOT + 1, group))

    async def make_live(self):
        for group in self.groups:
            self.env.push_update(group, 0, BID, 100000, 5, self.next[group], snapshot=True, start=True, end=True)
            self.next[group] += 1
        await self.env.drain()

    def kick(self):
        self.active = True
        for group in self.groups:
            self.due.append((0, group))

    def stop(self):
        self.active = False
        self.due.clear()

    async def run(self):
        price = 0
        while True:
            ready = sorted(item for item in self.due if item[0] <= self.env.cycle + 2)
            if self.active and ready and not self.env.queued():
                self.due.remove(ready[0])
                group = ready[0][1]
                price += 1
                self.env.push_update(group, 0, BID, 100000 + price % 40, 5 + price % 3, self.next[group])
                self.next[group] += 1
            await self.env.edge()


async def squash_trial(env, model, board, feed, group, kind, tail_delay, other):
    """One update whose head opens speculation and whose tail, tail_delay
    cycles later, makes it invalid. Returns whether a launch of the group
    was granted between head and tail."""
    seq = feed.next[group]
    head = beats.head(0, BID, 100500, 77)
    if kind == "error":
        tail_beats = [(beats.tail(seq, error=True), 1, group)]
    elif kind == "tdest":
        tail_beats = [(beats.tail(seq), 1, other)]
    elif kind == "new head":
        tail_beats = [(beats.head(2, ASK, 99900, 3), 0, other), (beats.tail(feed.next[other]), 1, other)]
        feed.next[other] += 1
    elif kind == "gap":
        tail_beats = [(beats.tail(seq + 3), 1, group)]
        feed.next[group] = seq + 4
    else:
        tail_beats = [(beats.tail(seq - 1), 1, group)]
    launches = len(env.launches)
    quotes = len(env.quotes)
    queued = await env.send_beats([(head, 0, group)] + tail_beats, gaps=[0, tail_delay] + [0] * (len(tail_beats) - 1))
    await env.drain()
    head_cycle = queued[0].cycle
    tail_cycle = queued[1].cycle
    granted = any(head_cycle <= cycle < tail_cycle and g == group for cycle, g in env.launches[launches:])
    await env.cycles(80)
    ours = [q for q in env.quotes[quotes:] if q.group == group]
    if kind == "gap":
        wrong = [q for q in ours if not q.delete]
    else:
        wrong = ours
    return granted, wrong


@cocotb.test()
async def test_delayed_tail_squashed(dut):
    env, model, board = await setup(dut, seed=51)
    rng = new_rng(51)
    feed = Feed(env, first=1)
    group = 4
    other = 11
    busy = Busy(env, [g for g in range(16) if g not in (group, other)])
    cocotb.start_soon(busy.run())
    await busy.make_live()
    book = full_book(rng)
    await feed.snapshot(other, full_book(rng))

    failures = []
    seen = set()
    for kind in SQUASHES:
        for loaded in (False, True):
            for attempt in range(10):
                await feed.snapshot(group, book)
                await env.drain()
                await env.wait_quiet(60)
                delay = 40
                if loaded:
                    busy.kick()
                    await env.cycles(SLOT * rng.randint(3, 9) + rng.randint(0, 5))
                    delay = rng.choice([40, 40, 20, 8])
                granted, wrong = await squash_trial(env, model, board, feed, group, kind, delay, other)
                busy.stop()
                seen.add((kind, granted))
                env.log.info("%s, tail delay %d, %s: launch %s before the tail, %d wrong quotes", kind, delay,
                             "loaded" if loaded else "idle", "granted" if granted else "not granted", len(wrong))
                if wrong:
                    failures.append(f"{kind} (granted {granted}): quotes {[(q.entry, q.price, q.stamp) for q in wrong][:4]}")
                if not loaded or (kind, False) in seen:
                    break
    await env.wait_quiet(200)
    missing = [(kind, granted) for kind in SQUASHES for granted in (True, False) if (kind, granted) not in seen]
    squashes = await env.group_reg(group, beats.SQUASHES)
    env.log.info("SQUASHES of group %d: %d", group, squashes)
    await check_status(env, model, [group, other], "after squashes")
    await finish(env, board)
    assert not failures, f"{len(failures)} squashed updates reached quotes, first: {failures[0]}"
    assert not missing, f"cases not reached: {missing}"


@cocotb.test()
async def test_delayed_tail_with_cfg_write(dut):
    env, model, board = await setup(dut, seed=52)
    rng = new_rng(52)
    feed = Feed(env, first=1)
    group = 10
    book = full_book(rng)
    await feed.snapshot(group, book)
    await env.drain()
    await env.wait_quiet(80)

    settings = [(6, 1, 0x1FFFFF), (4, 2, 0x0FFFFF), (6, 2, 0x1FFFFF), (5, 2, 0x1F0FFF), (3, 1, 0x1FFFFF)]
    for trial in range(10):
        count, genlim, mask = settings[trial % len(settings)]
        old = model.cfg(group)
        middle = dict(old, count=count, genlim=genlim)
        new = dict(middle, bid_mask=mask)
        board.reconfig_window(group, [old, middle, new])
        index = rng.randrange(len(book))
        instr, side, price, qty = book[index]
        book[index] = (instr, side, price + rng.choice([-2, -1, 1, 2]), qty)
        delay = rng.randint(6, 12)
        await feed.update(group, *book[index], tail_delay=delay)
        word = beats.cfg_word(count, genlim, 1)
        cfg_access = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(group, beats.CFG), word)))
        await cfg_access
        assert await env.csr_write(beats.group_reg(group, beats.BID_MASK), mask) == beats.RESP_OKAY
        model.configure(group, count=count, genlim=genlim, bid_mask=mask)
        await env.drain()
        await env.wait_quiet(60)
        board.close_window(group)
    await finish(env, board)


@cocotb.test()
async def test_snapshot_during_own_load(dut):
    env, model, board = await setup(dut, seed=53)
    rng = new_rng(53)
    feed = Feed(env, first=1)
    group = 13
    await feed.snapshot(group, full_book(rng))
    await env.drain()
    await env.wait_quiet(80)

    for offset in range(8):
        book = full_book(rng)
        pending = {"armed": True}

        def on_grant(cycle, granted, book=book, pending=pending, offset=offset):
            if granted == group and pending["armed"]:
                pending["armed"] = False
                pending["cycle"] = cycle
                first = feed.next[group]
                env.push_update(group, *book[0], first, snapshot=True, start=True, head_delay=offset)
                feed.next[group] = first + 1

        env.on_launch(on_grant)
        await feed.update(group, 0, BID, book[0][2] - 1, 9)
        await env.wait_for(lambda: not pending["armed"], what="grant of the group")
        await env.drain()
        start_packet = env.packets[-1]
        env.log.info("grant at %d, snapshot start head at %d, tail at %d", pending["cycle"],
                     start_packet.head_cycle, start_packet.tail_cycle)
        for quote in book[1:-1]:
            await feed.update(group, *quote, snapshot=True)
        await feed.update(group, *book[-1], snapshot=True, end=True)
        env.off_launch(on_grant)
        await env.drain()
        await env.wait_quiet(80)
        board.check_final()
    await check_status(env, model, [group], "snapshots in the load")
    await finish(env, board)


@cocotb.test()
async def test_snapshot_head_every_state(dut):
    env, model, board = await setup(dut, seed=54)
    rng = new_rng(54)
    feed = Feed(env, first=1)
    group = 0

    async def reach(state):
        if state == "STALE":
            feed.skip(group, 2)
            await feed.update(group, 1, BID, 99955, 5)
        elif state == "SYNC":
            await feed.update(group, 0, BID, 99990, 5, snapshot=True, start=True)
        else:
            await feed.snapshot(group, full_book(rng)[:6])
        await env.drain()
        await env.wait_quiet(60)

    variants = [
        dict(start=False, end=False),
        dict(start=False, end=True),
        dict(start=True, end=False),
        dict(start=True, end=True),
    ]
    for state in ("STALE", "SYNC", "LIVE"):
        for variant in variants:
            for sequence in ("next", "old"):
                await reach("LIVE")
                if state != "LIVE":
                    await reach(state)
                seq = feed.next[group] if sequence == "next" else feed.next[group] - 1
                await env.send_update(group, 2, ASK, 99925, 6, seq, snapshot=True, tail_delay=rng.choice([0, 1, 20]),
                                      **variant)
                await env.drain()
                await env.wait_quiet(60)
                if env.packets[-1].outcome == "commit":
                    feed.next[group] = seq + 1
                env.log.info("%s, %s, %s sequence: %s", state, variant, sequence, env.packets[-1].outcome)
                await check_status(env, model, [group], f"{state} {variant} {sequence}")
    await finish(env, board)
