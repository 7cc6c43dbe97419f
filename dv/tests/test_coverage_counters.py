# Counter clears that meet a launch passing the commit gate

import cocotb

from tb import beats
from tb.helpers import Feed, finish, full_book, new_rng, setup

OKAY = beats.RESP_OKAY

# Clear offsets from the update's head, wide enough to start before the grant
# and end well after the gate
OFFSETS = range(0, 36)

# A launch passes the gate 16 cycles after its grant. A clear accepted in
# that cycle meets the new worst time and must apply first.
GATE_PASS = 16

# A lone update on an idle engine reaches the gate well inside the idle
# latency target
IDLE_LATENCY = 32


@cocotb.test()
async def test_worst_clear_meets_pass(dut):
    """Sweep a WORST clear across one idle launch. A clear up to and in the
    cycle of the pass leaves the launch's service time, a later one leaves 0."""
    env, model, board = await setup(dut, seed=31)
    rng = new_rng(31)
    feed = Feed(env, first=500)
    group = 6
    book = full_book(rng)
    await feed.snapshot(group, book)
    await env.drain()
    await env.wait_quiet(100)

    worst_addr = beats.group_reg(group, beats.WORST)
    instr, side, price, qty = book[0]
    outcomes = []
    for offset in OFFSETS:
        assert await env.csr_write(worst_addr, 0) == OKAY
        await env.wait_quiet(30)

        start = env.cycle
        mark = len(env.launches)
        clear = cocotb.start_soon(env.csr_raw(write=(worst_addr, rng.getrandbits(32)), at=start + offset))
        await feed.update(group, instr, side, price, 1 + offset)
        bresp, _, _, cycles = await clear
        await env.drain()
        await env.wait_quiet(60)

        assert bresp == OKAY, f"offset {offset}: clear answered {bresp}"
        grants = [cycle for cycle, granted in env.launches[mark:] if granted == group]
        assert len(grants) == 1, f"offset {offset}: {len(grants)} launches of group {group}"
        accepted = max(cycles["aw"], cycles["w"])
        worst = await env.group_reg(group, beats.WORST)
        assert worst < IDLE_LATENCY, f"offset {offset}: WORST {worst}"
        outcomes.append((accepted - grants[0], worst))

    kept = sorted(after for after, worst in outcomes if worst)
    cleared = sorted(after for after, worst in outcomes if not worst)
    env.log.info("clear accepted relative to the grant: time kept %s, cleared %s", kept, cleared)
    assert kept and cleared, "the sweep did not straddle the pass"
    assert kept[-1] < cleared[0], "no single cycle separates kept and cleared service times"
    assert cleared[0] == kept[-1] + 1, "the sweep skipped the cycle of the pass"
    assert kept[-1] == GATE_PASS, (
        f"a clear {kept[-1] + 1} cycles after the grant was the first to win, want {GATE_PASS + 1}")

    await finish(env, board)
