# Every reject reason at its boundary, run below the product size

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, REPLACE, REPLACED, SELL
from risk.env import cycles, open_env

TOP = (1 << 31) - 1
BOTTOM = -(1 << 31)


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def verdict(handle):
    return "order" if handle.result == "order" else beats.REASONS[handle.reason]


async def order(env, op, slot, group, instr, side, price, qty, want, **options):
    handle = await outcome(env.send_order(op, slot, group, instr, side, price, qty, **options))
    assert verdict(handle) == want, \
        f"{handle.fields}: the model gives {verdict(handle)}, the case needs {want}"
    return handle


async def report(env, typ, slot, group, instr, side, qty=0, done=False):
    return await outcome(env.send_report(typ, slot, group, instr, side, qty, done))


async def settle(env, tail):
    """Wait for a reference update to be taken."""
    await tail.done.wait()
    await env.wait_cycles(2)


def needs_reduced_size(env):
    # GROUP and SLOT_RANGE can only be reached with spare field codes
    assert env.groups < 16 and env.slots < 1024, \
        f"needs GROUPS below 16 and SLOTS below 1024, runs at {env.groups} and {env.slots}"


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_format_codes(dut):
    env = await open_env(dut, seed=21, emulator=False)
    needs_reduced_size(env)
    bad_group, bad_slot = env.groups, env.slots
    last_slot = env.slots - 1

    cases = [
        (0, 1, 0, 0, BUY, 1, "OPCODE"),
        (4, 1, 0, 0, BUY, 1, "OPCODE"),
        (5, 1, 0, 0, SELL, 1, "OPCODE"),
        (6, 1, 0, 0, BUY, 1, "OPCODE"),
        (7, 1, 0, 0, BUY, 1, "OPCODE"),
        (0, 1023, 15, 31, BUY, 0, "OPCODE"),
        (NEW, 1, bad_group, 0, BUY, 1, "GROUP"),
        (NEW, 1, 15, 31, BUY, 0, "GROUP"),
        (REPLACE, 1023, bad_group, 21, SELL, 0, "GROUP"),
        (NEW, 1, 0, 21, BUY, 1, "INSTRUMENT"),
        (NEW, 1, 0, 31, BUY, 0, "INSTRUMENT"),
        (REPLACE, bad_slot, 0, 21, SELL, 0, "INSTRUMENT"),
        (NEW, 1, 0, 20, BUY, 0, "ZERO_QTY"),
        (REPLACE, 1023, 0, 0, SELL, 0, "ZERO_QTY"),
        (NEW, bad_slot, 0, 20, BUY, 1, "SLOT_RANGE"),
        (NEW, 1023, 0, 20, BUY, 1, "SLOT_RANGE"),
        (REPLACE, bad_slot, 0, 0, SELL, 1, "SLOT_RANGE"),
        (NEW, last_slot, 0, 20, SELL, 1, "order"),
    ]
    for op, slot, group, instr, side, qty, want in cases:
        await order(env, op, slot, group, instr, side, -7, qty, want, reserved=0x1FFFF)

    # Checks after the format still see the slot field in range
    await order(env, REPLACE, last_slot, 0, 20, SELL, -7, 0, "ZERO_QTY")
    await order(env, REPLACE, last_slot, 0, 20, SELL, -7, 2, "order")
    await env.quiesce()
    await env.check_state(groups=[0, env.groups - 1])
    env.finish()


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_slot_codes(dut):
    env = await open_env(dut, seed=22, emulator=False)
    group, instr, side, slot = 3, beats.spread(2, 4), SELL, 17

    await order(env, REPLACE, slot, group, instr, side, 0, 5, "NOT_OPEN")
    await order(env, NEW, slot, group, instr, side, 0, 10, "order")
    await order(env, NEW, slot, group, instr, side, 0, 10, "SLOT_BUSY")
    await order(env, NEW, slot, group + 1, 0, BUY, 0, 10, "SLOT_BUSY")
    await order(env, REPLACE, slot, group + 1, instr, side, 0, 5, "MISMATCH")
    await order(env, REPLACE, slot, group, instr + 1, side, 0, 5, "MISMATCH")
    await order(env, REPLACE, slot, group, instr, BUY, 0, 5, "MISMATCH")
    await order(env, REPLACE, slot, group, instr, side, 0, 5, "order")
    await order(env, REPLACE, slot, group, instr, side, 0, 6, "PENDING")
    await order(env, REPLACE, slot, group, instr, BUY, 0, 6, "MISMATCH")

    # An OUT with the replace pending leaves the slot closing
    await report(env, OUT, slot, group, instr, side)
    await order(env, NEW, slot, group, instr, side, 0, 10, "SLOT_BUSY")
    await order(env, REPLACE, slot, group, instr, side, 0, 10, "NOT_OPEN")
    await report(env, REPLACED, slot, group, instr, side)
    await order(env, REPLACE, slot, group, instr, side, 0, 10, "NOT_OPEN")

    # Slot checks come after the format and before the kill
    await order(env, NEW, slot, group, instr, side, 0, 7, "order")
    await env.set_kill(True)
    await order(env, NEW, slot, group, instr, side, 0, 0, "ZERO_QTY")
    await order(env, NEW, slot, group, instr, side, 0, 7, "SLOT_BUSY")
    await order(env, REPLACE, slot + 1, group, instr, side, 0, 7, "NOT_OPEN")
    await order(env, REPLACE, slot, group, instr, BUY, 0, 7, "MISMATCH")
    await order(env, NEW, slot + 1, group, instr, side, 0, 7, "KILL")
    await order(env, REPLACE, slot, group, instr, side, 0, 7, "KILL")
    await env.quiesce()
    await env.check_state(groups=[group, group + 1])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_check_priority(dut):
    """One order fails every check from KILL to THROTTLE, and the causes are
    taken away one at a time."""
    env = await open_env(dut, seed=23, emulator=False)
    group, instr, slot = 5, 4, 40
    await env.configure_group(group, long=100, short=100, max_qty=50, band=5,
                              mask=beats.MASK_ALL & ~(1 << instr), kill=1, burst=0, period=100)
    await settle(env, env.send_snapshot(group, [(instr, 1, 200, 1)]))
    await env.set_kill(True)

    async def expect(want):
        await order(env, NEW, slot, group, instr, BUY, 300, 120, want)

    await expect("KILL")
    await env.set_kill(False)
    await expect("GROUP_KILL")
    await env.write_reg(beats.group_reg(group, beats.G_CTRL), beats.G_CTRL_REF_REQUIRED)
    await expect("DISABLED")
    await env.write_reg(beats.group_reg(group, beats.G_MASK), beats.MASK_ALL)
    await expect("MAX_QTY")
    await env.write_reg(beats.group_reg(group, beats.G_MAX_QTY), 120)
    await expect("COLLAR")
    await env.write_reg(beats.group_reg(group, beats.G_BAND), 100)
    await expect("POSITION")
    await env.write_reg(beats.group_reg(group, beats.G_LONG), 120)
    await expect("THROTTLE")
    await env.write_reg(beats.group_reg(group, beats.G_THROTTLE), beats.throttle(1, 100))
    await expect("order")

    # Without a reference, NO_REF takes the collar's place
    other = 6
    await order(env, NEW, slot + 1, group, other, BUY, 300, 121, "MAX_QTY")
    await order(env, NEW, slot + 1, group, other, BUY, 300, 120, "NO_REF")
    await env.write_reg(beats.group_reg(group, beats.G_CTRL), 0)
    await order(env, NEW, slot + 1, group, other, BUY, 300, 120, "POSITION")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_max_qty(dut):
    env = await open_env(dut, seed=24, emulator=False)
    group = 7
    await env.configure_group(group, max_qty=50)
    await order(env, NEW, 0, group, 1, BUY, 0, 51, "MAX_QTY")
    await order(env, NEW, 0, group, 1, BUY, 0, 50, "order")
    await order(env, REPLACE, 0, group, 1, BUY, 0, 51, "MAX_QTY")
    await order(env, REPLACE, 0, group, 1, BUY, 0, 50, "order")
    await report(env, REPLACED, 0, group, 1, BUY)

    await env.configure_group(group, long=beats.MASK32, short=beats.MASK32, max_qty=beats.QTY_MAX)
    await order(env, NEW, 1, group, beats.spread(0, 5), SELL, 0, beats.QTY_MAX, "order")
    await order(env, REPLACE, 0, group, 1, BUY, 0, beats.QTY_MAX, "order")

    await env.configure_group(group, long=beats.MASK32, short=beats.MASK32, max_qty=0)
    await order(env, NEW, 2, group, 2, BUY, 0, 1, "MAX_QTY")
    await order(env, REPLACE, 1, group, beats.spread(0, 5), SELL, 0, 1, "MAX_QTY")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_masks(dut):
    env = await open_env(dut, seed=25, emulator=False)
    group = 8
    for instr in range(beats.INSTRUMENTS):
        await env.write_reg(beats.group_reg(group, beats.G_MASK), beats.MASK_ALL & ~(1 << instr))
        neighbour = (instr + 1) % beats.INSTRUMENTS
        await order(env, NEW, 2 * instr, group, instr, instr & 1, 0, 1, "DISABLED")
        await order(env, NEW, 2 * instr + 1, group, neighbour, BUY, 0, 1, "order")
    await env.write_reg(beats.group_reg(group, beats.G_MASK), 0)
    await order(env, REPLACE, 1, group, 1, BUY, 0, 1, "DISABLED")
    await order(env, NEW, 100, group, 20, SELL, 0, 1, "DISABLED")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_collar_boundaries(dut):
    """The collar at reference plus or minus the band and one past, for buys
    and sells, with each choice of reference."""
    env = await open_env(dut, seed=26, emulator=False)
    group, band = 2, 5
    await env.configure_group(group, band=band)
    instruments = (3, beats.spread(1, 2))
    await settle(env, env.send_snapshot(group, [(0, 0, 0, 0)]))

    slot = 0
    for instr in instruments:
        cases = [
            # quotes (bid, ask) with None for no quote, then the edges
            ((None, 100), 105, 95),
            ((100, None), 105, 95),
            ((90, 100), 105, 85),
            ((None, -100), -95, -105),
            ((-3, None), 2, -8),
        ]
        for (bid, ask), buy_edge, sell_edge in cases:
            await env.send_quote(group, instr, 0, bid or 0, 0 if bid is None else 4).done.wait()
            await settle(env, env.send_quote(group, instr, 1, ask or 0, 0 if ask is None else 4))
            await order(env, NEW, slot, group, instr, BUY, buy_edge + 1, 1, "COLLAR")
            await order(env, NEW, slot, group, instr, BUY, buy_edge, 1, "order")
            await order(env, NEW, slot + 1, group, instr, SELL, sell_edge - 1, 1, "COLLAR")
            await order(env, NEW, slot + 1, group, instr, SELL, sell_edge, 1, "order")
            await order(env, REPLACE, slot, group, instr, BUY, buy_edge + 1, 1, "COLLAR")
            await order(env, REPLACE, slot + 1, group, instr, SELL, sell_edge, 2, "order")
            slot += 2

    # No quote left: the collar is skipped unless a reference is required
    instr = instruments[0]
    await env.send_quote(group, instr, 0, 0, 0).done.wait()
    await settle(env, env.send_quote(group, instr, 1, 0, 0))
    await order(env, NEW, slot, group, instr, BUY, TOP, 1, "order")
    await order(env, NEW, slot + 1, group, instr, SELL, BOTTOM, 1, "order")
    await env.write_reg(beats.group_reg(group, beats.G_CTRL), beats.G_CTRL_REF_REQUIRED)
    await order(env, NEW, slot + 2, group, instr, BUY, 0, 1, "NO_REF")
    await order(env, NEW, slot + 2, group, instr, SELL, 0, 1, "NO_REF")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_collar_price_limits(dut):
    """Reference and band near the ends of their ranges, where a sum that
    wraps would pass or fail the wrong orders."""
    env = await open_env(dut, seed=27, emulator=False)
    group = 1
    band_reg = beats.group_reg(group, beats.G_BAND)
    await settle(env, env.send_snapshot(group, [(0, 1, BOTTOM, 1), (1, 0, TOP, 1),
                                                (2, 1, TOP, 1), (4, 0, BOTTOM, 1)]))

    # Ask at the bottom: the bound is the band minus 2^31
    await env.write_reg(band_reg, 0xFFFFFFFE)
    await order(env, NEW, 0, group, 0, BUY, TOP, 1, "COLLAR")
    await order(env, NEW, 0, group, 0, BUY, TOP - 1, 1, "order")
    await env.write_reg(band_reg, 0xFFFFFFFF)
    await order(env, NEW, 1, group, 0, BUY, TOP, 1, "order")
    await env.write_reg(band_reg, 0)
    await order(env, NEW, 2, group, 0, BUY, BOTTOM + 1, 1, "COLLAR")
    await order(env, NEW, 2, group, 0, BUY, BOTTOM, 1, "order")
    await order(env, NEW, 3, group, 0, SELL, BOTTOM, 1, "order")

    # Bid at the top
    await order(env, NEW, 4, group, 1, SELL, TOP - 1, 1, "COLLAR")
    await order(env, NEW, 4, group, 1, SELL, TOP, 1, "order")
    await env.write_reg(band_reg, 0xFFFFFFFE)
    await order(env, NEW, 5, group, 1, SELL, BOTTOM, 1, "COLLAR")
    await order(env, NEW, 5, group, 1, SELL, BOTTOM + 1, 1, "order")
    await env.write_reg(band_reg, 0xFFFFFFFF)
    await order(env, NEW, 6, group, 1, SELL, BOTTOM, 1, "order")

    # Ask at the top plus a band, which a 32-bit sum would wrap negative
    await env.write_reg(band_reg, 1)
    await order(env, NEW, 7, group, 2, BUY, TOP, 1, "order")
    await order(env, NEW, 8, group, 2, BUY, BOTTOM, 1, "order")
    await order(env, NEW, 9, group, 2, SELL, BOTTOM, 1, "COLLAR")
    await order(env, NEW, 9, group, 2, SELL, TOP - 1, 1, "order")

    # Bid at the bottom minus a band
    await order(env, NEW, 10, group, 4, SELL, BOTTOM, 1, "order")
    await order(env, NEW, 11, group, 4, SELL, TOP, 1, "order")
    await order(env, NEW, 12, group, 4, BUY, TOP, 1, "COLLAR")
    await order(env, NEW, 12, group, 4, BUY, BOTTOM + 1, 1, "order")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_position_boundaries(dut):
    """The limit reached exactly and by one more, on a bought and a sold
    leg and on each leg of a spread."""
    env = await open_env(dut, seed=28, emulator=False)
    group = 4
    await env.configure_group(group, long=1000, short=600)

    # Bought and sold legs of outright 2, then a fill moves the position
    await order(env, NEW, 0, group, 2, BUY, 0, 600, "order")
    await order(env, NEW, 1, group, 2, BUY, 0, 401, "POSITION")
    await order(env, NEW, 1, group, 2, BUY, 0, 400, "order")
    await order(env, NEW, 2, group, 2, SELL, 0, 601, "POSITION")
    await order(env, NEW, 2, group, 2, SELL, 0, 600, "order")
    await report(env, FILL, 0, group, 2, BUY, 300)
    await order(env, NEW, 3, group, 2, BUY, 0, 1, "POSITION")
    await order(env, NEW, 3, group, 2, SELL, 0, 301, "POSITION")
    await order(env, NEW, 3, group, 2, SELL, 0, 300, "order")
    await order(env, NEW, 4, group, 2, SELL, 0, 1, "POSITION")

    # Spread (0,3) bought: its sold leg 3 binds
    spread = beats.spread(0, 3)
    await order(env, NEW, 10, group, 3, SELL, 0, 500, "order")
    await order(env, NEW, 11, group, spread, BUY, 0, 101, "POSITION")
    await order(env, NEW, 11, group, spread, BUY, 0, 100, "order")
    await order(env, NEW, 12, group, 3, SELL, 0, 1, "POSITION")

    # ... and then its bought leg 0
    await order(env, NEW, 13, group, 0, BUY, 0, 890, "order")
    await report(env, OUT, 10, group, 3, SELL)
    await order(env, NEW, 14, group, spread, BUY, 0, 11, "POSITION")
    await order(env, NEW, 14, group, spread, BUY, 0, 10, "order")

    # Spread (1,4) sold: leg 4 is bought and leg 1 sold
    spread = beats.spread(1, 4)
    await order(env, NEW, 20, group, 4, BUY, 0, 990, "order")
    await order(env, NEW, 21, group, spread, SELL, 0, 11, "POSITION")
    await order(env, NEW, 21, group, spread, SELL, 0, 10, "order")
    await report(env, OUT, 20, group, 4, BUY)
    await order(env, NEW, 22, group, 1, SELL, 0, 580, "order")
    await order(env, NEW, 23, group, spread, SELL, 0, 11, "POSITION")
    await order(env, NEW, 23, group, spread, SELL, 0, 10, "order")

    # A replace raises by the rise over the leaves only
    await order(env, REPLACE, 23, group, spread, SELL, 0, 11, "POSITION")
    await order(env, REPLACE, 23, group, spread, SELL, 0, 10, "order")
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_throttle_edges(dut):
    """The last token, the refill edge and refills lost at the burst size,
    with every order offered at a chosen edge."""
    env = await open_env(dut, seed=29, emulator=False)
    group, period = 6, 50
    await env.configure_group(group, long=100)
    await env.write_reg(beats.group_reg(group, beats.G_THROTTLE), beats.throttle(2, period))
    write_edge = [edge for edge, addr, _, _ in env.writes
                  if addr == beats.group_reg(group, beats.G_THROTTLE)][-1]
    filled = write_edge + 1

    # Offsets from the fill at W, each with its opcode, slot and quantity
    plan = [
        (20, NEW, 0, 101, "POSITION"),
        (21, NEW, 1, 1, "order"),
        (22, NEW, 2, 1, "order"),
        (23, NEW, 3, 1, "THROTTLE"),
        (49, NEW, 3, 1, "THROTTLE"),
        (50, NEW, 5, 1, "order"),
        (51, NEW, 6, 1, "THROTTLE"),
        (99, NEW, 6, 1, "THROTTLE"),
        (100, NEW, 8, 1, "order"),
        (300, NEW, 9, 1, "order"),
        (301, NEW, 10, 1, "order"),
        (302, NEW, 11, 1, "THROTTLE"),
        (349, NEW, 11, 1, "THROTTLE"),
        (350, NEW, 13, 1, "order"),
        # Full again at 549, and the token taken there is back at 550
        (549, NEW, 14, 1, "order"),
        (550, NEW, 15, 1, "order"),
        (551, NEW, 16, 1, "order"),
        (552, NEW, 17, 1, "THROTTLE"),
        # A REPLACE takes a token too, a CANCEL does not
        (650, REPLACE, 1, 1, "order"),
        (651, REPLACE, 2, 1, "order"),
        (652, CANCEL, 2, 1, "order"),
        (653, REPLACE, 5, 1, "THROTTLE"),
    ]
    assert env.edge < filled + plan[0][0] - 2, "the plan starts too early"
    handles = []
    for offset, op, slot, qty, _ in plan:
        handles.append(env.send_order(op, slot, group, 0, BUY, 7, qty, at=filled + offset))
    for handle, (offset, *_, want) in zip(handles, plan):
        await outcome(handle)
        assert handle.edge == filled + offset, \
            f"{handle.fields} taken at edge {handle.edge}, offered for edge {filled + offset}"
        assert verdict(handle) == want, f"{handle.fields} at W + {offset}: the model gives " \
                                        f"{verdict(handle)}, the case needs {want}"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_cancel_under_kill(dut):
    """A CANCEL passes whatever its fields, under every kind of kill."""
    env = await open_env(dut, seed=30, emulator=False)
    rng = env.rng
    group = 9
    await env.configure_group(group, kill=1, max_qty=0, mask=0)
    await env.set_kill(True)
    env.set_kill_in(1)
    await env.wait_cycles(4)

    await order(env, NEW, 5, group, 0, BUY, 0, 1, "KILL")
    for _ in range(60):
        word = beats.order(CANCEL, rng.randrange(1024), rng.randrange(16), rng.randrange(32),
                           rng.randrange(2), rng.getrandbits(32), rng.choice([0, 1, beats.QTY_MAX]),
                           rng.getrandbits(32), rng.getrandbits(17))
        handle = await outcome(env.send_raw_order(word))
        assert handle.result == "order", f"{handle.fields}: the model rejects a CANCEL"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_position_select_range(dut):
    """POS_SELECT refuses a group past GROUPS and an expiration past 5, and
    the leg reads and adjustments then stay on the leg selected before."""
    env = await open_env(dut, seed=33, emulator=False)
    needs_reduced_size(env)
    group, exp = env.groups - 1, 3
    await env.configure_group(group, long=5000, short=5000)

    # Position, B and S of the leg all nonzero, the position negative
    await order(env, NEW, 0, group, exp, BUY, 0, 700, "order")
    await order(env, NEW, 1, group, exp, SELL, 0, 900, "order")
    await report(env, FILL, 1, group, exp, SELL, 250)
    await env.adjust(group, exp, -40)
    await env.quiesce()
    position, bought, sold = env.model.position(group, exp, env.edge)
    assert position < 0 and bought and sold, f"leg holds {position}, {bought}, {sold}"

    selected = beats.pos_select(group, exp)
    refused = [(bad, exp) for bad in range(env.groups, 16)]
    refused += [(group, 6), (group, 7), (15, 7), (0, 6)]
    for bad_group, bad_exp in refused:
        await env.write_reg(beats.POS_SELECT, beats.pos_select(bad_group, bad_exp),
                            resp=beats.RESP_SLVERR)
        value = await env.read_reg(beats.POS_SELECT, check=True)
        assert value == selected, \
            f"POS_SELECT reads {value:#x} after refusing group {bad_group} expiration {bad_exp}"
        for addr in (beats.POS_LO, beats.POS_HI, beats.BUY_LO, beats.BUY_HI, beats.SELL_LO,
                     beats.SELL_HI):
            await env.read_reg(addr, check=True)

    # An adjustment after a refused select moves the leg selected before
    await env.write_reg(beats.POS_SELECT, beats.pos_select(group, 7), resp=beats.RESP_SLVERR)
    await env.write_reg(beats.POS_ADJUST, 55)
    await env.quiesce()
    assert env.model.position(group, exp, env.edge)[0] == position + 55
    await env.check_state(groups=[group])
    env.finish()
