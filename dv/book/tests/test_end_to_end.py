# The builder into the engine, with a reset of each alone in mid-traffic

import random

import cocotb

from book import beats
from book.e2e_env import BookEngineEnv
from book.env import cycles
from book.traffic import Traffic
from tb.beats import EXPECTED
from tb.beats import group_reg as engine_group_reg

PHASE_CYCLES = 5000
BEFORE_RESET_CYCLES = 1500


async def settle(env, traffic, task, phase):
    """Stop the traffic, let both blocks go quiet, and check both."""
    traffic.stop()
    await task

    # Snapshots for the groups still waiting for one
    traffic.recovery_due.clear()
    for group in traffic.groups:
        if env.model.state(group) == beats.STALE:
            traffic.snapshot(group)
    await env.quiesce_both()
    await env.check_all(depth=False)
    quotes = await env.check_engine()
    env.log.info("%s: builder %s, %d updates into the engine (%d lone tails), %d quotes so far",
                 phase, env.scoreboard.summary(), env.link_updates, env.link_lone_tails, quotes)
    live = [group for group in range(env.groups) if env.model.state(group) == beats.LIVE]
    assert live, f"{phase}: no group LIVE at the check"
    return live


async def snapshots_done(env, traffic):
    await env.wait_for(lambda: all(message.accepted for message in traffic.snapshot_end.values()),
                       20000, "queued snapshots")


@cocotb.test(timeout_time=cycles(150000), timeout_unit="ns")
async def test_builder_into_engine(dut):
    """Random traffic into the builder, the engine's quotes checked against
    the engine's model fed with the builder's checked updates, then the
    steps after a reset of the builder alone and after a reset of the engine
    alone, each followed by the same checks."""
    rng = random.Random(4409)
    env = BookEngineEnv(dut, seed=4409)
    await env.start()
    groups = list(range(env.groups))
    await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
    traffic = Traffic(env, rng, groups, error_rate=0.004, snapshot_rate=0.001, max_orders=90, idle=0.4)

    # Plain traffic
    task = cocotb.start_soon(traffic.run(PHASE_CYCLES))
    await task
    live = await settle(env, traffic, task, "traffic")
    assert len(live) == len(groups), f"only groups {live} LIVE after the first phase"

    # Reset of the builder alone in mid-traffic, with no snapshot in the queue
    task = cocotb.start_soon(traffic.run(10 * PHASE_CYCLES))
    await env.wait_cycles(BEFORE_RESET_CYCLES)
    traffic.pause_recovery = True
    await snapshots_done(env, traffic)
    sent = env.link_updates
    await env.reset(cycles=4)
    env.log.info("builder reset done at edge %d, %d updates had crossed", env.edge, sent)

    for group in groups:
        expected = await env.engine_read(engine_group_reg(group, EXPECTED))
        assert expected == env.engine_model.expected(group), (
            f"engine EXPECTED of group {group} {expected:#x}, its model {env.engine_model.expected(group):#x}")
        await env.write_reg(beats.group_reg(group, beats.G_OUT_SEQ), (expected - 1) & beats.MASK32)
    await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
    recovery = await env.read_reg(beats.RECOVERY)
    assert recovery == (1 << env.groups) - 1, f"RECOVERY {recovery:#x} after a reset of the builder"
    for group in groups:
        if recovery >> group & 1:
            traffic.request_snapshot(group, delay=rng.randint(0, 200))
    traffic.pause_recovery = False
    await env.wait_cycles(PHASE_CYCLES)
    live = await settle(env, traffic, task, "after the builder reset")
    assert len(live) == len(groups), f"only groups {live} LIVE after the builder's recovery"

    # Reset of the engine alone in mid-traffic
    task = cocotb.start_soon(traffic.run(10 * PHASE_CYCLES))
    await env.wait_cycles(BEFORE_RESET_CYCLES)
    end = env.reset_engine(cycles=8)
    await env.wait_edge(end)
    env.log.info("engine reset done at edge %d", env.edge)
    await env.write_reg(beats.REPUBLISH, (1 << env.groups) - 1)
    await env.wait_cycles(PHASE_CYCLES)
    await settle(env, traffic, task, "after the engine reset")

    env.log.info("stimulus: %s", dict(sorted(traffic.counts.items())))
    env.finish()


@cocotb.test(timeout_time=cycles(100000), timeout_unit="ns")
async def test_builder_reset_snapshot_before_enable(dut):
    """A reset of the builder alone, after which the feed rebuilds half the
    groups before software writes PUBLISH_ENABLE. Those groups send their
    snapshots on the enable and the engine quotes from the builder's book.
    The others send gap updates, and their own snapshots bring them back."""
    from model.engine import LIVE as LIVE_ENGINE

    rng = random.Random(4413)
    env = BookEngineEnv(dut, seed=4413)
    await env.start()
    groups = list(range(env.groups))
    every = (1 << env.groups) - 1
    await env.write_reg(beats.PUBLISH_ENABLE, every)
    traffic = Traffic(env, rng, groups, error_rate=0.0, snapshot_rate=0.0, max_orders=60, idle=0.3)
    task = cocotb.start_soon(traffic.run(PHASE_CYCLES))
    await task
    live = await settle(env, traffic, task, "traffic")
    assert len(live) == len(groups), f"only groups {live} LIVE before the reset"

    # Builder reset with the feed quiet, then its steps for software
    traffic.pause_recovery = True
    await env.reset(cycles=4)
    mark = env.edge
    for group in groups:
        expected = await env.engine_read(engine_group_reg(group, EXPECTED))
        await env.write_reg(beats.group_reg(group, beats.G_OUT_SEQ), (expected - 1) & beats.MASK32)

    # Half the groups rebuilt by the feed before the enable
    early = groups[::2]
    late = groups[1::2]
    for group in early:
        traffic.snapshot(group)
    await snapshots_done(env, traffic)
    await env.quiesce_both()
    assert [env.model.state(group) for group in early] == [beats.LIVE] * len(early)
    assert not [update for _, update in env.updates if update.edge > mark], "updates before the enable"

    await env.write_reg(beats.PUBLISH_ENABLE, every)
    await env.quiesce_both()
    await env.check_all(depth=False)
    await env.check_engine()
    for group in groups:
        first = next(((kind, update) for kind, update in env.updates
                      if update.group == group and update.edge > mark), None)
        want = "snapshot" if group in early else "gap"
        assert first is not None and first[0] == want, \
            f"group {group}: first update after the enable {first}, a {want} expected"
        if group in late:
            assert env.engine_model.state(group) != LIVE_ENGINE, f"group {group} LIVE in the engine"

    # The rest recover by their own snapshots
    for group in late:
        traffic.snapshot(group)
    traffic.pause_recovery = False
    await snapshots_done(env, traffic)
    task = cocotb.start_soon(traffic.run(PHASE_CYCLES))
    await task
    live = await settle(env, traffic, task, "after the recovery")
    assert len(live) == len(groups), f"only groups {live} LIVE after the recovery"
    env.finish()
