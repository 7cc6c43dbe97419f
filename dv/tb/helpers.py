# Shared pieces of the top-level tests

import random

from model.engine import EngineModel

from tb import beats
from tb.env import AdmEnv
from tb.scoreboard import Scoreboard

INSTANCE_ID = 5


def design_groups(dut, default=16):
    try:
        return int(dut.GROUPS.value)
    except (AttributeError, ValueError, TypeError):
        return default


async def setup(dut, seed, groups=None, scoreboard=True, reset_cycles=4):
    """Start the bench with a model fed in acceptance order and, unless told
    otherwise, a scoreboard on every quote."""
    if groups is None:
        groups = design_groups(dut)
    env = AdmEnv(dut, groups=groups, instance_id=INSTANCE_ID)
    model = EngineModel(groups=groups)
    board = Scoreboard(model, groups=groups, instance=INSTANCE_ID, log=dut._log)

    def feed(packet):
        if packet.lone:
            packet.outcome = model.lone_tail(packet.group)
            return
        delay = packet.tail_cycle - packet.head_cycle - 1 if packet.tail_cycle >= 0 else 0
        packet.outcome = board.apply_update(tail_delay=delay, **packet.model_args())

    env.on_packet(feed)
    if scoreboard:
        env.on_quote(board.on_quote)

    def forget():
        model.reset()
        board.reset()

    env.on_reset(forget)
    await env.start(seed=seed, reset_cycles=reset_cycles)
    return env, model, board


class Feed:
    """Per-group sequence numbers for well-formed traffic."""

    def __init__(self, env, groups=16, first=1):
        self.env = env
        self.next = [first] * groups

    async def update(self, group, instr, side, price, qty, seq=None, **kwargs):
        if seq is None:
            seq = self.next[group]
            self.next[group] = (seq + 1) & beats.MASK32
        await self.env.send_update(group, instr, side, price, qty, seq, **kwargs)
        return seq

    async def snapshot(self, group, quotes, complete=True, tail_delay=0):
        """Send quotes [(instr, side, price, qty), ...] as one snapshot."""
        last = len(quotes) - 1
        for index, (instr, side, price, qty) in enumerate(quotes):
            await self.update(
                group,
                instr,
                side,
                price,
                qty,
                snapshot=True,
                start=index == 0,
                end=complete and index == last,
                tail_delay=tail_delay,
            )

    def skip(self, group, count=1):
        self.next[group] = (self.next[group] + count) & beats.MASK32


def fair_prices(rng, base=100000):
    return [base - 40 * k + rng.randint(-5, 5) for k in range(beats.OUTRIGHTS)]


def full_book(rng, fair=None, instruments=None, width=3):
    """A consistent direct book: every bid below its ask, spreads near the
    difference of their outrights."""
    if fair is None:
        fair = fair_prices(rng)
    quotes = []
    for instr in instruments if instruments is not None else range(beats.INSTRUMENTS):
        legs = beats.instr_legs(instr)
        mid = fair[legs[0]] if len(legs) == 1 else fair[legs[0]] - fair[legs[1]]
        quotes.append((instr, beats.BID, mid - rng.randint(1, width), rng.randint(1, 500)))
        quotes.append((instr, beats.ASK, mid + rng.randint(1, width), rng.randint(1, 500)))
    return quotes


async def status_mismatches(env, model, groups):
    """Compare STATE, EXPECTED, LAST and the drop counters with the model."""
    problems = []
    for group in groups:
        observed = {
            "STATE": await env.group_reg(group, beats.STATE),
            "EXPECTED": await env.group_reg(group, beats.EXPECTED),
            "LAST": await env.group_reg(group, beats.LAST),
        }
        expected = {
            "STATE": model.state(group),
            "EXPECTED": model.expected(group),
            "LAST": model.last(group),
        }
        for cause, name in beats.CAUSE_REGS.items():
            observed[name] = await env.group_reg(group, beats.GROUP_REGS[name][0])
            expected[name] = model.counter(group, cause)
        for name, value in expected.items():
            if observed[name] != value:
                problems.append(f"group {group} {name}: read {observed[name]:#x}, expected {value:#x}")
    value, resp = await env.csr_read(beats.REG_UNROUTED)
    if value != model.unrouted_count():
        problems.append(f"UNROUTED: read {value}, expected {model.unrouted_count()}")
    return problems


async def timed_access(env, at, write=None, read=None, read_at=None, resp=beats.RESP_OKAY):
    """One register access offered in cycle at (the read in read_at when
    given). Checks that it is accepted in that cycle and answered one cycle
    later (B) or two cycles later (R), and returns the read data."""
    bresp, rdata, rresp, cycles = await env.csr_raw(write=write, read=read, write_at=at,
                                                    read_at=at if read_at is None else read_at)
    if write is not None:
        assert cycles.get("aw") == at and cycles.get("w") == at, f"write offered in {at}, handshakes {cycles}"
        assert cycles.get("b") == at + 1, f"write accepted in {at}, B in {cycles.get('b')}"
        assert bresp == resp, f"write {write[0]:#05x}: resp {bresp}"
    if read is not None:
        offered = at if read_at is None else read_at
        assert cycles.get("ar") == offered, f"read offered in {offered}, handshakes {cycles}"
        assert cycles.get("r") == offered + 2, f"read accepted in {offered}, R in {cycles.get('r')}"
        assert rresp == resp, f"read {read:#05x}: resp {rresp}"
    return rdata


async def check_status(env, model, groups, where=""):
    problems = await status_mismatches(env, model, groups)
    for text in problems:
        env.log.error("%s %s", where, text)
    assert not problems, f"{where}: {len(problems)} status mismatches, first: {problems[0]}"


async def finish(env, board, quiet=300):
    """Quiesce, then check the final state and the port rules."""
    await env.wait_quiet(quiet)
    env.log.info("%d packets, %d launches, %d quotes (%d deletes)",
                 len(env.packets), len(env.launches), board.received, board.deletes)
    board.check_final()
    env.check()


def serial_ge(a, b):
    return ((a - b) & beats.MASK32) >> 31 == 0


def first_reflecting(env, group, seq, after_cycle):
    """First quote of the group accepted after the cycle whose stamp is at or
    after the sequence."""
    for quote in env.quotes:
        if quote.group == group and quote.cycle > after_cycle and serial_ge(quote.stamp, seq):
            return quote
    return None


async def write_cfg(env, model, board, group, count=None, genlim=None, weight=None, bid_mask=None, ask_mask=None):
    """Write the group's configuration, widening the scoreboard's window so
    quotes of either setting are accepted until close_window."""
    old = model.cfg(group)
    new = dict(old)
    for name, value in (("count", count), ("genlim", genlim), ("weight", weight),
                        ("bid_mask", bid_mask), ("ask_mask", ask_mask)):
        if value is not None:
            new[name] = value
    board.reconfig_window(group, [old, new])
    responses = []
    if count is not None or genlim is not None or weight is not None:
        word = beats.cfg_word(new["count"], new["genlim"], new["weight"])
        responses.append(await env.csr_write(beats.group_reg(group, beats.CFG), word))
    if bid_mask is not None:
        responses.append(await env.csr_write(beats.group_reg(group, beats.BID_MASK), bid_mask))
    if ask_mask is not None:
        responses.append(await env.csr_write(beats.group_reg(group, beats.ASK_MASK), ask_mask))
    model.configure(group, **new)
    return responses


def new_rng(seed):
    return random.Random(seed)


# Service bound of the scheduler

SLOT_CYCLES = 6


def ceil_div(a, b):
    return -(-a // b)


def passed_within(weights, group):
    """D, the other groups' positions the walk can pass within one calendar."""
    total = sum(weights)
    weight = weights[group]
    return min(total - weight, ceil_div(2 * total, weight) - 2)


def passed_switch(old, new, group):
    """D for a wait in which the calendar changes from old to new."""
    return sum(old) // old[group] + ceil_div(sum(new), new[group]) - 2


def bound_within(weights, group):
    """Other grants and cycles a waiting group can see within one calendar."""
    d = passed_within(weights, group)
    return d + 2, SLOT_CYCLES * (d + 3)


def bound_switch(old, new, group):
    """The same for a wait in which the calendar changes from old to new."""
    d = passed_switch(old, new, group)
    return d + 2, SLOT_CYCLES * (d + 3)
