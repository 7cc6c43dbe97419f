# Reset alone, in mid-traffic, its sweep, and an access in the first cycle after it

import cocotb

from book import beats
from book.beats import BID, FRAMING, LIVE, STALE
from book.env import BookEnv, cycles, open_env


def book_orders(instruments=(0, 1, 7, 20)):
    orders = []
    for instr in instruments:
        for level in range(2):
            orders.append((None, instr, BID, 100 - level, 10 + level))
            orders.append((None, instr, 1, 101 + level, 20 + level))
    return orders


async def all_live(env):
    for group in range(env.groups):
        env.snapshot(group, book_orders())
    await env.quiesce()
    for group in range(env.groups):
        assert env.model.state(group) == LIVE


def last_seqs(env):
    """The last sequence that a downstream engine saw from each group."""
    seen = {group: 0 for group in range(env.groups)}
    for _, update in env.updates:
        seen[update.group] = update.seq
    return seen


async def recover(env, engine_seq):
    """The steps after a reset of the builder alone: OUT_SEQ follows the
    engine, every group is enabled and sends a gap update, and a snapshot of
    every group in RECOVERY brings it back, its updates after the gap."""
    mark = len(env.updates)
    for group in range(env.groups):
        await env.write_reg(beats.group_reg(group, beats.G_OUT_SEQ), engine_seq[group])
    await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
    await env.quiesce()
    recovery = await env.read_reg(beats.RECOVERY, check=True)
    assert recovery == (1 << env.groups) - 1, f"RECOVERY {recovery:#x} after reset"
    for group in range(env.groups):
        env.snapshot(group, book_orders((0, 5, 12)))
    await env.quiesce()

    for group in range(env.groups):
        sent = [(kind, update) for kind, update in env.updates[mark:] if update.group == group]
        assert sent and sent[0][0] == "gap", f"group {group}: first update after the reset {sent[:1]}"
        assert sent[0][1].seq == (engine_seq[group] + 2) & beats.MASK32
        assert sent[1][0] == "snapshot" and sent[1][1].start and sent[1][1].seq == sent[0][1].seq + 1, \
            f"group {group}: the snapshot does not follow the gap update: {sent[1]}"
        assert env.model.state(group) == LIVE


@cocotb.test(timeout_time=cycles(100000), timeout_unit="ns")
async def test_sweep_length(dut):
    """s_axis_feed_tready rises exactly 2^BUCKET_BITS + 2 cycles after rst
    falls, with a beat offered all along, after resets of several lengths."""
    env = BookEnv(dut, seed=41)
    await env.start(reset_cycles=3, wait_sweep=False)
    for reset_cycles in (None, 1, 7):
        if reset_cycles is not None:
            end = env.begin_reset(reset_cycles)
            message = env.add(0, 0, BID, 10, 1, at=end)
            await env.wait_edge(end)
        else:
            message = env.add(0, 0, BID, 10, 1)
        assert await env.read_reg(beats.STATUS) == 1, "STATUS does not show the sweep"
        await message.wait()
        sweep = env.sweep_end - env.reset_end
        assert sweep == (1 << env.bucket_bits) + 2
        assert env.ready_edge == env.sweep_end, \
            f"s_axis_feed_tready rose {env.ready_edge - env.reset_end} cycles after reset, expected {sweep}"
        assert message.edges[0] == env.sweep_end, "the offered head was not taken in the first ready cycle"
        await env.quiesce()
        assert await env.read_reg(beats.STATUS, check=True) == 0
        assert await env.read_reg(beats.counter_reg(0, beats.STALE_DROPS), check=True) == 1
    await env.check_all(depth=False)
    env.finish()


@cocotb.test(timeout_time=cycles(100000), timeout_unit="ns")
async def test_first_cycle_after_reset(dut):
    """Every port offered a transfer in the first cycle after a reset. The
    register port takes a write and a read there, the feed waits for the
    sweep, and m_axis_tob stays quiet."""
    env = await open_env(dut, seed=42)
    group = env.groups - 1
    await all_live(env)

    for ports in (("feed", "write", "read"), ("write",), ("read",), ("feed",)):
        env.set_tob_ready(0.5)
        for _ in range(30):
            env.random_message(env.rng.randrange(env.groups))
        await env.wait_cycles(40)
        end = env.begin_reset(cycles=4)
        env.drop_feed(withdraw=True)
        env.orders.clear()
        feed = None
        if "feed" in ports:
            feed = env.mark(group, at=end, snapshot=True, start=True, end=True)
        access = None
        if "write" in ports or "read" in ports:
            write = (beats.IRQ_ENABLE, 0x5) if "write" in ports else None
            read = beats.ID if "read" in ports else None
            access = cocotb.start_soon(env.access_raw(write=write, read=read, at=end))
        await env.wait_edge(end)
        quiet = len(env.updates)
        if access is not None:
            bresp, rdata, rresp, edges = await access
            if "write" in ports:
                assert bresp == beats.RESP_OKAY and edges["aw"] == end and edges["w"] == end, \
                    f"reset ending at edge {end}: write taken at {edges}, resp {bresp}"
            if "read" in ports:
                assert edges["ar"] == end, f"reset ending at edge {end}: read taken at {edges['ar']}"
                assert rresp == beats.RESP_OKAY and rdata == beats.ID_VALUE, f"ID read {rdata:#x}"
        if feed is not None:
            await feed.wait()
            assert feed.edges[0] == env.sweep_end, \
                f"head offered at edge {end} taken at {feed.edges[0]}, sweep ends at {env.sweep_end}"
        await env.wait_sweep()
        assert len(env.updates) == quiet, "m_axis_tob sent an update after the reset with nothing LIVE"
        await env.quiesce()
        await env.write_reg(beats.IRQ_ENABLE, 0)
        await env.write_reg(beats.PUBLISH_ENABLE, (1 << env.groups) - 1)
        await all_live(env)
        await env.check_all(depth=False)
    env.finish()


@cocotb.test(timeout_time=cycles(400000), timeout_unit="ns")
async def test_reset_in_mid_traffic(dut):
    """The builder reset alone while messages stream in and m_axis_tob is
    backed up, then brought back by the steps for software, with each
    group's updates following the last sequence the engine saw."""
    env = await open_env(dut, seed=43)
    await all_live(env)

    # Reset with the feed streaming and the output backed up
    env.set_tob_ready(0.3)
    messages = [env.random_message(env.rng.randrange(env.groups)) for _ in range(200)]
    await env.wait_for(lambda: sum(message.accepted for message in messages) >= 80, 5000, "traffic")
    assert env.pending_beats() > 0
    engine_seq = last_seqs(env)
    lost = sum(message.accepted for message in messages)
    await env.reset(cycles=3)
    env.orders.clear()
    env.set_tob_ready(1.0)
    await env.quiesce()
    env.log.info("reset after %d of %d messages, the rest arrived in STALE groups", lost, len(messages))
    for group in range(env.groups):
        assert env.model.state(group) == STALE
    await env.check_all(depth=False)
    await recover(env, engine_seq)
    await env.check_all()

    # A head taken before the reset and its tail after it: the tail is alone
    group = 1 % env.groups
    engine_seq = last_seqs(env)
    message = env.add(group, 0, BID, 50, 1, tail_idle=30)
    await env.wait_for(lambda: message.edges, 200, "head")
    await env.reset(cycles=2)
    await message.wait()
    assert message.edges[1] == env.sweep_end
    await env.quiesce()
    assert env.model.counter(group, FRAMING) == 1, "the lone tail is not FRAMING in the model"
    assert await env.read_reg(beats.counter_reg(group, FRAMING), check=True) == 1
    env.orders.clear()
    await recover(env, engine_seq)
    await env.check_all()
    env.finish()
