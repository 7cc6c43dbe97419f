# Register reset values, access types, refusals, counters and depth reads

import cocotb

from book import beats
from book.beats import ASK, BID, FRAMING
from book.env import BookEnv, cycles, open_env

UNMAPPED_GLOBAL = (0x028, 0x02C, 0x044, 0x048, 0x0FC)


def reset_values(env):
    """Every mapped register and its reset value from the register tables."""
    groups = env.groups
    values = {
        beats.ID: beats.ID_VALUE,
        beats.INFO: groups | env.bucket_bits << 8 | env.leaf_bits << 12,
        beats.UNROUTED: 0,
        beats.STATUS: 1,
        beats.STICKY: 0,
        beats.IRQ_ENABLE: 0,
        beats.RECOVERY: (1 << groups) - 1,
        beats.PUBLISH_ENABLE: 0,
        beats.REPUBLISH: 0,
        beats.FREE_LEAVES: 1 << env.leaf_bits,
        beats.DEPTH_SIDE: 0,
        beats.DEPTH_CTRL: 0,
        beats.DEPTH_PRICE: 0,
        beats.DEPTH_QTY: 0,
        beats.DEPTH_QTY_HI: 0,
    }
    for group in range(groups):
        values[beats.group_reg(group, beats.G_STATE)] = beats.STALE
        values[beats.group_reg(group, beats.G_OUT_SEQ)] = 0
        values[beats.group_reg(group, beats.G_ORDER_CEILING)] = beats.ORDER_CEILING_MAX
        values[beats.group_reg(group, beats.G_LEAF_CEILING)] = 1 << env.leaf_bits
        values[beats.group_reg(group, beats.G_ORDER_COUNT)] = 0
        values[beats.group_reg(group, beats.G_LEAF_COUNT)] = 0
        for code in range(beats.GROUP_CODES):
            values[beats.counter_reg(group, code)] = 0
    return values


def unmapped(env):
    addresses = list(UNMAPPED_GLOBAL)
    if env.groups < 16:
        addresses += [beats.group_reg(env.groups, 0), beats.group_reg(15, beats.G_COUNTERS)]
    addresses += [0x500, 0xFFC]
    return addresses


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_reset_values(dut):
    env = BookEnv(dut, seed=1)
    await env.start(wait_sweep=False)
    assert env.ready_edge is None, "the sweep ended before the first register read"

    # The sizes of the top, where the simulator shows them
    for name, value in (("GROUPS", env.groups), ("BUCKET_BITS", env.bucket_bits), ("LEAF_BITS", env.leaf_bits)):
        parameter = getattr(dut, name, None)
        if parameter is not None:
            try:
                assert int(parameter.value) == value, f"INFO gives {name} {value}, the top {int(parameter.value)}"
            except (TypeError, ValueError):
                pass

    # STATUS first, while the sweep still runs
    expected = reset_values(env)
    assert await env.read_reg(beats.STATUS, resp=beats.RESP_OKAY) == 1, "STATUS does not show the sweep"
    assert env.ready_edge is None, "the sweep ended before STATUS was read"
    del expected[beats.STATUS]
    for addr, value in expected.items():
        got = await env.read_reg(addr, resp=beats.RESP_OKAY)
        assert got == value, f"register {addr:#05x} after reset: {got:#x}, expected {value:#x}"
    for addr in unmapped(env):
        got = await env.read_reg(addr, resp=beats.RESP_SLVERR)
        assert got == 0, f"unmapped {addr:#05x} read {got:#x}"

    await env.wait_sweep()
    assert await env.read_reg(beats.STATUS) == 0, "STATUS shows the sweep after it ended"
    await env.quiesce()
    await env.check_all(depth=False)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_access_types(dut):
    env = await open_env(dut, seed=2, enable=False)
    groups = env.groups
    group_mask = (1 << groups) - 1
    last = groups - 1

    # RO registers refuse and keep their value
    read_only = [beats.ID, beats.INFO, beats.STATUS, beats.RECOVERY, beats.FREE_LEAVES, beats.DEPTH_PRICE,
                 beats.DEPTH_QTY, beats.DEPTH_QTY_HI]
    read_only += [beats.group_reg(last, offset) for offset in (beats.G_STATE, beats.G_ORDER_COUNT,
                                                               beats.G_LEAF_COUNT)]
    for addr in read_only:
        before = await env.read_reg(addr, check=True)
        await env.write_reg(addr, ~before & beats.MASK32, resp=beats.RESP_SLVERR)
        assert await env.read_reg(addr, check=True) == before, f"RO {addr:#05x} changed by a refused write"

    # Unmapped writes refuse
    for addr in unmapped(env):
        await env.write_reg(addr, 0x1234, resp=beats.RESP_SLVERR)

    # RW registers, with bits 1:0 of the address and WSTRB ignored. The
    # master would split an unaligned access, so these go on the port directly.
    bresp, _, _, _ = await env.access_raw(write=(beats.IRQ_ENABLE | 0x3, 0x7FF))
    assert bresp == beats.RESP_OKAY, f"write to IRQ_ENABLE with address bits 1:0 set: resp {bresp}"
    assert await env.read_reg(beats.IRQ_ENABLE, check=True) == 0x7FF
    await env.write_reg(beats.IRQ_ENABLE, beats.MASK32)
    assert await env.read_reg(beats.IRQ_ENABLE, check=True) == 0x7FF, "IRQ_ENABLE bits 31:11 must read 0"
    bresp, _, _, _ = await env.access_raw(write=(beats.IRQ_ENABLE, 0x155), wstrb=0x1)
    assert bresp == beats.RESP_OKAY
    await env.access_raw(write=(beats.IRQ_ENABLE, 0x2AA), wstrb=0x0)
    _, rdata, rresp, _ = await env.access_raw(read=beats.IRQ_ENABLE | 0x1)
    assert (rresp, rdata) == (beats.RESP_OKAY, 0x2AA), f"IRQ_ENABLE after a write with WSTRB 0: {rdata:#x}"
    await env.write_reg(beats.IRQ_ENABLE, 0)

    for addr, value in ((beats.PUBLISH_ENABLE, 0x5 & group_mask), (beats.DEPTH_SIDE, beats.depth_side(last, 41, 7)),
                        (beats.group_reg(last, beats.G_OUT_SEQ), 0xDEADBEEF),
                        (beats.group_reg(last, beats.G_ORDER_CEILING), 0),
                        (beats.group_reg(last, beats.G_LEAF_CEILING), 3)):
        await env.write_reg(addr, value)
        got = await env.read_reg(addr)
        assert got == value, f"RW {addr:#05x} wrote {value:#x}, read {got:#x}"
    await env.write_reg(beats.PUBLISH_ENABLE, 0)

    # Out-of-range values refuse and keep the old value
    ceiling = beats.group_reg(last, beats.G_ORDER_CEILING)
    await env.write_reg(ceiling, beats.ORDER_CEILING_MAX + 1, resp=beats.RESP_SLVERR)
    assert await env.read_reg(ceiling) == 0
    await env.write_reg(ceiling, beats.ORDER_CEILING_MAX)
    leaf_ceiling = beats.group_reg(last, beats.G_LEAF_CEILING)
    await env.write_reg(leaf_ceiling, (1 << env.leaf_bits) + 1, resp=beats.RESP_SLVERR)
    assert await env.read_reg(leaf_ceiling) == 3
    await env.write_reg(leaf_ceiling, 1 << env.leaf_bits)
    side = await env.read_reg(beats.DEPTH_SIDE)
    await env.write_reg(beats.DEPTH_SIDE, beats.depth_side(0, 42, 0), resp=beats.RESP_SLVERR)
    if groups < 16:
        await env.write_reg(beats.DEPTH_SIDE, beats.depth_side(groups, 0, 0), resp=beats.RESP_SLVERR)
    assert await env.read_reg(beats.DEPTH_SIDE) == side, "a refused DEPTH_SIDE write changed it"

    # REPUBLISH is write-only and reads 0
    await env.write_reg(beats.REPUBLISH, group_mask)
    assert await env.read_reg(beats.REPUBLISH) == 0

    # RC, W1C and irq
    env.send(0, 6, 1, 10, 1, instr=0)
    env.send(0, 7, 2, 10, 1, instr=0)
    await env.quiesce()
    framing = beats.counter_reg(0, FRAMING)
    assert await env.read_reg(framing, check=True) == 2
    assert await env.read_reg(beats.STICKY, check=True) == 1 << FRAMING
    assert dut.irq.value == 0
    await env.write_reg(beats.IRQ_ENABLE, 1 << FRAMING)
    await env.wait_cycles(2)
    assert dut.irq.value == 1, "irq low with STICKY and IRQ_ENABLE set"
    await env.write_reg(framing, 0x5A5A)
    assert await env.read_reg(framing, check=True) == 0, "an RC write must clear the counter"
    assert await env.read_reg(beats.STICKY, check=True) == 1 << FRAMING, "clearing a counter cleared STICKY"
    await env.write_reg(beats.STICKY, ~(1 << FRAMING) & beats.MASK32)
    assert await env.read_reg(beats.STICKY, check=True) == 1 << FRAMING, "W1C cleared a bit written 0"
    await env.write_reg(beats.STICKY, 1 << FRAMING)
    assert await env.read_reg(beats.STICKY, check=True) == 0
    await env.wait_cycles(1)
    assert dut.irq.value == 0

    await env.quiesce()
    await env.check_all(depth=False)
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_counter_clear_meets_increment(dut):
    """A FRAMING count lands in the cycle of the clearing write. The edge
    of the count is found from irq in a first pass (sticky and counter
    count together), then the write is placed one edge before, on, and one
    edge after it. The clear applies first, so on the edge it reads 1."""
    env = await open_env(dut, seed=3, enable=False)
    group = 1
    framing = beats.counter_reg(group, FRAMING)
    await env.write_reg(beats.IRQ_ENABLE, 1 << FRAMING)

    async def counted_edge():
        # A sample taken after edge n holds irq as the count at edge n left it
        await env.wait_for(lambda: env.sample is not None and env.sample["irq"], 200, "irq after FRAMING")
        return env.edge

    # Calibration: the tail at a known edge, then irq
    tail_at = env.edge + 20
    message = env.send(group, 5, 1, 10, 1, at=tail_at - 1)
    await message.wait()
    assert message.tail_edge == tail_at, f"tail taken at {message.tail_edge}, planned {tail_at}"
    latency = await counted_edge() - tail_at
    env.log.info("FRAMING counts %d edges after the tail", latency)
    await env.quiesce()

    results = {}
    for offset in (-1, 0, 1):
        await env.write_reg(beats.STICKY, 1 << FRAMING)
        await env.write_reg(framing, 0)
        for _ in range(3):
            env.send(group, 5, 1, 10, 1)
        await env.quiesce()
        assert await env.read_reg(framing, check=True) == 3
        tail_at = env.edge + 20
        message = env.send(group, 5, 1, 10, 1, at=tail_at - 1)
        clear_at = tail_at + latency + offset
        access = cocotb.start_soon(env.access_raw(write=(framing, 0), at=clear_at))
        await message.wait()
        assert message.tail_edge == tail_at, f"tail taken at {message.tail_edge}, planned {tail_at}"
        bresp, _, _, edges = await access
        assert bresp == beats.RESP_OKAY and edges["aw"] == clear_at, f"clear taken at {edges}, planned {clear_at}"
        await env.quiesce()
        results[offset] = await env.read_reg(framing)
    assert results == {-1: 1, 0: 1, 1: 0}, f"counter after a clear one edge before, on and after the count: {results}"

    # The model applies the count at the tail, so clear both before the check
    await env.write_reg(framing, 0)
    await env.quiesce()
    await env.check_all(depth=False)
    env.finish()


@cocotb.test(timeout_time=cycles(200000), timeout_unit="ns")
async def test_depth_protocol(dut):
    env = await open_env(dut, seed=4)
    group = 0
    instr = 3
    bid = beats.entry_of(instr, BID)

    # A bid side with a few levels and an ask level past 32 bits
    orders = [(None, instr, BID, 100 - level, 10 + level) for level in range(5)]
    orders += [(None, instr, ASK, 200, beats.QTY_MAX) for _ in range(260)]
    env.snapshot(group, orders)
    await env.quiesce()
    assert env.model.state(group) == beats.LIVE
    ask = env.model.levels(group, beats.entry_of(instr, ASK))
    assert ask and ask[0][1] >= 1 << 32, f"the ask level holds {ask}, not above 32 bits"

    # Busy from the cycle after the start, and a second start refused
    await env.write_reg(beats.DEPTH_SIDE, beats.depth_side(group, bid, 2))
    _, rdata, rresp, edges = await env.access_raw(write=(beats.DEPTH_CTRL, 1), read=beats.DEPTH_CTRL, read_delay=1)
    assert edges["ar"] == edges["aw"] + 1, f"DEPTH_CTRL read taken at {edges['ar']}, write at {edges['aw']}"
    assert rresp == beats.RESP_OKAY and rdata & beats.DEPTH_BUSY, \
        f"DEPTH_CTRL read {rdata:#x} in the cycle after the start, not busy"
    bresp, _, _, second = await env.access_raw(write=(beats.DEPTH_CTRL, 1))
    assert bresp == beats.RESP_SLVERR, \
        f"a second start {second['aw'] - edges['aw']} cycles after the first was taken"
    start = env.edge
    while (await env.read_reg(beats.DEPTH_CTRL)) & beats.DEPTH_BUSY:
        assert env.edge - start < 2000, "depth read busy for 2000 cycles"
    want = env.depth_expected
    assert (await env.read_reg(beats.DEPTH_CTRL)) & beats.DEPTH_FOUND
    assert beats.to_signed(await env.read_reg(beats.DEPTH_PRICE)) == want[1]
    assert await env.read_reg(beats.DEPTH_QTY) == want[2]

    # Every level, a missing one, and the 38-bit aggregate
    for level in range(6):
        await env.depth_read(group, bid, level)
    found, price, qty = await env.depth_read(group, beats.entry_of(instr, ASK), 0)
    assert found and price == 200 and qty == 260 * beats.QTY_MAX
    found, price, qty = await env.depth_read(group, bid, 200)
    assert (found, price, qty) == (False, 0, 0)
    found, _, _ = await env.depth_read(group, beats.entry_of(7, BID), 0)
    assert not found

    # A read right behind a message sees it
    message = env.add(group, instr, BID, 101, 9)
    await message.wait()
    await env.depth_read(group, bid, 0)

    await env.quiesce()
    await env.check_all(groups=[group])
    env.finish()
