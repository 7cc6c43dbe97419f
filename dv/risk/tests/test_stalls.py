# Backpressure on the master ports

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE
from risk.env import cycles, open_env

STALL = 400
WINDOW = 200


def count_in(handles, first, last):
    return sum(1 for handle in handles if handle.accepted and first <= handle.edge <= last)


def keep_offering(env, orders=None, reports=None):
    """Keep the order and report ports valid in every cycle."""
    sent = {"order": [], "exec": []}

    def top_up(edge):
        if orders is not None and env.pending_orders() < 2:
            sent["order"].append(orders())
        if reports is not None and env.pending_reports() < 2:
            sent["exec"].append(reports())

    env.on_edge(top_up)
    return sent, lambda: env._callbacks["edge"].remove(top_up)


@cocotb.test(timeout_time=cycles(20000), timeout_unit="ns")
async def test_reject_stall_stops_orders(dut):
    env = await open_env(dut, seed=21, emulator=False, max_qty=100)
    rng = env.rng
    group = 0

    # Orders that fail MAX_QTY or pass, and reports that fit no slot
    def order():
        slot = rng.randrange(512, 1024)
        if rng.random() < 0.7:
            return env.send_order(NEW, slot, group, rng.randint(0, 20), rng.randint(0, 1), 10, 1000)
        return env.send_order(CANCEL, slot, group, 0, BUY, 0, 0)

    def report():
        return env.send_report(OUT, rng.randrange(0, 512), group, rng.randint(0, 20), rng.randint(0, 1))

    sent, stop = keep_offering(env, order, report)
    await env.wait_cycles(100)
    env.set_ready("reject", 0.0)
    await env.wait_cycles(STALL)
    last = env.edge - 1
    orders_late = count_in(sent["order"], last - WINDOW + 1, last)
    reports_late = count_in(sent["exec"], last - WINDOW + 1, last)
    print(f"FIGURE m_axis_reject stalled: {orders_late} orders and {reports_late} reports taken "
          f"in the last {WINDOW} of {STALL} cycles")
    assert orders_late == 0, f"{orders_late} orders taken with m_axis_reject stalled"
    assert reports_late >= WINDOW // 2, f"only {reports_late} reports taken in {WINDOW} cycles"

    env.set_ready("reject", 1.0)
    await env.wait_cycles(200)
    stop()
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(20000), timeout_unit="ns")
async def test_exec_stall_stops_reports(dut):
    env = await open_env(dut, seed=22, emulator=False, max_qty=100)
    rng = env.rng
    group = 1

    def order():
        slot = rng.randrange(0, 1024)
        op = rng.choice([NEW, NEW, REPLACE, CANCEL])
        return env.send_order(op, slot, group, rng.randint(0, 20), rng.randint(0, 1), 10, rng.randint(1, 150))

    def report():
        typ = rng.choice([FILL, OUT])
        return env.send_report(typ, rng.randrange(0, 1024), group, rng.randint(0, 20), rng.randint(0, 1),
                               rng.randint(1, 5) if typ == FILL else 0)

    sent, stop = keep_offering(env, order, report)
    await env.wait_cycles(100)
    env.set_ready("exec", 0.0)
    await env.wait_cycles(STALL)
    last = env.edge - 1
    orders_late = count_in(sent["order"], last - WINDOW + 1, last)
    reports_late = count_in(sent["exec"], last - WINDOW + 1, last)
    print(f"FIGURE m_axis_exec stalled: {orders_late} orders and {reports_late} reports taken "
          f"in the last {WINDOW} of {STALL} cycles")
    assert reports_late == 0, f"{reports_late} reports taken with m_axis_exec stalled"
    assert orders_late >= WINDOW // 2, f"only {orders_late} orders taken in {WINDOW} cycles"

    env.set_ready("exec", 1.0)
    await env.wait_cycles(200)
    stop()
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_random_backpressure(dut):
    """Every master port stalls at random while the emulator answers."""
    env = await open_env(dut, seed=23, long=400, short=400, max_qty=80)
    rng = env.rng
    env.emulator.delay = (1, 30)
    groups = [0, 5]
    instruments = [1, 2, beats.spread(1, 2), beats.spread(0, 1)]
    open_slots = {}

    def order(edge):
        if env.pending_orders() > 3 or rng.random() < 0.3:
            return
        slot = rng.randrange(48)
        if slot in open_slots and rng.random() < 0.7:
            group, instr, side = open_slots[slot]
            op = rng.choice([REPLACE, REPLACE, CANCEL])
        else:
            group, instr, side = rng.choice(groups), rng.choice(instruments), rng.randint(0, 1)
            op = NEW
        env.send_order(op, slot, group, instr, side, rng.randint(-50, 50), rng.randint(1, 100))

    def track(handle):
        fields = handle.fields
        if handle.port == "order" and fields.op == NEW and handle.result == "order":
            open_slots[fields.slot] = (fields.group, fields.instr, fields.side)

    def released(edge, word):
        fields = beats.decode_report(word)
        if fields.flags & 1:
            open_slots.pop(fields.slot, None)

    env.on_edge(order)
    env.on_accept(track)
    env.on_output("exec", released)
    for phase in range(12):
        for port in ("order", "reject", "exec"):
            env.set_ready(port, rng.choice([1.0, 0.8, 0.5, 0.2, 0.0]))
        await env.wait_cycles(rng.randint(200, 600))
    env._callbacks["edge"].remove(order)
    for port in ("order", "reject", "exec"):
        env.set_ready(port, 1.0)
    await env.quiesce()
    counts = env.scoreboard.counts
    print(f"FIGURE random backpressure: {counts['order']} passed, {counts['reject']} rejected, "
          f"{counts['exec']} reports")
    assert counts["order"] > 100 and counts["reject"] > 50 and counts["exec"] > 100
    await env.check_state(groups=groups)
    env.finish()
