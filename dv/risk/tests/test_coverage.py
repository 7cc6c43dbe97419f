# Register reads and feed sequences that the other modules leave out

import cocotb

from risk import beats
from risk.beats import BUY, NEW
from risk.env import cycles, open_env

BID = 0
ASK = 1


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def verdict(handle):
    return "order" if handle.result == "order" else beats.REASONS[handle.reason]


async def state_is(env, group, state):
    value = await env.read_reg(beats.group_reg(group, beats.G_REF_STATE), check=True)
    assert value == state, f"group {group} feed state {value}, the case needs {state}"


async def drops_are(env, group, count):
    value = await env.read_reg(beats.group_reg(group, beats.G_REF_DROPS), check=True)
    assert value == count, f"group {group} has {value} drops, the case needs {count}"


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_register_map_reads(dut):
    """POS_SELECT read back, and reads of every hole in the map."""
    env = await open_env(dut, seed=91, emulator=False)

    # POS_SELECT keeps the last write in range
    for group, exp in ((env.groups - 1, 5), (3, 0), (0, 2)):
        await env.write_reg(beats.POS_SELECT, beats.pos_select(group, exp))
        value = await env.read_reg(beats.POS_SELECT, check=True)
        assert value == beats.pos_select(group, exp), f"POS_SELECT reads {value:#x}"
    for exp in (6, 7):
        got = await env.write_reg(beats.POS_SELECT, beats.pos_select(1, exp), resp=None)
        assert got == beats.RESP_SLVERR, f"POS_SELECT expiration {exp}: resp {got}"
        value = await env.read_reg(beats.POS_SELECT, check=True)
        assert value == beats.pos_select(0, 2), f"POS_SELECT reads {value:#x} after a refused write"

    # Unmapped words of the global block
    holes = [0x028, 0x02C, 0x050, 0x07C, 0x080, beats.rejects(18), 0x0FC]
    for addr in holes:
        await env.read_reg(addr, resp=beats.RESP_SLVERR)

    # Unmapped offsets of a group block, and groups past GROUPS
    for group in (0, env.groups - 1):
        for offset in range(0x2C, beats.GROUP_STRIDE, 4):
            await env.read_reg(beats.group_reg(group, offset), resp=beats.RESP_SLVERR)
    for addr in (beats.group_reg(env.groups, beats.G_CTRL), 0xFFC):
        await env.read_reg(addr, resp=beats.RESP_SLVERR)

    # Mapped words still read right after the holes
    for addr in (beats.ID, beats.INFO, beats.CONTROL, beats.POS_SELECT):
        await env.read_reg(addr, check=True)
    await env.quiesce()
    await env.check_state(groups=[0, env.groups - 1])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_old_tails_and_snapshots(dut):
    """Old tails and snapshot starts that are not new are dropped in LIVE and
    SYNC, and leave the book and the state as they were."""
    env = await open_env(dut, seed=92, emulator=False)
    group = 5
    await env.configure_group(group, band=0, ref_required=1)
    slots = iter(range(1024))

    async def expect(instr, price, want):
        handle = await outcome(env.send_order(NEW, next(slots), group, instr, BUY, price, 1))
        assert verdict(handle) == want, \
            f"{handle.fields}: the model gives {verdict(handle)}, the case needs {want}"

    async def update(instr, side, price, seq, **flags):
        tail = env.send_ref(group, instr, side, price, 1, seq, **flags)
        await tail.done.wait()
        await env.wait_cycles(2)

    await update(2, ASK, 100, env.next_seq(group), snapshot=True, start=True, end=True)
    await state_is(env, group, beats.REF_LIVE)
    await expect(2, 100, "order")
    last = env.ref_seq[group]

    # LIVE: the last sequence again, one far behind, and a stale snapshot start
    await update(2, ASK, 200, last)
    await update(2, ASK, 200, (last - 5) & beats.MASK32)
    await update(2, ASK, 200, (last + 0x80000000) & beats.MASK32, snapshot=True, start=True, end=True)
    await state_is(env, group, beats.REF_LIVE)
    await drops_are(env, group, 3)
    await expect(2, 101, "COLLAR")
    await expect(2, 100, "order")

    # SYNC after a new snapshot start, then the same drops
    await update(3, ASK, 50, env.next_seq(group), snapshot=True, start=True)
    await state_is(env, group, beats.REF_SYNC)
    last = env.ref_seq[group]
    await update(3, ASK, 70, last)
    await update(3, ASK, 70, (last - 1) & beats.MASK32, snapshot=True, start=True)
    await state_is(env, group, beats.REF_SYNC)
    await drops_are(env, group, 5)
    await expect(3, 50, "NO_REF")

    # The snapshot still completes in sequence
    await update(3, BID, 40, env.next_seq(group), snapshot=True, end=True)
    await state_is(env, group, beats.REF_LIVE)
    await expect(3, 51, "COLLAR")
    await expect(3, 50, "order")
    await expect(2, 100, "NO_REF")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()
