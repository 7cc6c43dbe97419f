# Order life cycles, closing slots, slot reuse and same-slot races

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE, REPLACE_REJECTED, REPLACED, SELL
from risk.env import cycles, open_env


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


async def order(env, op, slot, group, instr, side, qty, price=1000, expect=None):
    handle = await outcome(env.send_order(op, slot, group, instr, side, price, qty))
    if expect is not None:
        got = handle.result if handle.result == "order" else beats.REASONS[handle.reason]
        assert got == expect, f"{handle.fields}: model gives {got}, the case needs {expect}"
    return handle


async def report(env, typ, slot, group, instr, side, qty=0, done=False, flags=None):
    handle = await outcome(env.send_report(typ, slot, group, instr, side, qty, done))
    if flags is not None:
        got = handle.flags
        assert got == flags, f"{handle.fields}: model flags {got:#x}, the case needs {flags:#x}"
    return handle


RELEASE = beats.FLAG_RELEASE >> 27
UNEXPECTED = beats.FLAG_UNEXPECTED >> 27
OVERFILL = beats.FLAG_OVERFILL >> 27


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_replace_up_and_down(dut):
    env = await open_env(dut, seed=11, emulator=False)
    group, slot, side = 2, 5, BUY
    instr = beats.spread(1, 3)

    steps = [
        ("order", NEW, 10, "order"),
        ("order", REPLACE, 20, "order"),
        ("report", FILL, 3, 0),
        ("report", REPLACED, 0, 0),
        ("order", REPLACE, 5, "order"),
        ("report", FILL, 4, 0),
        ("report", REPLACED, 0, 0),
        ("order", REPLACE, 30, "order"),
        ("report", REPLACE_REJECTED, 0, 0),
        ("order", REPLACE, 6, "order"),
        ("report", FILL, 2, 0),
        ("report", REPLACED, 0, 0),
        ("order", REPLACE, 4, "order"),
        ("report", REPLACE_REJECTED, 0, 0),
        ("report", FILL, 4, RELEASE),
    ]
    for index, (kind, code, qty, expect) in enumerate(steps):
        if kind == "order":
            await order(env, code, slot, group, instr, side, qty, price=900 + index, expect=expect)
        else:
            done = expect == RELEASE
            await report(env, code, slot, group, instr, side, qty, done, flags=expect)
        await env.check_state(groups=[group])

    assert env.model.slot_state(slot, env.edge)[0] == "FREE"
    await env.quiesce()
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_closing_slot(dut):
    """A done fill or an OUT with a replace pending leaves the slot closing
    until the one answer to the replace arrives."""
    env = await open_env(dut, seed=12, emulator=False)
    group, instr, side = 4, 2, SELL
    slot = 7
    for ending in ("done fill", "out"):
        for answer in (REPLACED, REPLACE_REJECTED):
            await order(env, NEW, slot, group, instr, side, 10, expect="order")
            await order(env, REPLACE, slot, group, instr, side, 20, expect="order")
            if ending == "done fill":
                await report(env, FILL, slot, group, instr, side, 10, True, flags=0)
            else:
                await report(env, OUT, slot, group, instr, side, flags=0)
            assert env.model.slot_state(slot, env.edge)[0] == "CLOSING"
            await env.check_state(groups=[group])

            # Closed to new orders
            await order(env, NEW, slot, group, instr, side, 5, expect="SLOT_BUSY")
            await order(env, REPLACE, slot, group, instr, side, 5, expect="NOT_OPEN")
            await order(env, CANCEL, slot, group, instr, side, 0, expect="order")
            await report(env, FILL, slot, group, instr, side, 3, flags=OVERFILL)
            await report(env, OUT, slot, group, instr, side, flags=UNEXPECTED)

            await report(env, answer, slot, group, instr, side, flags=RELEASE)
            await report(env, answer, slot, group, instr, side, flags=UNEXPECTED)
            await env.check_state(groups=[group])

            # Reuse with a replace pending
            await order(env, NEW, slot, group, instr, side, 30, expect="order")
            await order(env, REPLACE, slot, group, instr, side, 50, expect="order")
            await report(env, REPLACED, slot, group, instr, side, flags=0)
            await report(env, OUT, slot, group, instr, side, flags=RELEASE)
            await env.check_state(groups=[group])
    await env.quiesce()
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_reuse_at_full_rate(dut):
    """Each slot is named by a new NEW the moment its release leaves
    m_axis_exec, while orders are offered in every cycle."""
    env = await open_env(dut, seed=13, emulator=False)
    rng = env.rng
    group = 1
    slots = list(range(64))
    rounds = {slot: 0 for slot in slots}
    live = {}
    reuse = []
    spare = iter(range(512, 1024))

    def keep_orders_coming(edge):
        # A cancel of an unknown slot always passes, so it fills the cycle
        if env.pending_orders() == 0:
            env.send_order(CANCEL, next(spare), group, 0, BUY, 0, 0)

    def on_exec(edge, word):
        fields = beats.decode_report(word)
        if not fields.flags & RELEASE or fields.slot not in rounds:
            return
        live.pop(fields.slot, None)
        if rounds[fields.slot] < 3:
            rounds[fields.slot] += 1
            qty = rng.randint(1, 50)
            live[fields.slot] = (fields.instr, fields.side, qty)
            reuse.append(env.send_order(NEW, fields.slot, group, fields.instr, fields.side, 100, qty))

    for slot in slots:
        live[slot] = (slot % beats.INSTRUMENTS, slot & 1, 20)
        await outcome(env.send_order(NEW, slot, group, *live[slot][:2], 100, 20))
    env.on_edge(keep_orders_coming)
    env.on_output("exec", on_exec)

    # Done fill sweeps
    for round_number in range(4):
        for slot, (instr, side, qty) in list(live.items()):
            env.send_report(FILL, slot, group, instr, side, qty, True)
        await env.wait_for(lambda: env.pending_reports() == 0, 20000, "report sweep")
        await env.wait_cycles(40)

    env._callbacks["edge"].remove(keep_orders_coming)
    await env.quiesce()
    busy = [h for h in reuse if h.reason == beats.REASON["SLOT_BUSY"]]
    assert len(reuse) == 3 * len(slots), f"{len(reuse)} reuses"
    assert not busy, f"{len(busy)} reused slots rejected as busy, first {busy[0].fields}"
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_report_and_order_on_one_slot(dut):
    """A report and an order on one slot offered in the same cycle and one or
    two cycles apart, in both orders."""
    env = await open_env(dut, seed=14, emulator=False)
    group, instr, side = 3, beats.spread(0, 5), BUY
    slot = 9
    pairs = [
        ((FILL, 10, True), (NEW, 5)),
        ((FILL, 4, False), (REPLACE, 12)),
        ((OUT, 0, False), (NEW, 7)),
        ((OUT, 0, False), (REPLACE, 3)),
        ((FILL, 2, False), (CANCEL, 0)),
        ((REPLACED, 0, False), (REPLACE, 9)),
        ((REPLACE_REJECTED, 0, False), (NEW, 8)),
    ]
    for (typ, fill, done), (op, qty) in pairs:
        for offset in (-2, -1, 0, 1, 2):
            # Free the slot
            if env.model.slot_state(slot, env.edge)[0] == "OPEN":
                await outcome(env.send_report(OUT, slot, group, instr, side))
            if env.model.slot_state(slot, env.edge)[0] == "CLOSING":
                await outcome(env.send_report(REPLACE_REJECTED, slot, group, instr, side))
            await order(env, NEW, slot, group, instr, side, 10, expect="order")
            if typ in (REPLACED, REPLACE_REJECTED):
                await order(env, REPLACE, slot, group, instr, side, 15, expect="order")
            await env.quiesce()

            # A negative offset offers the order first
            start = env.edge + 4
            report_at, order_at = (start, start + offset) if offset >= 0 else (start - offset, start)
            sent_report = env.send_report(typ, slot, group, instr, side, fill, done, at=report_at)
            sent_order = env.send_order(op, slot, group, instr, side, 1000, qty, at=order_at)
            await outcome(sent_report)
            await outcome(sent_order)
            await env.quiesce()
            await env.check_state(groups=[group])
    env.finish()
