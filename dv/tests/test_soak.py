# Long random traffic with resets, wrapping sequences and storms

import time

import cocotb

from model import pricing
from model.engine import LIVE, SEQ_MASK, cfg_valid, cfg_word
from tb import beats
from tb.helpers import Feed, check_status, full_book, new_rng, setup

CYCLES = 40000
RESETS = 4
BID = beats.BID


class Soak:
    """Random stimulus for every group of the design, with the model and
    scoreboard restarted at each reset."""

    def __init__(self, env, model, board, rng):
        self.env = env
        self.model = model
        self.board = board
        self.rng = rng
        self.groups = env.groups
        self.feed = None
        self.books = {}
        self.stats = dict(updates=0, gaps=0, gap_storms=0, snapshots=0, snapshot_storms=0, duplicates=0,
                          errors=0, malformed=0, unrouted=0, writes=0, refused=0, resets=0)
        self.writing = False
        self.hold_writes = False
        self.failures = []
        self.last_write = {}

    # Stimulus

    def restart(self):
        """New sequences just below the wrap and new books, as after a reset."""
        rng = self.rng
        self.feed = Feed(self.env, groups=self.groups)
        for group in range(self.groups):
            self.feed.next[group] = (1 << 32) - rng.randint(1, 400)
            self.books[group] = full_book(rng, width=rng.choice((1, 3, 6)))

    def pick(self, group):
        rng = self.rng
        book = self.books[group]
        index = rng.randrange(len(book))
        instr, side, price, qty = book[index]
        price += rng.randint(-4, 4)
        qty = 0 if rng.random() < 0.12 else rng.randint(1, 500)
        book[index] = (instr, side, price, qty)
        return instr, side, price, qty

    def tail_delay(self):
        r = self.rng.random()
        if r < 0.75:
            return 0
        if r < 0.93:
            return self.rng.randint(1, 6)
        return self.rng.randint(8, 40)

    async def snapshot(self, group, complete=True):
        rng = self.rng
        size = 42 if rng.random() < 0.3 else rng.randint(1, 12)
        items = rng.sample(self.books[group], size)
        await self.feed.snapshot(group, items, complete=complete, tail_delay=self.tail_delay())
        self.stats["snapshots"] += 1

    async def step(self):
        rng = self.rng
        feed = self.feed
        env = self.env
        group = rng.randrange(self.groups)
        r = rng.random()

        if self.model.state(group) != LIVE and r < 0.35:
            await self.snapshot(group, complete=rng.random() < 0.85)
        elif r < 0.70:
            await feed.update(group, *self.pick(group), tail_delay=self.tail_delay())
            self.stats["updates"] += 1
        elif r < 0.74:
            feed.skip(group, rng.randint(1, 5))
            await feed.update(group, *self.pick(group), tail_delay=self.tail_delay())
            self.stats["gaps"] += 1
        elif r < 0.76:
            # Gap storm, then a snapshot to bring the group back
            for _ in range(rng.randint(3, 12)):
                feed.skip(group, rng.randint(1, 3))
                await feed.update(group, *self.pick(group), tail_delay=rng.choice((0, 0, 2)))
            if rng.random() < 0.7:
                await self.snapshot(group)
            self.stats["gap_storms"] += 1
        elif r < 0.78:
            # Snapshot storm, with repeated and broken snapshots
            for _ in range(rng.randint(2, 6)):
                kind = rng.random()
                if kind < 0.2:
                    old = (feed.next[group] - rng.randint(1, 30)) & SEQ_MASK
                    await env.send_update(group, *self.pick(group), old, snapshot=True, start=True, end=True)
                else:
                    await self.snapshot(group, complete=kind < 0.8)
            self.stats["snapshot_storms"] += 1
        elif r < 0.82:
            old = (feed.next[group] - rng.randint(1, 8)) & SEQ_MASK
            await env.send_update(group, *self.pick(group), old, tail_delay=self.tail_delay())
            self.stats["duplicates"] += 1
        elif r < 0.86:
            await env.send_update(group, *self.pick(group), feed.next[group], error=True,
                                  tail_delay=self.tail_delay())
            self.stats["errors"] += 1
        elif r < 0.88:
            instr, side, price, qty = self.pick(group)
            kind = rng.random()
            if kind < 0.4:
                await env.send_beats([(beats.head(instr, side, price, qty), 0, group)])
            elif kind < 0.6:
                await env.send_beats([(beats.tail(feed.next[group]), 1, group)])
            elif kind < 0.8 and self.groups > 1:
                other = (group + rng.randint(1, self.groups - 1)) % self.groups
                await env.send_update(group, instr, side, price, qty, feed.next[group], tail_dest=other)
            else:
                await env.send_update(group, rng.randint(21, 31), side, price, qty, feed.next[group])
            self.stats["malformed"] += 1
        elif r < 0.89 and self.groups < 16:
            dest = rng.randint(self.groups, 15)
            await env.send_update(dest, *self.pick(group), rng.getrandbits(32))
            self.stats["unrouted"] += 1

    # Register writes at random cycles

    async def write_one(self, group):
        rng = self.rng
        model = self.model
        board = self.board
        old = model.cfg(group)
        new = dict(old)
        r = rng.random()
        if r < 0.55:
            offset = beats.CFG
            if rng.random() < 0.15:
                value = beats.cfg_word(rng.choice((0, 1, 7)), rng.randint(0, 3), rng.randint(0, 15))
            else:
                value = beats.cfg_word(rng.choice((2, 3, 4, 5, 6, 6, 6)), rng.choice((0, 1, 2, 2, 2)),
                                       rng.randint(1, 8))
            valid = cfg_valid(value)
            if valid:
                new.update(beats.cfg_fields(value))
        else:
            name = rng.choice(("bid_mask", "ask_mask"))
            offset = beats.BID_MASK if name == "bid_mask" else beats.ASK_MASK
            value = old[name] ^ (1 << rng.randrange(pricing.INSTRUMENTS))
            if rng.random() < 0.2:
                value = pricing.FULL_MASK
            new[name] = value
            valid = True
        if valid:
            board.reconfig_window(group, [old, new])
        resp = await self.env.csr_write(beats.group_reg(group, offset), value)
        expected = beats.RESP_OKAY if valid else beats.RESP_SLVERR
        if resp != expected:
            self.failures.append(f"cycle {self.env.cycle}: group {group} offset {offset:#x} "
                                 f"value {value:#x}: resp {resp}, expected {expected}")
        if valid:
            model.configure(group, **new)
            self.last_write[group] = self.env.cycle
        self.stats["writes" if valid else "refused"] += 1

    async def writer(self):
        rng = self.rng
        while True:
            await self.env.cycles(rng.randint(20, 400))
            if self.hold_writes or self.env.in_reset():
                continue
            self.writing = True
            await self.write_one(rng.randrange(self.groups))
            self.writing = False

    async def pause_writes(self):
        self.hold_writes = True
        while self.writing:
            await self.env.edge()

    # Checks

    def raise_errors(self):
        self.env.check()
        if self.board.errors:
            raise AssertionError(f"{len(self.board.errors)} scoreboard errors, first: {self.board.errors[0]}")

    async def settle(self, where):
        env = self.env
        await self.pause_writes()
        env.set_ready(1.0)
        await env.drain()
        await env.cycles(200)
        await env.wait_quiet(200)
        for group in range(self.groups):
            self.board.close_window(group)
        self.raise_errors()
        self.board.check_final()
        await check_status(env, self.model, range(self.groups), where)
        await self.slot_errors(where)
        for group in range(self.groups):
            cfg = self.model.cfg(group)
            for offset, expected in ((beats.CFG, cfg_word(cfg)), (beats.BID_MASK, cfg["bid_mask"]),
                                     (beats.ASK_MASK, cfg["ask_mask"])):
                value = await env.group_reg(group, offset)
                if value != expected:
                    self.failures.append(f"{where}: group {group} offset {offset:#x} reads {value:#x}, "
                                         f"model {expected:#x}")
        self.hold_writes = False

    def launch_errors(self, where):
        """Every event and accepted write is followed by a launch of its
        group, and SLOTS counts the launches on the trace port."""
        env = self.env
        since = env.reset_edge()
        launches = [(cycle, group) for cycle, group in env.launches if cycle > since]
        for cycle, group in launches:
            if group >= self.groups:
                self.failures.append(f"{where}: launch for group {group} at cycle {cycle}")
        last_launch = {}
        for cycle, group in launches:
            last_launch[group] = cycle
        last_event = {}
        for packet in env.packets:
            if packet.tail_cycle > since and packet.outcome in ("commit", "gap"):
                last_event[packet.group] = packet.tail_cycle
        for group, cycle in last_event.items():
            # A grant up to four cycles before the tail still has its snapshot after the commit
            if last_launch.get(group, -1) < cycle - 4:
                self.failures.append(f"{where}: group {group} event at cycle {cycle} never launched, "
                                     f"last launch {last_launch.get(group)}")
        for group, cycle in self.last_write.items():
            if cycle > since and last_launch.get(group, -1) < cycle - 6:
                self.failures.append(f"{where}: group {group} write answered at cycle {cycle} never "
                                     f"launched, last launch {last_launch.get(group)}")
        return launches

    async def slot_errors(self, where):
        launches = self.launch_errors(where)
        for group in range(self.groups):
            slots = await self.env.group_reg(group, beats.SLOTS)
            seen = sum(1 for _, granted in launches if granted == group)
            if slots != seen:
                self.failures.append(f"{where}: group {group} SLOTS {slots}, trace shows {seen}")


def ready_pattern(rng):
    """Random readiness in phases, with long stalls among them."""
    phase = {"until": 0, "prob": 1.0}

    def ready(cycle):
        if cycle >= phase["until"]:
            r = rng.random()
            if r < 0.15:
                phase["prob"], length = 0.0, rng.randint(300, 1500)
            else:
                phase["prob"], length = rng.choice((1.0, 1.0, 0.9, 0.5, 0.2)), rng.randint(200, 1200)
            phase["until"] = cycle + length
        return rng.random() < phase["prob"]

    return ready


@cocotb.test()
async def test_soak(dut):
    wall = time.time()
    env, model, board = await setup(dut, seed=3301, scoreboard=False)
    rng = new_rng(3301)

    def judge(quote):
        try:
            board.on_quote(quote)
        except AssertionError:
            pass

    env.on_quote(judge)
    soak = Soak(env, model, board, rng)
    soak.restart()
    env.set_ready(ready_pattern(rng))
    cocotb.start_soon(soak.writer())

    start = env.cycle
    epoch = CYCLES // (RESETS + 1)
    resets = [start + epoch * (k + 1) + rng.randint(-epoch // 4, epoch // 4) for k in range(RESETS)]
    checkpoints = [start + epoch * k + epoch // 2 for k in range(0, RESETS + 1, 2)]
    for group in range(env.groups):
        await soak.snapshot(group)

    while env.cycle < start + CYCLES:
        soak.raise_errors()

        # Reset in mid-traffic, with beats queued and the port in any state
        if resets and env.cycle >= resets[0]:
            resets.pop(0)
            await soak.pause_writes()
            await env.cycles(rng.randint(0, 3))
            length = rng.randint(1, 8)
            env.begin_reset(length)
            soak.restart()

            # Register access and a snapshot offered in the first cycle out of reset
            first = rng.randrange(env.groups)
            word = beats.cfg_word(rng.randint(2, 6), rng.randint(0, 2), rng.randint(1, 8))
            access = cocotb.start_soon(env.csr_raw(write=(beats.group_reg(first, beats.CFG), word),
                                                   read=beats.group_reg(first, beats.SLOTS)))
            await soak.snapshot(first)
            await env.wait_reset_done()
            board.reconfig_window(first, [model.cfg(first), dict(model.cfg(first), **beats.cfg_fields(word))])
            bresp, rdata, rresp, cycles = await access
            model.configure(first, **beats.cfg_fields(word))
            soak.last_write[first] = env.cycle
            if (bresp, rdata, rresp) != (beats.RESP_OKAY, 0, beats.RESP_OKAY) or \
                    cycles.get("aw") != env.reset_edge() + 1 or cycles.get("ar") != env.reset_edge() + 1:
                soak.failures.append(f"access after the reset ending at {env.reset_edge()}: bresp {bresp} "
                                     f"rdata {rdata} rresp {rresp} cycles {cycles}")
            soak.hold_writes = False
            soak.stats["resets"] += 1
            env.log.info("reset %d of %d cycles ends at cycle %d", soak.stats["resets"], length,
                         env.reset_edge())
            for group in range(env.groups):
                if group != first:
                    await soak.snapshot(group)
            continue

        if checkpoints and env.cycle >= checkpoints[0]:
            checkpoints.pop(0)
            await soak.settle(f"checkpoint at cycle {env.cycle}")
            env.set_ready(ready_pattern(rng))

        await soak.step()
        idle = rng.choice((0, 0, 0, 1, 2, 4, 9))
        if idle:
            await env.cycles(idle)

    # Close a lost tail left at the end, then quiesce
    await env.send_update(0, 0, BID, 1, 1, soak.feed.next[0], error=True)
    await soak.settle("end of run")

    # Identification, and the group blocks past GROUPS
    info, resp = await env.csr_read(beats.REG_INFO)
    if info != (env.groups | env.instance_id << 8) or resp != beats.RESP_OKAY:
        soak.failures.append(f"INFO reads {info:#x} resp {resp}")
    for group in range(env.groups, 16):
        value, resp = await env.csr_read(beats.group_reg(group, beats.CFG))
        wresp = await env.csr_write(beats.group_reg(group, beats.CFG), beats.cfg_word(4, 1, 2))
        if (value, resp, wresp) != (0, beats.RESP_SLVERR, beats.RESP_SLVERR):
            soak.failures.append(f"group block {group} past GROUPS: read {value} resp {resp}, write resp {wresp}")
    env.log.info("groups %d, %d cycles, %s", env.groups, env.cycle - start, soak.stats)
    env.log.info("quotes since the last reset %d (deletes %d), per group %s", board.received, board.deletes,
                 board.per_group)
    env.log.info("wall time %.1f s", time.time() - wall)
    assert soak.stats["resets"] == RESETS
    assert not soak.failures, f"{len(soak.failures)} failures, first: {soak.failures[0]}"


@cocotb.test()
async def test_reset_in_launch(dut):
    """Reset at every cycle of a launch, from its grant until its quotes are
    out, then a snapshot offered in the first cycle after reset."""
    env, model, board = await setup(dut, seed=3302, scoreboard=False)
    rng = new_rng(3302)

    def judge(quote):
        try:
            board.on_quote(quote)
        except AssertionError:
            pass

    env.on_quote(judge)
    group = env.groups - 1
    failures = []
    feed = Feed(env, groups=env.groups, first=(1 << 32) - 3)
    trials = [(offset, length) for offset in range(34) for length in (1, (2, 3, 5)[offset % 3])]
    for offset, length in trials:
        book = full_book(rng)
        await feed.snapshot(group, book)
        await env.drain()
        await env.wait_quiet(60)

        # One update, and reset a fixed number of cycles after its grant
        mark = len(env.launches)
        await feed.update(group, *book[rng.randrange(len(book))][:2], 100000 + rng.randint(-50, 50), 7)
        await env.wait_for(lambda: any(g == group for _, g in env.launches[mark:]), limit=200,
                           what="grant of the update")
        grant = env.launches[-1][0]
        await env.cycles(offset)
        env.begin_reset(length)
        feed = Feed(env, groups=env.groups, first=(1 << 32) - 3)
        await feed.snapshot(group, full_book(rng))
        await env.wait_reset_done()
        env.log.info("rst high from grant + %d for %d cycles (grant in cycle %d)",
                     env.reset_edge() - length - grant, length, grant)
        await env.drain()
        await env.wait_quiet(100)
        for index in range(env.groups):
            board.close_window(index)
        try:
            board.check_final()
        except AssertionError as error:
            failures.append(f"offset {offset}: {error}")
        if board.errors:
            failures.append(f"offset {offset}: {board.errors[0]}")
            board.errors.clear()
        await check_status(env, model, [group], f"offset {offset}")
    env.check()
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"
