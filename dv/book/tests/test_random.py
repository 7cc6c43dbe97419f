# Random market-by-order traffic checked against the model, on fixed seeds

import random
from collections import Counter

import cocotb

from book import beats
from book.env import cycles, open_env
from book.traffic import Traffic, tob_ready_pattern

TRAFFIC_CYCLES = 20000
TIMEOUT = cycles(120000)


async def depth_sampler(env, traffic, rng, every=1500):
    """Depth reads in mid-traffic, each checked against the book that the
    messages before its DEPTH_CTRL write left."""
    reads = 0
    while not traffic.stopped:
        await env.wait_cycles(every)
        group = rng.choice(traffic.groups)
        entry = rng.randrange(beats.ENTRIES)
        levels = env.model.levels(group, entry)
        level = rng.randint(0, len(levels))
        await env.depth_read(group, entry, level)
        reads += 1
    return reads


def sample_sides(env, rng, deepest=3, others=3):
    """The deepest book sides, a few random ones with levels, and one empty."""
    model = env.model
    filled = []
    empty = []
    for group in range(env.groups):
        for entry in range(beats.ENTRIES):
            depth = len(model.levels(group, entry))
            (filled if depth else empty).append((depth, group, entry))
    filled.sort(reverse=True)
    chosen = [(group, entry) for _, group, entry in filled[:deepest]]
    rest = [(group, entry) for _, group, entry in filled[deepest:]]
    chosen += rng.sample(rest, min(others, len(rest)))
    if empty:
        chosen.append(rng.choice(empty)[1:])
    return chosen


async def run_random(dut, seed, groups=None, weights=None, instruments=8, error_rate=0.01,
                     snapshot_rate=0.002, ceilings=(), busy=0.85, deep_sides=4, idle=0.2):
    rng = random.Random(seed)
    env = await open_env(dut, seed=seed)
    env.set_tob_ready(tob_ready_pattern(rng, busy=busy))

    groups = list(range(env.groups)) if groups is None else [g for g in groups if g < env.groups]
    if weights is not None:
        weights = weights[:len(groups)]
    chosen = {group: sorted(rng.sample(range(beats.INSTRUMENTS), instruments)) for group in groups}
    deep = set()
    while len(deep) < deep_sides:
        group = rng.choice(groups)
        deep.add((group, beats.entry_of(rng.choice(chosen[group]), rng.randrange(2))))

    # Order ceilings, written before any traffic
    ceiling_of = {}
    for group, ceiling in ceilings:
        if group < env.groups:
            await env.write_reg(beats.group_reg(group, beats.G_ORDER_CEILING), ceiling)
            ceiling_of[group] = ceiling

    traffic = Traffic(env, rng, groups, chosen, error_rate=error_rate, snapshot_rate=snapshot_rate,
                      deep=deep, ceilings=ceiling_of, weights=weights, idle=idle)
    sampler = cocotb.start_soon(depth_sampler(env, traffic, random.Random(seed + 1)))
    start = env.edge
    await traffic.run(TRAFFIC_CYCLES)
    traffic.stop()
    reads = await sampler
    env.log.info("traffic ran %d cycles, %d depth reads in traffic", env.edge - start, reads)

    await env.quiesce()
    sides = sample_sides(env, rng)
    env.log.info("final depth reads of %s", sides)
    await env.check_all(depth=True, sides=sides)

    # What the run exercised
    outcomes = Counter()
    for item in env.accepted:
        message = item.message
        if message.tail_edge == item.edge and message.outcome is not None:
            outcomes[message.outcome] += 1
    summary = env.scoreboard.summary()
    env.log.info("stimulus: %s", dict(sorted(traffic.counts.items())))
    env.log.info("outcomes: %s", dict(sorted(outcomes.items())))
    env.log.info("scoreboard: %s", summary)
    live = [group for group in groups if env.model.state(group) == beats.LIVE]
    env.log.info("groups LIVE at the end: %s", live)

    assert outcomes["applied"] > 1000, f"only {outcomes['applied']} messages applied"
    assert summary["updates"] > 200, f"only {summary['updates']} updates published"
    assert summary["snapshots"] >= len(groups), "fewer published snapshots than groups"
    if error_rate:
        assert summary["gap updates"] > 0, "errors were sent but no gap update was published"
    env.finish()
    return env


@cocotb.test(timeout_time=TIMEOUT, timeout_unit="ns")
async def test_random_all_groups(dut):
    """Every group at once, eight instruments each, a few errors."""
    await run_random(dut, seed=1307)


@cocotb.test(timeout_time=TIMEOUT, timeout_unit="ns")
async def test_random_hot_groups(dut):
    """Four groups take most messages over every instrument, deep sides with
    bursts, and m_axis_tob stalled about half the time."""
    weights = [12, 12, 12, 12] + [1] * 12
    await run_random(dut, seed=2311, groups=range(16), weights=weights, instruments=21, busy=0.5,
                     deep_sides=8, error_rate=0.005, idle=0.1)


@cocotb.test(timeout_time=TIMEOUT, timeout_unit="ns")
async def test_random_errors(dut):
    """Many errors and snapshots, and order ceilings on two groups that the
    traffic passes now and then."""
    weights = [1, 3, 1, 1, 1, 3] + [1] * 10
    await run_random(dut, seed=3727, error_rate=0.04, snapshot_rate=0.006, ceilings=((1, 16), (5, 24)),
                     instruments=6, weights=weights)
