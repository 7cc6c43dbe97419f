# Status counters: clears and reads that meet an update, saturation, slots,
# worst service time and gate drops

import time
from dataclasses import dataclass

import cocotb

from tb import beats
from tb.helpers import Feed, check_status, design_groups, finish, new_rng, setup, timed_access

BID = beats.BID
ASK = beats.ASK
OKAY = beats.RESP_OKAY
SLOT = 6
COUNTER_MAX = 0xFFFF

# Launch timing puts the gate decision in G + 15 (pass pulse in G + 16) and
# the first quote on m_axis in G + 27. A service time therefore lies between
# the head-to-first-quote latency minus 12 and that latency minus 11.
EGRESS_MIN = 11
EGRESS_MAX = 12

# A book with one implied quote (bid of outright 1 through outright 0 and
# spread 0-1), so every change of the outright 0 bid sends exactly one quote
BASE_PRICE = 100000
SMALL_BOOK = [(0, BID, BASE_PRICE, 5), (beats.spread_instr(0, 1), ASK, 40, 5)]

LIVE_GROUP = 1
STALE_GROUP = 2
GAP_GROUP = 3


async def settle(env, cycles=60):
    await env.drain()
    await env.wait_quiet(cycles)


def aligned(env, lead=12):
    """A cycle at least lead cycles ahead, at the same phase of the six-cycle
    slot in every trial, so that trials repeat exactly."""
    cycle = env.cycle + lead
    return cycle + (env.reset_edge() - cycle) % SLOT


async def read_reg(env, addr):
    value, resp = await env.csr_read(addr)
    assert resp == OKAY, f"read {addr:#05x}: resp {resp}"
    return value


class Bench:
    def __init__(self, env, model, board, seed):
        self.env = env
        self.model = model
        self.board = board
        self.rng = new_rng(seed)
        self.feed = Feed(env, groups=env.groups, first=1000)
        self.toggle = 0

    async def make_live(self, group, book=SMALL_BOOK):
        if self.model.state(group) != beats.STATE_LIVE:
            await self.feed.snapshot(group, book)
            await settle(self.env)

    def next_price(self):
        # Alternate the outright 0 bid so each commit changes the implied
        self.toggle ^= 1
        return BASE_PRICE + self.toggle


# Counter kinds. Each stimulus offers its first beat in cycle at (or as soon
# as possible without it) and returns the queued beats.


@dataclass
class Kind:
    name: str
    group: int
    window: tuple = (0, 8)
    # Grant offsets of one trial, the same for every trial
    pattern: tuple = None

    def reg(self):
        if self.name == "UNROUTED":
            return beats.REG_UNROUTED
        return beats.group_reg(self.group, beats.GROUP_REGS[self.name][0])

    async def prepare(self, bench):
        env = bench.env
        if self.name in ("DUPLICATES", "ERRORS", "FRAMING", "SLOTS", "SQUASHES", "WORST"):
            await bench.make_live(self.group)
        elif self.name == "GAPS":
            if bench.model.state(self.group) != beats.STATE_LIVE:
                await bench.feed.update(self.group, *SMALL_BOOK[0], snapshot=True, start=True, end=True)
                await settle(env)

    async def stimulus(self, bench, at=None):
        env = bench.env
        feed = bench.feed
        group = self.group
        if self.name == "DUPLICATES":
            old = (feed.next[group] - 1) & beats.MASK32
            return await env.send_update(group, 0, BID, bench.next_price(), 5, old, at=at)
        if self.name == "GAPS":
            feed.skip(group, 2)
            seq = feed.next[group]
            feed.skip(group)
            return await env.send_update(group, 0, BID, bench.next_price(), 5, seq, at=at)
        if self.name == "STALE":
            seq = feed.next[group]
            feed.skip(group)
            return await env.send_update(group, 0, BID, bench.next_price(), 5, seq, at=at)
        if self.name == "ERRORS":
            return await env.send_update(group, 0, BID, bench.next_price(), 5, feed.next[group], error=True, at=at)
        if self.name == "FRAMING":
            return await env.send_beats([(beats.tail(feed.next[group]), 1, group)], at=at)
        if self.name == "UNROUTED":
            return await env.send_update(env.groups, 0, BID, 1, 1, 7, at=at)
        if self.name in ("SLOTS", "WORST"):
            seq = feed.next[group]
            feed.skip(group)
            return await env.send_update(group, 0, BID, bench.next_price(), 5, seq, at=at)
        if self.name == "SQUASHES":
            return await env.send_update(group, 0, BID, bench.next_price(), 5, feed.next[group],
                                         error=True, tail_delay=40, at=at)
        raise ValueError(self.name)


@dataclass
class Trial:
    start: int
    sample: int
    end: int
    pattern: tuple
    latency: int = None


async def run_trial(bench, kind, access=None, offset=0):
    """One stimulus at a slot-aligned cycle, with an optional read or clear of
    the counter offset cycles after the first beat."""
    env = bench.env
    addr = kind.reg()
    await kind.prepare(bench)
    start = await read_reg(env, addr)
    if access == "clear" and start == 0:
        # A clear that is lost must show, so start from a non-zero count
        await kind.stimulus(bench)
        await settle(env)
        await kind.prepare(bench)
        start = await read_reg(env, addr)
        assert start != 0, f"{kind.name}: no count after a stimulus"

    at = aligned(env)
    launches = len(env.launches)
    quotes = len(env.quotes)
    task = None
    if access == "read":
        task = cocotb.start_soon(timed_access(env, at + offset, read=addr))
    elif access == "clear":
        task = cocotb.start_soon(timed_access(env, at + offset, write=(addr, bench.rng.getrandbits(32))))
    queued = await kind.stimulus(bench, at)
    await env.drain()
    assert queued[0].cycle == at, f"{kind.name}: first beat offered in {at}, accepted in {queued[0].cycle}"
    sample = await task if task is not None else None
    await settle(env)
    end = await read_reg(env, addr)
    if access == "clear":
        forget_counter(bench.model, kind)

    group = env.groups if kind.name == "UNROUTED" else kind.group
    pattern = tuple(cycle - at for cycle, g in env.launches[launches:] if g == group)
    ours = [q for q in env.quotes[quotes:] if q.group == group]
    latency = ours[0].cycle - at if ours else None
    return Trial(start, sample, end, pattern, latency)


def forget_counter(model, kind):
    """Keep the model's drop counters in step with a clear."""
    if kind.name == "UNROUTED":
        model.unrouted = 0
    for cause, register in beats.CAUSE_REGS.items():
        if register == kind.name:
            model.clear_counter(kind.group, cause)


def wrap_diff(a, b, bits=32):
    return (a - b) & ((1 << bits) - 1)


async def sweep_count(bench, kind):
    """Read sweep and clear sweep over the window. With n increments per
    trial, a read at offset k sees the increments before k and a clear at k
    leaves those at or after k, so the two must add up to n."""
    env = bench.env
    reference = await run_trial(bench, kind)
    count = wrap_diff(reference.end, reference.start)
    kind.pattern = reference.pattern
    env.log.info("%s: %d per trial, grants at %s after the first beat", kind.name, count, reference.pattern)
    assert count >= 1, f"{kind.name}: the stimulus did not count"

    low, high = kind.window
    if kind.name in ("SLOTS", "SQUASHES"):
        # Around the grants (SLOTS) or their gates at G + 16 (SQUASHES)
        assert reference.pattern, f"{kind.name}: no grant of group {kind.group} in the trial"
        shift = 16 if kind.name == "SQUASHES" else 0
        low = min(reference.pattern) + shift - 6
        high = max(reference.pattern) + shift + 8

    problems = []
    rows = []
    for offset in range(low, high + 1):
        read = await run_trial(bench, kind, "read", offset)
        clear = await run_trial(bench, kind, "clear", offset)
        before = wrap_diff(read.sample, read.start)
        left = clear.end
        rows.append((offset, before, left))
        for trial, what in ((read, "read"), (clear, "clear")):
            if trial.pattern != kind.pattern:
                problems.append(f"{what} at {offset}: grants at {trial.pattern}, reference {kind.pattern}")
        if wrap_diff(read.end, read.start) != count:
            problems.append(f"read at {offset}: trial counted {wrap_diff(read.end, read.start)}, reference {count}")
        if before + left != count:
            problems.append(
                f"offset {offset}: read saw {before} of {count} increments, clear left {left}"
                + (" (clear lost)" if left > count else "")
            )
    env.log.info("%s offset/read/cleared: %s", kind.name, rows)
    if rows[0][1] != 0 or rows[-1][1] != count:
        problems.append(f"window {low}..{high} does not span the increments: {rows}")
    for text in problems:
        env.log.error("%s: %s", kind.name, text)
    assert not problems, f"{kind.name}: {len(problems)} problems, first: {problems[0]}"


async def counter_case(dut, name, group, seed):
    env, model, board = await setup(dut, seed=seed)
    bench = Bench(env, model, board, seed)
    kind = Kind(name, group % env.groups)
    await sweep_count(bench, kind)
    await finish(env, board)


@cocotb.test()
async def test_duplicates_at_update(dut):
    await counter_case(dut, "DUPLICATES", LIVE_GROUP, 301)


@cocotb.test()
async def test_gaps_at_update(dut):
    await counter_case(dut, "GAPS", GAP_GROUP, 302)


@cocotb.test()
async def test_stale_at_update(dut):
    await counter_case(dut, "STALE", STALE_GROUP, 303)


@cocotb.test()
async def test_errors_at_update(dut):
    await counter_case(dut, "ERRORS", LIVE_GROUP, 304)


@cocotb.test()
async def test_framing_at_update(dut):
    await counter_case(dut, "FRAMING", LIVE_GROUP, 305)


@cocotb.test()
async def test_squashes_at_update(dut):
    await counter_case(dut, "SQUASHES", LIVE_GROUP, 306)


@cocotb.test()
async def test_slots_at_update(dut):
    await counter_case(dut, "SLOTS", LIVE_GROUP, 307)


@cocotb.test()
async def test_unrouted_at_update(dut):
    groups = design_groups(dut)
    # TDEST is 4 bits, so a stray group exists only below 16 groups
    assert groups < 16, f"UNROUTED needs GROUPS below 16, the design has {groups}"
    await counter_case(dut, "UNROUTED", 0, 308)


@cocotb.test()
async def test_worst_at_update(dut):
    env, model, board = await setup(dut, seed=309)
    bench = Bench(env, model, board, 309)
    kind = Kind("WORST", LIVE_GROUP % env.groups)
    addr = kind.reg()

    async def cleared_trial(access=None, offset=0):
        await kind.prepare(bench)
        await env.csr_write(addr, 0)
        return await run_trial(bench, kind, access, offset)

    async def long_trial(access, offset):
        # A tail 40 cycles late leaves a worst time far above the trial's own
        await kind.prepare(bench)
        seq = bench.feed.next[kind.group]
        bench.feed.skip(kind.group)
        await env.send_update(kind.group, 0, BID, bench.next_price(), 5, seq, tail_delay=40)
        await settle(env)
        return await run_trial(bench, kind, access, offset)

    reference = await cleared_trial()
    service = reference.end
    assert reference.latency is not None, "the trial update sent no quote"
    env.log.info("WORST trial: service %d, first quote %d cycles after the head, grants at %s",
                 service, reference.latency, reference.pattern)
    assert reference.latency - EGRESS_MAX <= service <= reference.latency - EGRESS_MIN, (
        f"WORST {service} outside [{reference.latency - EGRESS_MAX}, {reference.latency - EGRESS_MIN}]"
    )

    # Sweep around the gate in G + 16
    grant = min(reference.pattern)
    problems = []
    rows = []
    for offset in range(grant + 10, grant + 24):
        read = await cleared_trial("read", offset)
        clear = await long_trial("clear", offset)
        rows.append((offset, read.sample, clear.start, clear.end))
        if clear.start <= service:
            problems.append(f"offset {offset}: worst before the trial {clear.start}, not above {service}")
        if read.end != service or read.latency != reference.latency:
            problems.append(f"offset {offset}: trial gave {read.end} after {read.latency}, reference {service}")
        if read.sample not in (0, service):
            problems.append(f"read at {offset} returned {read.sample}")
        expect = service if read.sample == 0 else 0
        if clear.end != expect:
            problems.append(f"clear at {offset}: WORST {clear.end}, read there saw {read.sample}, expected {expect}")
    env.log.info("WORST offset/read/before/after clear: %s", rows)
    if rows[0][1] != 0 or rows[-1][1] != service:
        problems.append(f"window does not span the update: {rows}")
    for text in problems:
        env.log.error("WORST: %s", text)
    assert not problems, f"WORST: {len(problems)} problems, first: {problems[0]}"
    await finish(env, board)


@cocotb.test()
async def test_duplicates_saturate(dut):
    env, model, board = await setup(dut, seed=310, scoreboard=False)
    bench = Bench(env, model, board, 310)
    group = 0
    await bench.make_live(group)
    addr = beats.group_reg(group, beats.DUPLICATES)
    old = (bench.feed.next[group] - 1) & beats.MASK32

    async def flood(count):
        first = len(env.packets)
        pushed = 0
        while pushed < count:
            while env.queued() < 16 and pushed < count:
                # The snapshot flag alone keeps the head from speculating
                env.push_update(group, 0, BID, 1, 1, old, snapshot=True)
                pushed += 1
            await env.edge()
        await env.drain()
        packets = env.packets[first:]
        assert len(packets) == count
        span = packets[-1].tail_cycle - packets[0].head_cycle + 1
        assert span == 2 * count, f"{count} updates took {span} cycles"
        await env.cycles(20)

    wall = time.monotonic()
    await flood(COUNTER_MAX - 1)
    assert await read_reg(env, addr) == COUNTER_MAX - 1
    await flood(1)
    assert await read_reg(env, addr) == COUNTER_MAX
    await flood(5)
    value = await read_reg(env, addr)
    env.log.info("65540 duplicates in %.1f s of wall time", time.monotonic() - wall)
    assert value == COUNTER_MAX, f"DUPLICATES {value:#x} after 65540 duplicates, expected saturation at {COUNTER_MAX:#x}"

    # Nothing else moved, and a clear starts over
    await check_status(env, model, [group], "saturated")
    assert await env.csr_write(addr, 0) == OKAY
    model.clear_counter(group, "duplicate")
    await flood(1)
    assert await read_reg(env, addr) == 1
    await check_status(env, model, range(env.groups), "after the clear")
    env.check()


@cocotb.test()
async def test_slots_match_trace(dut):
    env, model, board = await setup(dut, seed=311)
    bench = Bench(env, model, board, 311)
    rng = bench.rng
    groups = list(range(env.groups))
    for group in groups:
        await bench.make_live(group)
    for group in groups:
        assert await env.csr_write(beats.group_reg(group, beats.SLOTS), rng.getrandbits(32)) == OKAY
    await settle(env)
    mark = len(env.launches)

    # Mixed traffic: commits, old updates, late tails, gaps and rebuilds,
    # configuration writes
    for step in range(400):
        group = rng.choice(groups)
        roll = rng.random()
        feed = bench.feed
        if roll < 0.55:
            await feed.update(group, rng.randrange(6), rng.randrange(2), BASE_PRICE + rng.randint(-60, 60),
                              rng.randint(1, 9), tail_delay=rng.choice([0, 0, 0, 3, 12, 40]))
        elif roll < 0.65:
            await env.send_update(group, 0, BID, 1, 1, (feed.next[group] - 3) & beats.MASK32)
        elif roll < 0.72:
            feed.skip(group, rng.randint(1, 4))
            await feed.update(group, 1, BID, BASE_PRICE, 3)
        elif roll < 0.80 and model.state(group) != beats.STATE_LIVE:
            await feed.snapshot(group, SMALL_BOOK)
        elif roll < 0.86:
            weight = rng.randint(1, 8)
            await env.csr_write(beats.group_reg(group, beats.CFG), beats.cfg_word(6, 2, weight))
            model.configure(group, weight=weight)
        else:
            await env.cycles(rng.randint(1, 30))
    await settle(env, 200)

    problems = []
    for group in groups:
        granted = sum(1 for _, g in env.launches[mark:] if g == group)
        slots = await read_reg(env, beats.group_reg(group, beats.SLOTS))
        env.log.info("group %d: SLOTS %d, trace %d", group, slots, granted)
        if slots != granted:
            problems.append(f"group {group}: SLOTS {slots}, launch trace {granted}")
    assert not problems, "; ".join(problems)
    await finish(env, board)


@cocotb.test()
async def test_worst_bound(dut):
    env, model, board = await setup(dut, seed=312)
    bench = Bench(env, model, board, 312)
    rng = bench.rng
    group = LIVE_GROUP % env.groups
    await bench.make_live(group)
    addr = beats.group_reg(group, beats.WORST)
    assert await env.csr_write(addr, 0) == OKAY
    await settle(env)

    # Paced single updates, tail one cycle behind the head
    latencies = []
    problems = []
    for step in range(14):
        mark = len(env.quotes)
        await env.cycles(rng.randint(0, 11))
        seq = await bench.feed.update(group, 0, BID, bench.next_price(), 5)
        await settle(env)
        head = env.packets[-1].head_cycle
        ours = [q for q in env.quotes[mark:] if q.group == group and q.stamp == seq]
        assert ours, f"update {seq} sent no quote"
        latencies.append(ours[0].cycle - head)
        worst = await read_reg(env, addr)
        low, high = max(latencies) - EGRESS_MAX, max(latencies) - EGRESS_MIN
        if not low <= worst <= high:
            problems.append(f"after update {step}: WORST {worst}, latencies {latencies}, bound [{low}, {high}]")
    env.log.info("head to first quote: %s, WORST %d", latencies, worst)

    # A write clears it, and the next launch sets it afresh
    assert await env.csr_write(addr, rng.getrandbits(32)) == OKAY
    if await read_reg(env, addr) != 0:
        problems.append("WORST not 0 after a clear")
    mark = len(env.quotes)
    seq = await bench.feed.update(group, 0, BID, bench.next_price(), 5)
    await settle(env)
    latency = [q for q in env.quotes[mark:] if q.stamp == seq][0].cycle - env.packets[-1].head_cycle
    worst = await read_reg(env, addr)
    if not latency - EGRESS_MAX <= worst <= latency - EGRESS_MIN:
        problems.append(f"after the clear: WORST {worst}, latency {latency}")
    assert not problems, "; ".join(problems)
    await finish(env, board)


@cocotb.test()
async def test_squashes_late_tail(dut):
    env, model, board = await setup(dut, seed=313)
    bench = Bench(env, model, board, 313)
    rng = bench.rng
    group = LIVE_GROUP % env.groups
    await bench.make_live(group)
    addr = beats.group_reg(group, beats.SQUASHES)

    problems = []
    granted_cases = 0
    for trial in range(12):
        error = trial % 2 == 0
        before = await read_reg(env, addr)
        mark = len(env.launches)
        await env.cycles(rng.randint(0, 11))
        seq = bench.feed.next[group]
        if not error:
            bench.feed.skip(group)
        queued = await env.send_update(group, 0, BID, bench.next_price(), 5, seq, error=error, tail_delay=40)
        await settle(env)
        head, tail = queued[0].cycle, queued[1].cycle
        grants = [cycle for cycle, g in env.launches[mark:] if g == group]
        early = [cycle for cycle in grants if head < cycle <= tail]
        counted = await read_reg(env, addr) - before
        env.log.info("%s tail %d cycles after the head: grants at %s, SQUASHES +%d",
                     "error" if error else "good", tail - head, [c - head for c in grants], counted)
        # Only a launch granted before the tail can carry the speculation
        if early:
            granted_cases += 1
            if counted < 1:
                problems.append(f"trial {trial}: launch granted {early[0] - head} cycles after the head, "
                                f"tail {tail - head} cycles after it, SQUASHES unchanged")
        if counted > len(early):
            problems.append(f"trial {trial}: SQUASHES +{counted}, only {len(early)} grants before the tail")
    assert granted_cases, "no launch was granted between a head and its late tail"
    assert not problems, "; ".join(problems)
    await check_status(env, model, [group], "late tails")
    await finish(env, board)


@cocotb.test()
async def test_counters_after_reset(dut):
    env, model, board = await setup(dut, seed=314)
    bench = Bench(env, model, board, 314)
    rng = bench.rng
    assert env.groups < 16, f"UNROUTED needs GROUPS below 16, the design has {env.groups}"
    group = LIVE_GROUP % env.groups
    await bench.make_live(group)

    # Every counter of the group above zero
    feed = bench.feed
    await env.send_update(group, 0, BID, 1, 1, feed.next[group] - 1)
    await env.send_update(group, 0, BID, 1, 1, feed.next[group], error=True)
    await env.send_beats([(beats.tail(1), 1, group)])
    await env.send_update(env.groups, 0, BID, 1, 1, 1)
    await env.send_update(group, 0, BID, bench.next_price(), 5, feed.next[group], error=True, tail_delay=40)
    feed.skip(group, 3)
    await feed.update(group, 0, BID, bench.next_price(), 5)
    await feed.update(group, 0, BID, bench.next_price(), 5)
    await settle(env)
    counters = [name for name, (_, access, _, _) in beats.GROUP_REGS.items() if access == "RC"]
    for name in counters:
        value = await read_reg(env, beats.group_reg(group, beats.GROUP_REGS[name][0]))
        assert value != 0, f"{name} still 0 before the reset"
    assert await read_reg(env, beats.REG_UNROUTED) != 0

    # Reset in mid-traffic, with a clear and a read offered in the first
    # cycle after it
    for _ in range(6):
        await feed.update(rng.randrange(env.groups), rng.randrange(6), BID, BASE_PRICE, 3)
    await env.cycles(3)
    env.begin_reset(5)
    read_addr = beats.group_reg(group, beats.DUPLICATES)
    clear_addr = beats.group_reg(group, beats.GAPS)
    access = cocotb.start_soon(env.csr_raw(write=(clear_addr, 0), read=read_addr))
    await env.wait_reset_done()
    first = env.reset_edge() + 1
    bresp, rdata, rresp, cycles = await access
    assert cycles.get("aw") == first and cycles.get("ar") == first, f"first cycle {first}, handshakes {cycles}"
    assert (bresp, rdata, rresp) == (OKAY, 0, OKAY), f"first access after reset: {bresp}, {rdata:#x}, {rresp}"
    assert cycles.get("b") == first + 1 and cycles.get("r") == first + 2, f"responses at {cycles}"
    await settle(env)

    problems = []
    if await read_reg(env, beats.REG_UNROUTED) != 0:
        problems.append("UNROUTED")
    for g in range(env.groups):
        for name, (offset, _, reset, _) in beats.GROUP_REGS.items():
            value = await read_reg(env, beats.group_reg(g, offset))
            if value != reset:
                problems.append(f"group {g} {name} {value:#x}")
    assert not problems, "not at reset value after reset: " + ", ".join(problems)

    # Counting starts over
    await env.send_update(group, 0, BID, 1, 1, 5)
    await settle(env)
    assert await read_reg(env, beats.group_reg(group, beats.STALE)) == 1
    await check_status(env, model, range(env.groups), "after reset")
    await finish(env, board)
