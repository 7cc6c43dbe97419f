# Packets broken by the next head, routed and unrouted

import cocotb

from tb import beats
from tb.helpers import Feed, check_status, finish, full_book, new_rng, setup


async def settle(env, cycles=80):
    await env.drain()
    await env.wait_quiet(cycles)


@cocotb.test()
async def test_head_broken_by_head(dut):
    """A head followed by another head counts against its own group, or in
    UNROUTED when its TDEST is GROUPS or above. The breaking head's packet
    still commits."""
    env, model, board = await setup(dut, seed=33)
    rng = new_rng(33)
    feed = Feed(env, first=300)
    neighbour = 1
    for group in (0, neighbour):
        await feed.snapshot(group, full_book(rng))
    await settle(env)

    # Routed head, broken by the neighbour's update
    await env.send_beats([(beats.head(2, beats.BID, 99940, 2), 0, 0)])
    await feed.update(neighbour, 2, beats.ASK, 99960, 6)
    await settle(env)
    assert [p.outcome for p in env.packets[-2:]] == ["framing", "commit"]
    await check_status(env, model, [0, neighbour], "routed head broken")

    # TDEST at or above GROUPS exists only below 16 groups
    strays = list(range(env.groups, 16))
    if strays:
        for stray in (strays[0], strays[-1]):
            await env.send_beats([(beats.head(3, beats.ASK, 99970, 4), 0, stray)])
            await feed.update(neighbour, 3, beats.BID, 99930, 1 + stray)
            await settle(env)
            assert [p.outcome for p in env.packets[-2:]] == ["unrouted", "commit"], (
                f"TDEST {stray}: outcomes {[p.outcome for p in env.packets[-2:]]}")
        assert model.unrouted_count() == 2
    else:
        env.log.info("TDEST >= GROUPS cannot be driven with GROUPS=16 and a 4-bit TDEST")
    await check_status(env, model, range(env.groups), "end")
    await finish(env, board)
