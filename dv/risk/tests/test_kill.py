# Kill sources in mid-traffic and the first order that sees each

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, SELL
from risk.env import cycles, open_env

STREAM = 40
STATUS_UNEXPECTED = 1 << 1


async def outcome(handle):
    await handle.wait()
    assert not handle.lost, f"{handle.fields} lost"
    return handle


def verdict(handle):
    return "order" if handle.result == "order" else beats.REASONS[handle.reason]


class Slots:
    """Hands out slots that no earlier case has used."""

    def __init__(self, first=0):
        self.next = first

    def take(self, count):
        first = self.next
        self.next += count
        assert self.next <= 1024, "out of slots"
        return range(first, first + count)


def stream(env, slots, group, count=STREAM, instr=0, side=BUY, at=None):
    """NEWs of quantity 1 offered back to back."""
    return [env.send_order(NEW, slot, group, instr, side, 0, 1, at=at if index == 0 else None)
            for index, slot in enumerate(slots.take(count))]


async def check_boundary(handles, edge, before, after, what):
    """Every order of the stream taken before edge gives before, every one
    from edge on gives after, and orders were taken at edge - 1 and edge."""
    for handle in handles:
        await outcome(handle)
    edges = [handle.edge for handle in handles]
    assert edge - 1 in edges and edge in edges, \
        f"{what}: no orders taken at edges {edge - 1} and {edge}, only at {edges}"
    for handle in handles:
        want = before if handle.edge < edge else after
        assert verdict(handle) == want, \
            f"{what}: {handle.fields} at edge {handle.edge} (first seeing edge {edge}) " \
            f"gives {verdict(handle)} in the model, the case needs {want}"


async def cancels_pass(env, slots, group, count=8):
    for slot in slots.take(count):
        handle = await outcome(env.send_order(CANCEL, slot, group, 0, SELL, 0, 0))
        assert handle.result == "order", f"{handle.fields}: the model rejects a CANCEL"


def last_write(env, addr):
    return [edge for edge, written, _, _ in env.writes if written == addr][-1]


async def drive_kill_in(env, level):
    """Set kill_in and return the first edge that samples the new level."""
    count = len(env.kill_changes)
    env.set_kill_in(level)
    await env.wait_for(lambda: len(env.kill_changes) > count, 10, "kill_in sampled")
    edge, sampled = env.kill_changes[-1]
    assert sampled == level
    return edge


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_kill_in(dut):
    env = await open_env(dut, seed=61, emulator=False)
    slots = Slots()
    group = 1

    handles = stream(env, slots, group)
    await env.wait_cycles(12)
    rising = await drive_kill_in(env, 1)
    await check_boundary(handles, rising + 1, "order", "KILL", "kill_in rising")
    await cancels_pass(env, slots, group)
    assert await env.read_reg(beats.STATUS, check=True) & beats.STATUS_KILL_IN

    handles = stream(env, slots, group)
    await env.wait_cycles(12)
    falling = await drive_kill_in(env, 0)
    await check_boundary(handles, falling + 1, "KILL", "order", "kill_in falling")

    # Pulses of one to three cycles, driven from the edge callback so that
    # the pin changes right after the edges we pick
    plan = {}
    env.on_edge(lambda edge: env.set_kill_in(plan[edge]) if edge in plan else None)
    for width in (1, 2, 3):
        count = len(env.kill_changes)
        handles = stream(env, slots, group, count=20)
        start = env.edge + 8
        plan.update({start: 1, start + width: 0})
        for handle in handles:
            await outcome(handle)
        (rising, _), (falling, _) = env.kill_changes[count:count + 2]
        assert falling - rising == width, f"kill_in high for {falling - rising} edges"
        killed = [handle for handle in handles if verdict(handle) == "KILL"]
        assert [handle.edge for handle in killed] == list(range(rising + 1, falling + 1)), \
            f"kill_in pulse {rising}..{falling}: the model kills {[h.edge for h in killed]}"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_kill_register(dut):
    env = await open_env(dut, seed=62, emulator=False)
    slots = Slots()
    group = 2

    handles = stream(env, slots, group)
    await env.wait_cycles(8)
    await env.set_kill(True)
    await check_boundary(handles, last_write(env, beats.CONTROL) + 1, "order", "KILL",
                         "CONTROL.KILL set")
    await cancels_pass(env, slots, group)

    handles = stream(env, slots, group)
    await env.wait_cycles(8)
    await env.set_kill(False)
    await check_boundary(handles, last_write(env, beats.CONTROL) + 1, "KILL", "order",
                         "CONTROL.KILL cleared")

    # kill_in and the register overlap, and the kill lasts while either is on
    env.set_kill_in(1)
    await env.set_kill(True)
    env.set_kill_in(0)
    await env.wait_cycles(6)
    handles = stream(env, slots, group, count=10)
    for handle in handles:
        await outcome(handle)
        assert verdict(handle) == "KILL"
    await env.set_kill(False)
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_group_kill(dut):
    """A group's kill bit set and cleared under orders that alternate between
    that group and another one."""
    env = await open_env(dut, seed=63, emulator=False)
    slots = Slots()
    killed, other = 5, 6
    ctrl = beats.group_reg(killed, beats.G_CTRL)

    for value, before, after in ((beats.G_CTRL_KILL, "order", "GROUP_KILL"),
                                 (0, "GROUP_KILL", "order")):
        handles = []
        for slot in slots.take(2 * STREAM):
            group = killed if slot % 2 else other
            handles.append(env.send_order(NEW, slot, group, 3, SELL, 0, 1))
        await env.wait_cycles(10)
        await env.write_reg(ctrl, value)
        edge = last_write(env, ctrl) + 1
        mine = [handle for handle in handles if handle.fields.group == killed]
        theirs = [handle for handle in handles if handle.fields.group == other]
        for handle in mine:
            await outcome(handle)
        for handle in theirs:
            await outcome(handle)
            assert verdict(handle) == "order"
        edges = {handle.edge for handle in mine}
        assert edges & {edge - 2, edge - 1} and edges & {edge, edge + 1}, \
            f"no orders of group {killed} taken next to edge {edge}: {sorted(edges)}"
        for handle in mine:
            want = before if handle.edge < edge else after
            assert verdict(handle) == want, f"{handle.fields} at {handle.edge}: {verdict(handle)}"
        await cancels_pass(env, slots, killed)
    await env.quiesce()
    await env.check_state(groups=[killed, other])
    env.finish()


async def error_case(env, slots, group, make_error, what):
    """An error report offered in the middle of a stream of orders. With
    KILL_ON_ERROR the fifth order after the report is the first one killed."""
    handles = stream(env, slots, group)
    error = make_error(env.edge + 10)
    await outcome(error)
    assert error.flags & ~(beats.FLAG_RELEASE >> 27), f"{what}: {error.fields} has no error flag"
    await check_boundary(handles, error.edge + 5, "order", "KILL", what)
    await cancels_pass(env, slots, group, count=4)
    await env.set_control(kill=False, kill_on_error=True)


@cocotb.test(timeout_time=cycles(80000), timeout_unit="ns")
async def test_kill_on_error(dut):
    env = await open_env(dut, seed=64, emulator=False)
    slots = Slots()
    group, other = 3, 4
    await env.set_control(kill=False, kill_on_error=True)

    # Overfill: slot 1000 holds 5, a fill of 6 arrives
    await outcome(env.send_order(NEW, 1000, other, 2, BUY, 0, 5))
    await error_case(env, slots, group,
                     lambda at: env.send_report(FILL, 1000, other, 2, BUY, 6, at=at), "overfill")

    # Unexpected: an OUT for a free slot
    await error_case(env, slots, group,
                     lambda at: env.send_report(OUT, 1001, other, 2, BUY, at=at), "unexpected")

    # Malformed: instrument 21
    await error_case(env, slots, group,
                     lambda at: env.send_report(FILL, 1002, other, 21, BUY, 1, at=at), "malformed")

    # Saturation: slot 1003 opens before the position is pushed to the top
    await outcome(env.send_order(NEW, 1003, other, 0, BUY, 0, 300))
    await env.set_control(kill=False, kill_on_error=False)
    for _ in range(256):
        await env.adjust(other, 0, 0x7FFFFFFF)
    await env.set_control(kill=False, kill_on_error=True)
    await error_case(env, slots, group,
                     lambda at: env.send_report(FILL, 1003, other, 0, BUY, 300, at=at), "saturation")

    # The same errors without KILL_ON_ERROR kill nothing
    await env.set_control(kill=False, kill_on_error=False)
    handles = stream(env, slots, group, count=20)
    env.send_report(OUT, 1001, other, 2, BUY, at=env.edge + 4)
    env.send_report(FILL, 1003, other, 0, BUY, 1, at=env.edge + 6)
    for handle in handles:
        await outcome(handle)
        assert verdict(handle) == "order"
    await env.quiesce()
    await env.check_state(groups=[group, other])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_adjust_error_kill(dut):
    """A saturating adjustment with KILL_ON_ERROR kills from J + 5, where J
    is the edge at which the adjustment is accepted."""
    env = await open_env(dut, seed=65, emulator=False)
    slots = Slots()
    group, other, exp = 7, 8, 5
    for _ in range(255):
        await env.adjust(other, exp, 0x80000000)
    await env.set_control(kill=False, kill_on_error=True)

    # The adjustment that reaches -2^39 exactly is no error
    handles = stream(env, slots, group, count=20)
    await env.wait_cycles(6)
    await env.write_reg(beats.POS_ADJUST, 0x80000000)
    for handle in handles:
        await outcome(handle)
        assert verdict(handle) == "order"
    assert env.model.position(other, exp, env.edge)[0] == -(1 << 39)

    handles = stream(env, slots, group)
    await env.wait_cycles(8)
    await env.write_reg(beats.POS_ADJUST, 0xFFFFFFFF)
    accepted = last_write(env, beats.POS_ADJUST) + 1
    await check_boundary(handles, accepted + 5, "order", "KILL", "saturating adjustment")
    await cancels_pass(env, slots, group)
    await env.quiesce()
    await env.check_state(groups=[group, other])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_reset_sets_kill(dut):
    """A reset in mid-traffic leaves the gate killed until software clears
    the kill, and cancels pass meanwhile."""
    env = await open_env(dut, seed=66, emulator=True)
    slots = Slots()
    group = 0
    stream(env, slots, group, count=60)
    await env.wait_cycles(25)
    await env.reset(cycles=3)

    # Order entry still answers orders from before the reset
    env.emulator.enabled = False
    await env.wait_for(lambda: env.pending_orders() == 0, 200, "orders after the reset")
    assert await env.read_reg(beats.CONTROL, check=True) & beats.CONTROL_KILL
    await env.configure_group(group)
    handles = stream(env, slots, group, count=10)
    for handle in handles:
        await outcome(handle)
        assert verdict(handle) == "KILL"
    await cancels_pass(env, slots, group)
    await env.set_kill(False)
    handles = stream(env, slots, group, count=10)
    for handle in handles:
        await outcome(handle)
        assert verdict(handle) == "order"
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_error_kill_meets_kill_on_error_write(dut):
    """An unexpected report accepted at X, whose error kill falls at X + 5,
    against a write of CONTROL that sets or clears KILL_ON_ERROR and takes
    effect at X + 4, X + 5 or X + 6. Orders follow the report in every
    cycle."""
    env = await open_env(dut, seed=67, emulator=False)
    slots = Slots()
    group, other = 9, 10
    irq = {}
    model_irq = {}

    def record(edge):
        irq[edge] = env.sample["irq"]
        model_irq[edge] = env.model.irq(edge)

    env.on_edge(record)
    await env.write_reg(beats.IRQ_ENABLE, STATUS_UNEXPECTED)

    for old, new in ((0, beats.CONTROL_KILL_ON_ERROR), (beats.CONTROL_KILL_ON_ERROR, 0)):
        for offset in (-1, 0, 1):
            await env.write_reg(beats.CONTROL, old)
            await env.write_reg(beats.STATUS, 0x7)
            await env.quiesce()
            assert not env.sample["irq"], "irq high before the case"
            unexpected = env.model.read(beats.UNEXPECTED, env.edge)[0]

            x = env.edge + 12
            effect = x + 5 + offset
            report = env.send_report(OUT, 900, other, 2, BUY, at=x)
            handles = stream(env, slots, group, count=10, at=x + 1)
            access = cocotb.start_soon(env.access_raw(write=(beats.CONTROL, new), at=effect - 1))
            bresp, _, _, edges = await access
            await outcome(report)
            for handle in handles:
                await outcome(handle)
            await env.quiesce()

            what = f"KILL_ON_ERROR {old >> 1} to {new >> 1} taking effect at X {effect - x:+d}"
            assert report.edge == x, f"{what}: report taken at {report.edge}, planned {x}"
            assert report.flags & (beats.FLAG_UNEXPECTED >> 27), f"{what}: {report.fields} not unexpected"
            assert max(edges["aw"], edges["w"]) + 1 == effect and bresp == beats.RESP_OKAY, \
                f"{what}: CONTROL write taken at {edges}, resp {bresp}"
            assert [handle.edge for handle in handles] == list(range(x + 1, x + 11)), \
                f"{what}: orders taken at {[handle.edge for handle in handles]}"

            # The value in force just before X + 5 decides. A write at X + 5
            # loses to the kill, one at X + 6 clears it again.
            judged = new if effect <= x + 4 else old
            latched = bool(judged & beats.CONTROL_KILL_ON_ERROR)
            held = latched and effect <= x + 5
            for handle in handles:
                killed = latched and handle.edge >= x + 5 and (held or handle.edge < effect)
                want = "KILL" if killed else "order"
                assert verdict(handle) == want, \
                    f"{what}: order at X + {handle.edge - x} gives {verdict(handle)} in the model, " \
                    f"the case needs {want}"
            control = new | (beats.CONTROL_KILL if held else 0)
            assert env.model.read(beats.CONTROL, env.edge)[0] == control, f"{what}: model CONTROL"
            assert await env.read_reg(beats.CONTROL, check=True) == control, f"{what}: CONTROL"
            assert await env.read_reg(beats.STATUS, check=True) == STATUS_UNEXPECTED, f"{what}: STATUS"
            assert await env.read_reg(beats.UNEXPECTED, check=True) == unexpected + 1, f"{what}: UNEXPECTED"

            # The pin sampled for edge N shows the status left by edge N - 1,
            # so irq rises at X + 6 after the unexpected bit set at X + 5
            assert not model_irq[x + 4] and model_irq[x + 5], f"{what}: model irq"
            for edge in range(x, max(irq) + 1):
                assert irq[edge] == model_irq[edge - 1], \
                    f"{what}: irq sampled {irq[edge]} at X + {edge - x}, the model gives {int(model_irq[edge - 1])}"

    await env.write_reg(beats.CONTROL, 0)
    await env.write_reg(beats.STATUS, 0x7)
    await env.quiesce()
    await env.check_state(groups=[group, other])
    env.finish()
