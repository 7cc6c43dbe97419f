# Reset alone, in mid-traffic and with an access in the first cycle after it

import cocotb

from risk import beats
from risk.beats import BUY, CANCEL, FILL, NEW, OUT, SELL
from risk.env import cycles, open_env

REASON_KILL = beats.REASON["KILL"]


@cocotb.test(timeout_time=cycles(30000), timeout_unit="ns")
async def test_reset_alone(dut):
    env = await open_env(dut, seed=31, emulator=False, long=500, short=500, max_qty=99, band=7)
    group = 6
    for slot in range(4):
        await env.send_order(NEW, slot, group, slot, BUY, 0, 10).wait()
    await env.send_report(FILL, 0, group, 0, BUY, 4).wait()
    await env.adjust(group, 3, -77)
    await env.write_reg(beats.IRQ_ENABLE, 0x7)
    await env.quiesce()

    await env.reset(cycles=3)
    await env.quiesce()
    assert await env.read_reg(beats.ID, check=True) == 0x52534B31
    await env.read_reg(beats.INFO, check=True)
    await env.check_state()

    # Killed after reset
    handle = await env.send_order(NEW, 0, group, 0, BUY, 0, 10).wait()
    assert handle.reason == REASON_KILL
    await env.set_kill(False)
    handle = await env.send_order(NEW, 0, group, 0, BUY, 0, 10).wait()
    assert handle.reason == beats.REASON["MAX_QTY"]
    await env.quiesce()
    env.finish()


@cocotb.test(timeout_time=cycles(60000), timeout_unit="ns")
async def test_reset_in_mid_traffic(dut):
    """Order entry keeps its orders through a reset of the gate. Its fills then
    land on unknown slots, the strategy cancels what it had open, software
    loads the positions while fills race the load, and orders are rejected
    until the kill is cleared."""
    env = await open_env(dut, seed=32, long=5000, short=5000)
    rng = env.rng
    emulator = env.emulator
    emulator.policies = {"fill": 1, "rest": 3}
    emulator.delay = (20, 200)
    groups = [0, 1]
    instruments = [0, 3, beats.spread(0, 3), beats.spread(2, 4)]
    strategy = {}

    def track(handle):
        fields = handle.fields
        if handle.port == "order" and fields.op == NEW and handle.result == "order":
            strategy[fields.slot] = (fields.group, fields.instr, fields.side)

    env.on_accept(track)
    for slot in range(40):
        env.send_order(NEW, slot, rng.choice(groups), rng.choice(instruments), rng.randint(0, 1), 100,
                       rng.randint(5, 60), gap=rng.randint(0, 3))
    await env.wait_cycles(400)

    # Traffic in both directions
    for slot in range(40, 60):
        env.send_order(NEW, slot, rng.choice(groups), rng.choice(instruments), rng.randint(0, 1), 100, 10)
    for entry in emulator.live_orders()[:6]:
        emulator.fill(entry, 1)
    await env.wait_cycles(3)
    assert env.pending_orders() and env.pending_reports(), "no traffic queued at the reset"
    loaded = {(group, exp): env.model.position(group, exp, env.edge)[0]
              for group in groups for exp in range(beats.EXPIRATIONS)}
    open_before = dict(strategy)
    lost_before = env.scoreboard.lost
    await env.reset(cycles=5)
    assert env.scoreboard.lost > lost_before, "nothing was in flight at the reset"
    strategy.clear()

    # Kill rejects and cancels
    kill_checked = []
    for slot, (group, instr, side) in sorted(open_before.items()):
        kill_checked.append(env.send_order(NEW, 900 + slot % 100, group, instr, side, 100, 1))
        env.send_order(CANCEL, slot, group, instr, side, 0, 0)

    # Position load racing fills
    async def load():
        for (group, exp), position in loaded.items():
            if position:
                await env.adjust(group, exp, position)

    loading = cocotb.start_soon(load())
    while not loading.done():
        for entry in emulator.live_orders():
            if entry.leaves > 1 and rng.random() < 0.3:
                emulator.fill(entry, 1)
        await env.wait_cycles(rng.randint(2, 8))
    await loading
    await env.quiesce()
    assert all(handle.reason == REASON_KILL for handle in kill_checked)
    await env.check_state(groups=groups)

    # Limits loaded, kill cleared
    await env.open_gate(groups=groups, long=5000, short=5000)
    fresh = [env.send_order(NEW, slot, 0, 0, SELL, 100, 5) for slot in range(100, 110)]
    await env.quiesce()
    assert all(handle.result == "order" for handle in fresh)
    unexpected = await env.read_reg(beats.UNEXPECTED, check=True)
    assert unexpected > 0, "no report landed on an unknown slot"
    await env.check_state(groups=groups)
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_first_cycle_after_reset(dut):
    env = await open_env(dut, seed=33, emulator=False)
    group = 2

    async def offer_all(end, ports):
        handles = {}
        if "order" in ports:
            handles["order"] = env.send_order(CANCEL, 17, group, 0, BUY, 0, 0, at=end)
        if "exec" in ports:
            handles["exec"] = env.send_report(OUT, 17, group, 4, SELL, at=end)
        if "ref" in ports:
            handles["ref"] = env.send_ref_beat(beats.ref_head(1, BUY, 50, 3, True), 0, group, at=end)
            env.send_ref_beat(beats.ref_tail(env.next_seq(group), True, True), 1, group)
        if "write" in ports:
            handles["write"] = cocotb.start_soon(env.access_raw(write=(beats.IRQ_ENABLE, 0x5), at=end))
        if "read" in ports:
            handles["read"] = cocotb.start_soon(env.access_raw(read=beats.ID, at=end))
        return handles

    port_sets = [("order", "exec", "ref", "write", "read"), ("order",), ("exec",), ("ref",), ("write",),
                 ("read",), ("order", "exec")]
    for ports in port_sets:
        end = env.begin_reset(cycles=4)
        handles = await offer_all(end, ports)
        await env.wait_edge(end + 40)
        taken = {}
        for port, handle in handles.items():
            if port in ("order", "exec"):
                await handle.wait()
                assert handle.accepted and not handle.lost
                taken[port] = handle.edge
            elif port == "ref":
                taken[port] = handle.edge
            else:
                bresp, rdata, rresp, edges = await handle
                if port == "write":
                    assert bresp == beats.RESP_OKAY
                    taken[port] = max(edges["aw"], edges["w"])
                else:
                    assert rresp == beats.RESP_OKAY and rdata == 0x52534B31, f"ID read {rdata:#x}"
                    taken[port] = edges["ar"]
        env.log.info("reset ending at edge %d, first handshakes %s", end, taken)
        assert taken.get("ref", end) == end, "the reference feed was not ready in the first cycle"
        if len(ports) == 1:
            assert taken[ports[0]] == end, f"{ports[0]} taken {taken[ports[0]] - end} edges late"
        await env.quiesce()
        await env.check_state(groups=[group])

    # First order sees the kill
    end = env.begin_reset(cycles=2)
    handle = env.send_order(NEW, 3, group, 1, BUY, 0, 1, at=end)
    await handle.wait()
    assert handle.reason == REASON_KILL
    await env.quiesce()
    env.finish()


def record_status(env):
    """Expected STATUS at every edge, taken before later transactions move
    the model on."""
    status = {}

    def record(edge):
        status[edge] = env.model.read(beats.STATUS, edge)[0]

    env.on_edge(record)
    return status


def orders_from(env, group, first, count):
    """NEWs of quantity 1 offered one per cycle from edge first."""
    return [env.send_order(NEW, slot, group, 0, BUY, 0, 1, at=first if slot == 0 else None)
            for slot in range(count)]


async def judge_orders(handles, first, need, what):
    for handle in handles:
        await handle.wait()
        assert handle.accepted and not handle.lost, f"{what}: {handle.fields} lost"
    edges = [handle.edge for handle in handles]
    assert edges == list(range(first, first + len(handles))), \
        f"{what}: orders taken at {edges}, not one per cycle from edge {first}"
    for handle in handles:
        want = need(handle.edge)
        got = beats.REASONS[handle.reason]
        assert got == want, f"{what}: order at edge {handle.edge} gives {got} in the model, " \
                            f"the case needs {want}"


def check_status_read(status, access, need, what):
    _, rdata, rresp, edges = access
    edge = edges["ar"]
    want = beats.STATUS_KILL_IN if need(edge) else 0
    assert status[edge] == want, \
        f"{what}: STATUS read at edge {edge} is {status[edge]:#x} in the model, the case needs {want:#x}"
    assert rresp == beats.RESP_OKAY and rdata == want, \
        f"{what}: STATUS read with AR at edge {edge} returned {rdata:#x}, expected {want:#x}"


async def read_after_reset(env, end, distance):
    """A STATUS read distance edges after the reset ends. With distance 0
    a write clearing CONTROL is offered with it."""
    if distance == 0:
        access = await env.access_raw(write=(beats.CONTROL, 0), read=beats.STATUS, at=end)
        bresp, _, _, edges = access
        assert max(edges["aw"], edges["w"]) == end and bresp == beats.RESP_OKAY, \
            f"reset ending at edge {end}: CONTROL write taken at {edges}, resp {bresp}"
    else:
        access = await env.access_raw(read=beats.STATUS, at=end + distance)
        await env.write_reg(beats.CONTROL, 0)
    assert access[3]["ar"] == end + distance, \
        f"reset ending at edge {end}: STATUS read taken at edge {access[3]['ar']}"
    return access


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_kill_in_through_reset(dut):
    """kill_in held high through a reset. Orders are offered in every cycle
    from the first one after the reset, and STATUS is read once per reset at
    a growing distance from its end. Then kill_in falls under orders, with
    STATUS read at a growing distance from the fall."""
    env = await open_env(dut, seed=34, emulator=False)
    group = 4
    status = record_status(env)
    plan = {}
    env.on_edge(lambda edge: env.set_kill_in(plan.pop(edge)) if edge in plan else None)

    env.set_kill_in(1)
    await env.wait_cycles(4)
    for distance in range(4):
        # Reset with the pin high. The order at the end sees the CONTROL.KILL
        # that reset sets. In the first pass the write at the end clears it,
        # so the later orders see only kill_in.
        changes = len(env.kill_changes)
        end = env.begin_reset(cycles=3)
        handles = orders_from(env, group, end, 8)
        access = await read_after_reset(env, end, distance)
        assert len(env.kill_changes) == changes and env.kill_changes[-1][1] == 1, "kill_in moved in the reset"
        what = f"reset ending at edge {end}"
        check_status_read(status, access, lambda edge: edge >= end + 1, what)
        await judge_orders(handles, end, lambda edge: "KILL", what)

        # Fall driven just after edge fall - 1, so first sampled low at fall
        await env.quiesce()
        start = env.edge + 10
        fall = start + 4
        plan[fall - 1] = 0
        handles = orders_from(env, group, start, 10)
        access = await env.access_raw(read=beats.STATUS, at=fall - 1 + distance)
        assert env.kill_changes[-1] == (fall, 0), f"kill_in fell at {env.kill_changes[-1]}, planned {fall}"
        what = f"kill_in first sampled low at edge {fall}"
        assert access[3]["ar"] == fall - 1 + distance, f"{what}: STATUS read taken at edge {access[3]['ar']}"
        check_status_read(status, access, lambda edge: edge <= fall, what)
        await judge_orders(handles, start, lambda edge: "KILL" if edge <= fall else "MAX_QTY", what)

        await env.quiesce()
        env.set_kill_in(1)
        await env.wait_cycles(4)

    env.set_kill_in(0)
    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_kill_in_changes_in_reset(dut):
    """kill_in rising inside a reset, and a pulse that starts and ends inside
    one. The synchronizer is held clear, so the pin counts only from its
    sample at the first edge after the reset."""
    env = await open_env(dut, seed=35, emulator=False)
    group = 5
    status = record_status(env)

    for pulse in (False, True):
        for distance in (0, 1):
            # A level set after edge e is first sampled at e + 2
            end = env.begin_reset(cycles=6)
            handles = orders_from(env, group, end, 8)
            await env.wait_edge(end - 6)
            env.set_kill_in(1)
            if pulse:
                await env.wait_edge(end - 4)
                env.set_kill_in(0)
            access = await read_after_reset(env, end, distance)
            changes = [edge for edge, _ in env.kill_changes[-(1 + pulse):]]
            assert all(end - 6 <= edge < end for edge in changes), \
                f"kill_in sampled at {changes}, not inside the reset {end - 6}..{end - 1}"
            what = f"{'pulse' if pulse else 'rise'} in the reset ending at edge {end}"
            check_status_read(status, access, lambda edge: not pulse and edge >= end + 1, what)
            cleared = [edge for edge, addr, _, _ in env.writes if addr == beats.CONTROL][-1] + 1
            await judge_orders(handles, end,
                               lambda edge: "MAX_QTY" if pulse and edge >= cleared else "KILL", what)

            await env.quiesce()
            env.set_kill_in(0)
            await env.wait_cycles(4)

    await env.quiesce()
    await env.check_state(groups=[group])
    env.finish()
