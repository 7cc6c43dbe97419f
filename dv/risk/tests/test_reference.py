# Reference feed: group state, gaps, snapshots, framing and the T + 1 distance

import cocotb

from risk import beats
from risk.beats import BUY, NEW, SELL
from risk.env import cycles, open_env

BID = 0
ASK = 1


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def verdict(handle):
    return "order" if handle.result == "order" else beats.REASONS[handle.reason]


class Orders:
    """NEWs of one group on slots that no earlier order has used."""

    def __init__(self, env, group, first_slot=0):
        self.env = env
        self.group = group
        self.slot = first_slot

    def send(self, instr, side, price, at=None):
        self.slot += 1
        return self.env.send_order(NEW, self.slot, self.group, instr, side, price, 1, at=at)

    async def expect(self, instr, side, price, want):
        handle = await outcome(self.send(instr, side, price))
        assert verdict(handle) == want, \
            f"{handle.fields}: the model gives {verdict(handle)}, the case needs {want}"


async def taken(tail):
    await tail.done.wait()
    return tail.edge


async def state_is(env, group, state):
    value = await env.read_reg(beats.group_reg(group, beats.G_REF_STATE), check=True)
    assert value == state, f"group {group} feed state {value}, the case needs {state}"


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_gap_and_snapshot(dut):
    """A gap makes one group STALE without touching the other, and a snapshot
    rebuilds it from an empty book."""
    env = await open_env(dut, seed=81, emulator=False)
    required, optional = 3, 4
    await env.configure_group(required, band=2, ref_required=1)
    await env.configure_group(optional, band=2)
    strict, loose = Orders(env, required), Orders(env, optional, 300)

    for group in (required, optional):
        await taken(env.send_snapshot(group, [(0, BID, 100, 5), (0, ASK, 104, 5), (2, ASK, 50, 1)]))
    await state_is(env, required, beats.REF_LIVE)
    await strict.expect(0, BUY, 106, "order")
    await strict.expect(0, BUY, 107, "COLLAR")
    await strict.expect(1, BUY, 0, "NO_REF")
    await loose.expect(0, SELL, 97, "COLLAR")
    await loose.expect(1, BUY, 1 << 30, "order")

    # Sequence 4 is lost on the required group
    env.next_seq(required)
    await taken(env.send_quote(required, 0, ASK, 200, 5))
    await state_is(env, required, beats.REF_STALE)
    await strict.expect(0, BUY, 106, "NO_REF")
    await strict.expect(2, SELL, 48, "NO_REF")
    await loose.expect(0, BUY, 107, "COLLAR")
    await loose.expect(0, BUY, 106, "order")

    # Updates in sequence after the gap are dropped while STALE
    await taken(env.send_quote(required, 0, ASK, 200, 5))
    await strict.expect(0, BUY, 106, "NO_REF")

    # On the optional group a gap drops the collar
    env.next_seq(optional)
    await taken(env.send_quote(optional, 0, ASK, 200, 5))
    await state_is(env, optional, beats.REF_STALE)
    await loose.expect(0, BUY, (1 << 31) - 1, "order")

    # A snapshot start clears the book, and SYNC still has no reference
    seq = env.next_seq(required)
    await taken(env.send_ref(required, 2, BID, 40, 3, seq, snapshot=True, start=True))
    await state_is(env, required, beats.REF_SYNC)
    await strict.expect(2, BUY, 40, "NO_REF")
    seq = env.next_seq(required)
    await taken(env.send_ref(required, 5, ASK, 7, 3, seq, snapshot=True))
    seq = env.next_seq(required)
    await taken(env.send_ref(required, 5, BID, 6, 3, seq, snapshot=True, end=True))
    await state_is(env, required, beats.REF_LIVE)
    await strict.expect(2, BUY, 43, "COLLAR")
    await strict.expect(2, BUY, 42, "order")
    await strict.expect(0, BUY, 106, "NO_REF")
    await strict.expect(5, SELL, 4, "order")
    await strict.expect(5, SELL, 3, "COLLAR")

    # A snapshot broken by a gap is ignored until the next one starts
    seq = env.next_seq(required)
    await taken(env.send_ref(required, 0, ASK, 300, 1, seq, snapshot=True, start=True))
    env.next_seq(required)
    seq = env.next_seq(required)
    await taken(env.send_ref(required, 1, ASK, 300, 1, seq, snapshot=True, end=True))
    await state_is(env, required, beats.REF_STALE)
    await strict.expect(1, BUY, 300, "NO_REF")
    await taken(env.send_snapshot(required, [(1, ASK, 10, 1)]))
    await strict.expect(1, BUY, 12, "order")
    await strict.expect(1, BUY, 13, "COLLAR")
    await strict.expect(0, BUY, 300, "NO_REF")

    await env.quiesce()
    await env.check_state(groups=[required, optional])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_tail_plus_one(dut):
    """Orders offered at the tail's edge T and at T + 1: only the second sees
    the update."""
    env = await open_env(dut, seed=82, emulator=False)
    group, instr = 6, beats.spread(0, 4)
    await env.configure_group(group, band=0, ref_required=1)
    orders = Orders(env, group)
    await taken(env.send_snapshot(group, [(instr, ASK, 100, 1)]))

    async def race(send_update, price, before, after):
        start = env.edge + 6
        tail = send_update(start)
        first = orders.send(instr, BUY, price, at=start + 1)
        second = orders.send(instr, BUY, price)
        tail_edge = await taken(tail)
        await outcome(first)
        await outcome(second)
        assert (first.edge, second.edge) == (tail_edge, tail_edge + 1), \
            f"orders taken at {first.edge} and {second.edge}, the tail at {tail_edge}"
        assert (verdict(first), verdict(second)) == (before, after), \
            f"the model gives {verdict(first)} and {verdict(second)}, the case needs {before} and {after}"

    def quote(side, price, qty):
        return lambda at: env.send_ref(group, instr, side, price, qty, env.next_seq(group), at=at)

    # A raised ask, a lowered one, a removed one, the bid taking over
    await race(quote(ASK, 101, 1), 101, "COLLAR", "order")
    await race(quote(ASK, 100, 1), 101, "order", "COLLAR")
    await race(quote(BID, 120, 1), 120, "COLLAR", "COLLAR")
    await race(quote(ASK, 0, 0), 120, "COLLAR", "order")
    await race(quote(BID, 0, 0), 120, "order", "NO_REF")
    await race(quote(ASK, 90, 2), 90, "NO_REF", "order")

    # A gap and a snapshot start, each seen from T + 1 on
    def gap(at):
        env.next_seq(group)
        return quote(ASK, 95, 1)(at)

    def snapshot_start(at):
        return env.send_ref(group, instr, ASK, 95, 1, env.next_seq(group), snapshot=True,
                            start=True, end=True, at=at)

    await race(gap, 90, "order", "NO_REF")
    await race(snapshot_start, 95, "NO_REF", "order")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_framing(dut):
    """Broken packets change no quote and count as drops of their group."""
    env = await open_env(dut, seed=83, emulator=False)
    group, other = 8, 9
    await env.configure_group(group, band=0, ref_required=1)
    await env.configure_group(other, band=0)
    orders = Orders(env, group)
    await taken(env.send_snapshot(group, [(3, ASK, 100, 1)]))
    await taken(env.send_snapshot(other, [(3, ASK, 100, 1)]))

    def head(price, instr=3):
        return beats.ref_head(instr, ASK, price, 1)

    async def feed(*items):
        last = None
        for tdata, tlast, tdest in items:
            last = env.send_ref_beat(tdata, tlast, tdest)
        await last.done.wait()
        await env.wait_cycles(3)

    # A lone tail, a head broken by the next head, a TDEST change, an
    # instrument above 20 and an upstream error
    seq = env.ref_seq[group] + 1
    await feed((beats.ref_tail(seq), 1, group))
    await feed((head(200), 0, group), (head(201), 0, group), (beats.ref_tail(seq), 1, other))
    await feed((head(202, instr=21), 0, group), (beats.ref_tail(seq), 1, group))
    await feed((head(203), 0, group), (beats.ref_tail(seq, error=True), 1, group))
    await orders.expect(3, BUY, 101, "COLLAR")
    await orders.expect(3, BUY, 100, "order")
    await state_is(env, group, beats.REF_LIVE)

    # The next update in sequence still applies
    env.ref_seq[group] = seq
    await feed((head(150), 0, group), (beats.ref_tail(seq), 1, group))
    await orders.expect(3, BUY, 151, "COLLAR")
    await orders.expect(3, BUY, 150, "order")

    # A tail of the wrong group ends the other group's packet as malformed
    other_seq = env.next_seq(other)
    await feed((head(300), 0, other), (beats.ref_tail(seq + 1), 1, group),
               (head(301), 0, other), (beats.ref_tail(other_seq), 1, other))
    other_orders = Orders(env, other, 500)
    await other_orders.expect(3, BUY, 301, "order")
    await other_orders.expect(3, BUY, 302, "COLLAR")
    await state_is(env, group, beats.REF_LIVE)
    await env.quiesce()
    await env.check_state(groups=[group, other])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_feed_under_order_traffic(dut):
    """Random updates, gaps and snapshots on two groups while orders on those
    groups arrive every cycle, each checked against the reference it sees."""
    env = await open_env(dut, seed=84, emulator=False)
    rng = env.rng
    groups = (10, 11)
    for group in groups:
        await env.configure_group(group, band=3, ref_required=group & 1)
        await taken(env.send_snapshot(group, [(1, BID, 50, 1), (1, ASK, 52, 1)]))
    sent = []
    slots = iter(range(1024))
    total = 1000
    feed = [None]

    def keep_orders_coming(edge):
        if len(sent) < total and env.pending_orders() < 2:
            sent.append(env.send_order(NEW, next(slots), rng.choice(groups), 1, rng.randrange(2),
                                       rng.randrange(40, 62), 1))

    def keep_feed_coming(edge):
        if len(sent) >= total or (feed[0] is not None and not feed[0].done.is_set()):
            return
        group = rng.choice(groups)
        draw = rng.random()
        if draw < 0.04:
            env.next_seq(group)
        if 0.04 <= draw < 0.1:
            feed[0] = env.send_snapshot(group, [(1, side, rng.randrange(45, 58), rng.randrange(2))
                                                for side in (BID, ASK)])
        else:
            feed[0] = env.send_quote(group, 1, rng.randrange(2), rng.randrange(45, 58),
                                     rng.randrange(3))

    env.on_edge(keep_orders_coming)
    env.on_edge(keep_feed_coming)
    await env.wait_for(lambda: len(sent) >= total and env.pending_orders() == 0, 20000,
                       "orders sent")
    await env.quiesce()
    verdicts = [verdict(handle) for handle in sent]
    for name in ("order", "COLLAR", "NO_REF"):
        assert verdicts.count(name) > 20, f"only {verdicts.count(name)} of {name}"
    await env.check_state(groups=list(groups))
    env.finish()
