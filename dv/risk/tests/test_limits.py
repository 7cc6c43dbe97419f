# Position limits under lowered limits, shared legs and back-to-back orders

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE, REPLACE_REJECTED, REPLACED, SELL
from risk.env import cycles, open_env


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def verdict(handle):
    return "order" if handle.result == "order" else beats.REASONS[handle.reason]


async def order(env, op, slot, group, instr, side, qty, want, price=0):
    handle = await outcome(env.send_order(op, slot, group, instr, side, price, qty))
    assert verdict(handle) == want, \
        f"{handle.fields}: the model gives {verdict(handle)}, the case needs {want}"
    return handle


async def report(env, typ, slot, group, instr, side, qty=0, done=False):
    return await outcome(env.send_report(typ, slot, group, instr, side, qty, done))


async def lowered_limit_case(env, group, instr, side, limit_offset):
    """Slot 3 holds 80 against a limit of 100, and the limit drops to 50."""
    limit = beats.group_reg(group, limit_offset)
    await env.write_reg(limit, 100)
    await order(env, NEW, 3, group, instr, side, 80, "order", price=10)
    await env.write_reg(limit, 50)

    # Replaces down, price-only replaces and cancels all lower risk
    await order(env, REPLACE, 3, group, instr, side, 40, "order", price=9)
    await order(env, CANCEL, 3, 0, 0, 0, 0, "order")
    await report(env, REPLACED, 3, group, instr, side)
    await order(env, REPLACE, 3, group, instr, side, 40, "order", price=8)
    await report(env, REPLACE_REJECTED, 3, group, instr, side)
    await order(env, REPLACE, 3, group, instr, side, 40, "order", price=7)
    await report(env, REPLACED, 3, group, instr, side)
    await order(env, NEW, 4, group, instr, side, 11, "POSITION")

    # A rise of 20 on 40 passes 50, a rise of 10 reaches it
    await order(env, REPLACE, 3, group, instr, side, 60, "POSITION")
    await order(env, REPLACE, 3, group, instr, side, 50, "order")
    await order(env, CANCEL, 3, group, instr, side, 0, "order")
    await report(env, OUT, 3, group, instr, side)
    await report(env, REPLACED, 3, group, instr, side)
    await env.quiesce()
    await env.check_state(groups=[group])


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_lowered_limit(dut):
    env = await open_env(dut, seed=41, emulator=False)
    await lowered_limit_case(env, 2, 4, BUY, beats.G_LONG)
    await lowered_limit_case(env, 3, 1, SELL, beats.G_SHORT)
    await lowered_limit_case(env, 4, beats.spread(0, 2), BUY, beats.G_SHORT)
    await lowered_limit_case(env, 5, beats.spread(3, 5), SELL, beats.G_LONG)
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_replace_after_overfill(dut):
    """An overfill leaves the position above the limit, and a replace down of
    another order on that leg still passes."""
    env = await open_env(dut, seed=42, emulator=False)
    group, instr = 6, 2
    await env.configure_group(group, long=100, short=100)
    await order(env, NEW, 0, group, instr, BUY, 60, "order")
    await order(env, NEW, 1, group, instr, BUY, 40, "order")
    await report(env, FILL, 0, group, instr, BUY, 90)
    await order(env, REPLACE, 1, group, instr, BUY, 20, "order", price=3)
    await order(env, REPLACE, 0, group, instr, BUY, 1, "POSITION")
    await order(env, NEW, 2, group, instr, SELL, 100, "order")
    await report(env, OUT, 0, group, instr, BUY)
    await report(env, REPLACED, 1, group, instr, BUY)
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_back_to_back_on_one_leg(dut):
    """Orders on one leg in consecutive cycles, where each fits only if the
    one before it was rejected, or only if it passed and was filled."""
    env = await open_env(dut, seed=43, emulator=False)
    group, instr = 7, 5
    await env.configure_group(group, long=100, short=100, max_qty=60, band=10)
    await env.send_snapshot(group, [(instr, 1, 1000, 1)]).done.wait()
    await env.wait_cycles(4)

    # qty, price and what the case needs
    sequence = [
        (61, 1000, "MAX_QTY"),
        (50, 1000, "order"),
        (60, 1011, "COLLAR"),
        (50, 1010, "order"),
        (1, 1000, "POSITION"),
    ]
    handles = [env.send_order(NEW, slot, group, instr, BUY, price, qty)
               for slot, (qty, price, _) in enumerate(sequence)]
    for handle, (_, _, want) in zip(handles, sequence):
        await outcome(handle)
        assert verdict(handle) == want, f"{handle.fields}: the model gives {verdict(handle)}"
    edges = [handle.edge for handle in handles]
    assert edges == list(range(edges[0], edges[0] + len(edges))), f"not back to back: {edges}"

    # Rejected orders at the limit, each followed at once by one that fits
    for slot in (1, 3):
        await report(env, OUT, slot, group, instr, BUY)
    await order(env, NEW, 10, group, instr, BUY, 40, "order")
    sequence = [
        (61, "MAX_QTY"), (60, "order"), (1, "POSITION"),
        (60, "POSITION"), (0, "ZERO_QTY"), (0, "ZERO_QTY"),
    ]
    handles = [env.send_order(NEW, 11 + index, group, instr, BUY, 1000, qty)
               for index, (qty, _) in enumerate(sequence)]
    for handle, (_, want) in zip(handles, sequence):
        await outcome(handle)
        assert verdict(handle) == want, f"{handle.fields}: the model gives {verdict(handle)}"

    # A report one cycle ahead of an order that fits only after it. The OUT
    # releases 60 of B, and the buy fill of 60 makes room on the short side.
    await order(env, NEW, 22, group, instr, SELL, 50, "order", price=1000)
    await order(env, NEW, 23, group, instr, SELL, 40, "order", price=1000)
    cases = [((OUT, 12, 0), (20, BUY)), ((FILL, 20, 60), (21, SELL))]
    for (kind, slot, qty), (new_slot, side) in cases:
        start = env.edge + 6
        env.send_report(kind, slot, group, instr, BUY, qty, True, at=start)
        handle = env.send_order(NEW, new_slot, group, instr, side, 1000, 60, at=start + 1)
        await outcome(handle)
        assert handle.edge == start + 1, f"order taken at {handle.edge}, offered for {start + 1}"
        assert verdict(handle) == "order", f"{handle.fields}: the model gives {verdict(handle)}"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(120000), timeout_unit="ns")
async def test_full_rate_near_limits(dut):
    """Random orders at one per cycle on three legs held near their limits,
    with order entry answering, so that most decisions hang on the ones just
    ahead of them."""
    env = await open_env(dut, seed=44, emulator=True)
    rng = env.rng
    group, slots, total = 9, 400, 15000
    await env.configure_group(group, long=300, short=250, max_qty=120)
    env.emulator.delay = (1, 12)
    instruments = [1, 2, beats.spread(1, 2), beats.spread(0, 1)]
    sent = []

    # Slots are picked from the model's present state, which only steers
    # the stimulus towards slots that are free or open
    def pick(state):
        for _ in range(8):
            slot = rng.randrange(slots)
            if env.model.slot_state(slot, env.edge)[0] == state:
                return slot
        return slot

    def keep_orders_coming(edge):
        if len(sent) >= total or env.pending_orders() > 1:
            return
        draw = rng.random()
        if draw < 0.08:
            op, slot = CANCEL, rng.randrange(slots)
        elif draw < 0.25:
            op, slot = REPLACE, pick("OPEN")
        else:
            op, slot = NEW, pick("FREE")
        instr, side = rng.choice(instruments), rng.randrange(2)
        if op == REPLACE:
            entry = env.model.slot[slot]
            instr, side = entry.instr, entry.side
        sent.append(env.send_order(op, slot, group, instr, side, rng.randrange(-100, 100),
                                   rng.randrange(1, 130)))

    env.on_edge(keep_orders_coming)
    await env.wait_for(lambda: len(sent) >= total and env.pending_orders() == 0, 60000,
                       "orders sent")
    await env.quiesce(max_cycles=40000)
    verdicts = [verdict(handle) for handle in sent]
    for name in ("order", "POSITION", "MAX_QTY"):
        assert verdicts.count(name) > 50, f"only {verdicts.count(name)} of {name}"
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_buy_and_sell_on_one_leg(dut):
    env = await open_env(dut, seed=45, emulator=False)
    group, instr = 10, 3
    await env.configure_group(group, long=100, short=100)
    await order(env, NEW, 0, group, instr, BUY, 100, "order")
    await order(env, NEW, 1, group, instr, SELL, 100, "order")
    await order(env, NEW, 2, group, instr, BUY, 1, "POSITION")
    await order(env, NEW, 2, group, instr, SELL, 1, "POSITION")

    # A buy fill of 40: p = 40, B = 60, so the short side has room for 40
    await report(env, FILL, 0, group, instr, BUY, 40)
    await order(env, NEW, 2, group, instr, BUY, 1, "POSITION")
    await order(env, NEW, 2, group, instr, SELL, 41, "POSITION")
    await order(env, NEW, 2, group, instr, SELL, 40, "order")

    # A sell fill of 100 on slot 1: p = -60, S = 40
    await report(env, FILL, 1, group, instr, SELL, 100, True)
    await order(env, NEW, 3, group, instr, BUY, 101, "POSITION")
    await order(env, NEW, 3, group, instr, BUY, 100, "order")
    await order(env, NEW, 4, group, instr, SELL, 1, "POSITION")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_spread_and_outright_share_a_leg(dut):
    env = await open_env(dut, seed=46, emulator=False)
    group = 11
    spread = beats.spread(2, 5)
    await env.configure_group(group, long=100, short=80)

    # Buying the spread buys 2 and sells 5
    await order(env, NEW, 0, group, spread, BUY, 50, "order")
    await order(env, NEW, 1, group, 2, BUY, 51, "POSITION")
    await order(env, NEW, 1, group, 2, BUY, 50, "order")
    await order(env, NEW, 2, group, 5, SELL, 31, "POSITION")
    await order(env, NEW, 2, group, 5, SELL, 30, "order")
    await order(env, NEW, 3, group, spread, BUY, 1, "POSITION")

    # Selling it sells 2 and buys 5
    await order(env, NEW, 3, group, spread, SELL, 80, "order")
    await order(env, NEW, 4, group, 2, SELL, 1, "POSITION")
    await order(env, NEW, 4, group, 5, BUY, 20, "order")
    await order(env, NEW, 5, group, 5, BUY, 1, "POSITION")

    # A spread fill moves both legs
    await report(env, FILL, 0, group, spread, BUY, 50, True)
    await order(env, NEW, 5, group, 5, SELL, 1, "POSITION")
    await order(env, NEW, 5, group, 5, BUY, 50, "order")
    await order(env, NEW, 6, group, 2, BUY, 1, "POSITION")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()
