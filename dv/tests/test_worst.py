# WORST with service times past 16 bits, on every path that carries an old
# arrival to the commit gate

import cocotb

from tb import beats
from tb.helpers import Feed, bound_within, check_status, finish, setup

BID = beats.BID
ASK = beats.ASK
OKAY = beats.RESP_OKAY
WORST_MAX = 0xFFFF

GROUP = 1

# A held group is released this many cycles after its tail
HOLD_AFTER_TAIL = 2

# A dropped launch's group requests again from the seventeenth cycle after
# its grant, so the gate has passed or dropped every launch by grant + 16
GATE_AFTER_GRANT = 16

# A register write accepted this many cycles or more after a grant is not in
# that launch's snapshot
LATE_WRITE = 5

# One implied (outright 1 bid through outright 0 and spread 0-1), so every
# change of the outright 0 bid sends one quote
BASE_PRICE = 100000
BOOK = [(0, BID, BASE_PRICE, 5), (beats.spread_instr(0, 1), ASK, 40, 5)]

UNSATURATED = 65400
SATURATED = 70000
DELAYS = [UNSATURATED, SATURATED, (1 << 17) + 500, (1 << 18) + 500]


async def settle(env, cycles=80):
    await env.drain()
    await env.wait_quiet(cycles)


class Bench:
    def __init__(self, env, model, board):
        self.env = env
        self.model = model
        self.board = board
        self.group = GROUP % env.groups
        self.feed = Feed(env, groups=env.groups, first=1000)
        self.toggle = 0
        self.problems = []
        self.rows = []

    def reg(self, offset):
        return beats.group_reg(self.group, offset)

    def next_price(self):
        self.toggle ^= 1
        return BASE_PRICE + self.toggle

    async def make_live(self):
        if self.model.state(self.group) != beats.STATE_LIVE:
            await self.feed.snapshot(self.group, BOOK)
            await settle(self.env)

    async def make_sync(self):
        await self.make_live()
        await self.feed.update(self.group, *BOOK[0], snapshot=True, start=True)
        await settle(self.env)
        assert self.model.state(self.group) == beats.STATE_SYNC

    async def clear_worst(self):
        await settle(self.env)
        assert await self.env.csr_write(self.reg(beats.WORST), 0) == OKAY
        assert await self.env.group_reg(self.group, beats.WORST) == 0, "WORST not cleared"

    def grants(self, mark):
        return [cycle for cycle, group in self.env.launches[mark:] if group == self.group]

    def wait_cycles(self):
        """Cycles a waiting group of this size and equal weights can wait."""
        return bound_within([1] * self.env.groups, self.group)[1]

    def note(self, name, start, tail, worst, low, high=None):
        self.rows.append((name, tail - start, worst))
        self.env.log.info("%s: oldest arrival %d, tail %d (%d later), WORST %d, service %s", name, start, tail,
                          tail - start, worst, f"at least {low}" if high is None else f"between {low} and {high}")

    def expect_saturated(self, name, start, tail, worst):
        """Every service time of the case is at least tail - start."""
        low = tail - start
        self.note(name, start, tail, worst, low)
        assert low >= WORST_MAX, f"{name}: the case gives only {low} cycles"
        if worst != WORST_MAX:
            self.fail(f"{name}: service at least {low} cycles, WORST reads {worst:#x}, expected {WORST_MAX:#x}")

    def fail(self, text):
        self.problems.append(text)
        self.env.log.error("%s", text)


async def late_tail(bench, name, delay, snapshot=False, seq_skip=0):
    """One update whose tail is accepted delay cycles after its head, with
    nothing on s_axis in between. Returns head, tail, the group's grants
    from the head on and the change of SQUASHES."""
    env = bench.env
    squashes = await env.group_reg(bench.group, beats.SQUASHES)
    mark = len(env.launches)
    bench.feed.skip(bench.group, seq_skip)
    seq = bench.feed.next[bench.group]
    bench.feed.skip(bench.group)
    queued = await env.send_update(bench.group, 0, BID, bench.next_price(), 5, seq, snapshot=snapshot,
                                   tail_delay=delay - 1)
    await env.drain()
    head, tail = queued[0].cycle, queued[1].cycle
    assert tail - head == delay, f"{name}: tail {tail - head} cycles after the head, wanted {delay}"
    await settle(env)
    dropped = await env.group_reg(bench.group, beats.SQUASHES) - squashes
    return head, tail, bench.grants(mark), dropped


def check_relaunch(bench, name, head, tail, grants, dropped):
    """A speculating head is granted before its late tail, that launch is
    dropped at the gate, and the group is launched again after its hold."""
    early = [cycle for cycle in grants if cycle < tail]
    again = [cycle for cycle in grants if cycle >= tail + HOLD_AFTER_TAIL]
    if not early or dropped != 1 or not again:
        bench.fail(f"{name}: grants {[cycle - head for cycle in grants]} after the head, tail {tail - head}, "
                   f"{dropped} launches dropped; the case needs a dropped launch and one after the tail")
    elif again[0] - (tail + HOLD_AFTER_TAIL) > bench.wait_cycles():
        bench.fail(f"{name}: granted again {again[0] - tail} cycles after the tail")


def check_no_speculation(bench, name, head, tail, grants, dropped):
    early = [cycle for cycle in grants if cycle < tail]
    if early or dropped:
        bench.fail(f"{name}: grants {[cycle - head for cycle in early]} after a head that opens no speculation, "
                   f"{dropped} dropped")


@cocotb.test()
async def test_worst_late_tails(dut):
    env, model, board = await setup(dut, seed=321)
    bench = Bench(env, model, board)

    # Every head speculates, its launch is dropped at the gate while the
    # tail is outstanding, and the launch after the tail reflects the update
    for delay in DELAYS:
        name = f"tail {delay} cycles late"
        await bench.make_live()
        await bench.clear_worst()
        head, tail, grants, dropped = await late_tail(bench, name, delay)
        worst = await env.group_reg(bench.group, beats.WORST)
        check_relaunch(bench, name, head, tail, grants, dropped)
        if delay == UNSATURATED:
            low = tail - head
            high = tail + HOLD_AFTER_TAIL + bench.wait_cycles() + GATE_AFTER_GRANT - head
            assert high < WORST_MAX, f"{name}: the bound {high} does not leave WORST unsaturated"
            bench.note(name, head, tail, worst, low, high)
            if not low <= worst <= high:
                bench.fail(f"{name}: WORST {worst}, the service time lies between {low} and {high}")
        else:
            bench.expect_saturated(name, head, tail, worst)

    env.log.info("case, cycles from arrival to tail, WORST: %s", bench.rows)
    await check_status(env, model, [bench.group], "late tails")
    await finish(env, board)
    assert not bench.problems, f"{len(bench.problems)} problems, first: {bench.problems[0]}"


async def write_while_held(bench, name, offset, delay):
    """A head that speculates, a mask write with the value in force accepted
    offset cycles after the group's grant, and an error tail accepted delay
    cycles after the write. The launch after the tail reflects the write
    only. Returns the write's cycle, the tail's, the grants and drops."""
    env = bench.env
    addr = bench.reg(beats.BID_MASK)
    value = bench.model.cfg(bench.group)["bid_mask"]
    squashes = await env.group_reg(bench.group, beats.SQUASHES)
    mark = len(env.launches)
    pending = {}

    def on_grant(cycle, group):
        if group == bench.group and "write" not in pending:
            pending["grant"] = cycle
            pending["write"] = cocotb.start_soon(env.csr_raw(write=(addr, value), at=cycle + offset))

    env.on_launch(on_grant)
    seq = bench.feed.next[bench.group]
    head_word = beats.head(0, BID, bench.next_price(), 5)
    queued = await env.send_beats([(head_word, 0, bench.group)], gaps=[0])
    await env.wait_for(lambda: "write" in pending, limit=200, what=f"{name}: grant of the speculating head")
    env.off_launch(on_grant)
    bresp, _, _, cycles = await pending["write"]
    written = cycles["aw"]
    assert bresp == OKAY, f"{name}: mask write resp {bresp}"
    assert written == pending["grant"] + offset, f"{name}: write accepted {written - pending['grant']} after the grant"
    tail_at = written + delay
    tail_beats = await env.send_beats([(beats.tail(seq, error=True), 1, bench.group)], at=tail_at)
    await env.drain()
    tail = tail_beats[0].cycle
    assert tail == tail_at, f"{name}: error tail in {tail}, wanted {tail_at}"
    assert queued[0].cycle < pending["grant"]
    await settle(env)
    dropped = await env.group_reg(bench.group, beats.SQUASHES) - squashes
    return queued[0].cycle, written, tail, bench.grants(mark), dropped


@cocotb.test()
async def test_worst_paths(dut):
    env, model, board = await setup(dut, seed=322)
    bench = Bench(env, model, board)

    # A commit that opened no speculation (snapshot flag, no start, in LIVE)
    name = "commit without speculation"
    await bench.make_live()
    await bench.clear_worst()
    head, tail, grants, dropped = await late_tail(bench, name, SATURATED, snapshot=True)
    check_no_speculation(bench, name, head, tail, grants, dropped)
    bench.expect_saturated(name, head, tail, await env.group_reg(bench.group, beats.WORST))

    # A gap on a late tail, once speculating in LIVE and once in SYNC
    name = "gap after a speculating head"
    await bench.make_live()
    await bench.clear_worst()
    head, tail, grants, dropped = await late_tail(bench, name, SATURATED, seq_skip=2)
    assert env.packets[-1].outcome == "gap"
    check_relaunch(bench, name, head, tail, grants, dropped)
    bench.expect_saturated(name, head, tail, await env.group_reg(bench.group, beats.WORST))

    name = "gap in SYNC"
    await bench.make_sync()
    await bench.clear_worst()
    head, tail, grants, dropped = await late_tail(bench, name, SATURATED, snapshot=True, seq_skip=2)
    assert env.packets[-1].outcome == "gap"
    check_no_speculation(bench, name, head, tail, grants, dropped)
    bench.expect_saturated(name, head, tail, await env.group_reg(bench.group, beats.WORST))

    # Configuration writes whose launch waits for a late error tail: one
    # taken by the dropped launch's snapshot, one made while the group is
    # held
    for offset in (2, LATE_WRITE + 3):
        name = f"mask write {offset} cycles after the grant"
        await bench.make_live()
        await bench.clear_worst()
        head, written, tail, grants, dropped = await write_while_held(bench, name, offset, SATURATED)
        assert env.packets[-1].outcome == "error"
        check_relaunch(bench, name, head, tail, grants, dropped)
        bench.expect_saturated(name, written, tail, await env.group_reg(bench.group, beats.WORST))

    # A commit still waiting for its launch when the next head speculates,
    # whose tail is late
    name = "commit waiting, next head speculates"
    await bench.make_live()
    await bench.clear_worst()
    first = bench.feed.next[bench.group]
    bench.feed.skip(bench.group, 2)
    mark = len(env.launches)
    queued = await env.send_beats([
        (beats.head(0, BID, bench.next_price(), 5, snapshot=True), 0, bench.group),
        (beats.tail(first), 1, bench.group),
        (beats.head(0, BID, bench.next_price(), 6), 0, bench.group),
        (beats.tail(first + 1), 1, bench.group),
    ], gaps=[0, 0, 0, SATURATED - 1])
    await env.drain()
    await settle(env)
    assert [p.outcome for p in env.packets[-2:]] == ["commit", "commit"]
    head, tail = queued[2].cycle, queued[3].cycle
    assert queued[1].cycle + 1 == head and tail - head == SATURATED
    grants = bench.grants(mark)
    env.log.info("%s: grants %s after the second head", name, [cycle - head for cycle in grants])
    if not any(cycle > tail for cycle in grants):
        bench.fail(f"{name}: no grant after the late tail")
    bench.expect_saturated(name, head, tail, await env.group_reg(bench.group, beats.WORST))

    env.log.info("case, cycles from arrival to tail, WORST: %s", bench.rows)
    await check_status(env, model, [bench.group], "paths")
    await finish(env, board)
    assert not bench.problems, f"{len(bench.problems)} problems, first: {bench.problems[0]}"
