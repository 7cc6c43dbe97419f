# Latency and throughput targets of the Performance table

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE, SELL
from risk.env import cycles, open_env

LATENCY_TARGET = 8
SHARED_SHARE = 0.5


def random_order(env, slots, groups):
    rng = env.rng
    op = rng.choice([NEW, NEW, NEW, REPLACE, CANCEL])
    return env.send_order(op, rng.choice(slots), rng.choice(groups), rng.randint(0, 20), rng.randint(0, 1),
                          rng.randint(-20, 20), rng.randint(1, 120))


async def release_all(env, group_of_slot):
    """OUT for every open slot, with the order port idle."""
    for slot, (group, instr, side) in list(group_of_slot.items()):
        env.send_report(OUT, slot, group, instr, side)
    group_of_slot.clear()
    await env.quiesce()


def tracker(env):
    opened = {}

    def track(handle):
        fields = handle.fields
        if handle.port == "order" and fields.op == NEW and handle.result == "order":
            opened[fields.slot] = (fields.group, fields.instr, fields.side)

    env.on_accept(track)
    return opened


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_latency(dut):
    env = await open_env(dut, seed=41, emulator=False, long=3000, short=3000, max_qty=100)
    opened = tracker(env)
    groups = [0, 7, 15]

    # Idle gate, then bursts
    for index in range(300):
        random_order(env, range(256), groups)
        await env.quiesce(quiet=4)
        if len(opened) > 150:
            await release_all(env, opened)
    idle_worst = max(env.latencies())
    for burst in range(6):
        for index in range(200):
            random_order(env, range(256, 1024), groups)
        await env.quiesce()
        await release_all(env, opened)

    latencies = env.latencies()
    worst = max(latencies)
    print(f"FIGURE latency: {min(latencies)} to {worst} cycles from order handshake to TVALID "
          f"over {len(latencies)} orders (idle gate worst {idle_worst}), target {LATENCY_TARGET}")
    assert worst <= LATENCY_TARGET, f"worst latency {worst} cycles"
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_order_throughput(dut):
    """Bursts of orders offered back to back with s_axis_exec idle. Pairs on
    one leg are placed so that the second fits only if the first was
    rejected."""
    limit = 100
    env = await open_env(dut, seed=42, emulator=False, long=limit, short=limit, max_qty=70)
    rng = env.rng
    opened = tracker(env)
    figures = []
    pairs = 0

    for burst in range(8):
        handles = []
        slots = iter(rng.sample(range(1024), 600))
        legs = [(group, exp, side) for group in range(env.groups) for exp in range(beats.EXPIRATIONS)
                for side in (BUY, SELL)]
        rng.shuffle(legs)
        for index in range(150):
            if rng.random() < 0.5:
                # A fresh leg, so the first fits and the second fits only
                # if the first fails MAX_QTY
                group, exp, side = legs.pop()
                first = rng.choice([60, 75])
                handles.append(env.send_order(NEW, next(slots), group, exp, side, 0, first))
                if exp < beats.EXPIRATIONS - 1 and rng.random() < 0.5:
                    handles.append(env.send_order(NEW, next(slots), group, beats.spread(exp, exp + 1), side,
                                                  0, 50))
                    if (group, exp + 1, side ^ 1) in legs:
                        legs.remove((group, exp + 1, side ^ 1))
                else:
                    handles.append(env.send_order(NEW, next(slots), group, exp, side, 0, 50))
                pairs += 1
            else:
                handles.append(env.send_order(rng.choice([NEW, NEW, REPLACE, CANCEL]), next(slots),
                                              rng.randrange(env.groups), rng.randint(0, 20), rng.randint(0, 1),
                                              0, rng.randint(1, 5)))
        await env.quiesce()
        edges = [handle.edge for handle in handles]
        span = edges[-1] - edges[0] + 1
        figures.append(len(handles) / span)
        gaps = [later - earlier for earlier, later in zip(edges, edges[1:]) if later - earlier != 1]
        assert not gaps, f"burst {burst}: {len(gaps)} gaps in order acceptance, e.g. {gaps[:5]}"
        await release_all(env, opened)
    await env.check_state()

    print(f"FIGURE order throughput with s_axis_exec idle: {min(figures):.3f} orders per cycle "
          f"(worst of {len(figures)} bursts, {pairs} same-leg pairs)")
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_shared_throughput(dut):
    """Orders and reports both valid in every cycle."""
    env = await open_env(dut, seed=43, emulator=False, long=1 << 30, short=1 << 30, max_qty=100)
    rng = env.rng
    opened = tracker(env)
    group = 3
    window = 2000
    orders = []
    reports = []

    def top_up(edge):
        if env.pending_orders() < 2:
            orders.append(random_order(env, range(1024), [group]))
        if env.pending_reports() < 2:
            if opened and rng.random() < 0.6:
                slot = rng.choice(list(opened))
                entry = opened[slot]
                reports.append(env.send_report(FILL, slot, *entry, qty=rng.randint(1, 3)))
            else:
                reports.append(env.send_report(OUT, rng.randrange(1024), group, rng.randint(0, 20), SELL))

    env.on_edge(top_up)
    await env.wait_cycles(100)
    first = env.edge
    await env.wait_cycles(window)
    last = env.edge - 1
    env._callbacks["edge"].remove(top_up)
    taken_orders = sum(1 for handle in orders if handle.accepted and first <= handle.edge <= last)
    taken_reports = sum(1 for handle in reports if handle.accepted and first <= handle.edge <= last)
    await env.quiesce()
    share = taken_orders / (last - first + 1)
    print(f"FIGURE shared throughput: {share:.3f} orders and {taken_reports / (last - first + 1):.3f} "
          f"reports per cycle over {last - first + 1} cycles with both ports valid")
    assert share >= SHARED_SHARE, f"{share:.3f} orders per cycle"
    await env.check_state(groups=[group])
    env.finish()
