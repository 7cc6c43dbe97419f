# Synthesized risk gate from unknown state through reset

import cocotb
from cocotb.triggers import FallingEdge, Timer

from risk import beats
from risk.beats import BUY, NEW, OUT, SELL
from risk.env import RiskEnv, cycles

RESET_CYCLES = 8
KNOWN_CYCLES = 200
GROUP = 2

# Low while rst is high, so that no port takes a transfer in reset
HANDSHAKES = (
    "s_axis_order_tready",
    "s_axis_exec_tready",
    "s_axis_ref_tready",
    "m_axis_order_tvalid",
    "m_axis_reject_tvalid",
    "m_axis_exec_tvalid",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axil_bvalid",
    "s_axil_rvalid",
    "irq",
)

# Known in every cycle once reset has ended
CONTROL_OUTPUTS = HANDSHAKES + ("s_axil_bresp", "s_axil_rresp")

# Data that must be known while its valid is high
DATA_OUTPUTS = (
    ("m_axis_order_tvalid", "m_axis_order_tdata"),
    ("m_axis_reject_tvalid", "m_axis_reject_tdata"),
    ("m_axis_exec_tvalid", "m_axis_exec_tdata"),
    ("s_axil_rvalid", "s_axil_rdata"),
)

# Slave valids that must have been high in reset for the test to mean much
OFFERS = (
    "s_axis_order_tvalid",
    "s_axis_exec_tvalid",
    "s_axis_ref_tvalid",
    "s_axil_awvalid",
    "s_axil_wvalid",
    "s_axil_arvalid",
)


def level(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


class Watch:
    """Checks the control outputs at every falling edge, where the
    environment samples them too."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.known_cycles = 0
        self.reset_cycles = 0
        self.offered = {name: 0 for name in OFFERS}
        self.faults = []

    def fault(self, text):
        if len(self.faults) < 20:
            self.dut._log.error(text)
        self.faults.append(text)

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            edge = self.env.edge
            if edge == 0:
                continue
            if self.env._rst_drive:
                self.reset_cycles += 1
                for name in OFFERS:
                    self.offered[name] += level(getattr(dut, name)) == 1
                for name in HANDSHAKES:
                    seen = level(getattr(dut, name))
                    if seen != 0:
                        self.fault(f"edge {edge}: {name} is {getattr(dut, name).value} in reset")
                continue
            self.known_cycles += 1
            for name in CONTROL_OUTPUTS:
                if level(getattr(dut, name)) is None:
                    self.fault(f"edge {edge}: {name} is {getattr(dut, name).value} after reset")
            for valid, data in DATA_OUTPUTS:
                if level(getattr(dut, valid)) == 1 and level(getattr(dut, data)) is None:
                    self.fault(f"edge {edge}: {data} is {getattr(dut, data).value} while {valid} is high")

    def check(self):
        shown = "\n".join(self.faults[:20])
        assert not self.faults, f"{len(self.faults)} unknown or early outputs:\n{shown}"
        idle = [name for name, count in self.offered.items() if not count]
        assert not idle, f"never offered in reset: {', '.join(idle)}"


def offer_axil_in_reset(dut, write, read):
    dut.s_axil_awaddr.value = write[0]
    dut.s_axil_wdata.value = write[1]
    dut.s_axil_wstrb.value = 0xF
    dut.s_axil_araddr.value = read
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_arvalid.value = 1


async def register_access(env, write=None, read=None):
    bresp, rdata, rresp, edges = await env.access_raw(write=write, read=read)
    if write is not None:
        assert bresp == beats.RESP_OKAY, f"write of {write[1]:#x} to {write[0]:#05x}: resp {bresp}"
    if read is not None:
        expected, _ = env.model.read(read, env.edge)
        assert rdata == expected, f"read of {read:#05x}: {rdata:#x}, the model gives {expected:#x}"
    return edges


@cocotb.test(timeout_time=cycles(40000), timeout_unit="ns")
async def test_reset_from_unknown(dut):
    """Every handshake output is low in reset, every control output is known
    after it, and transfers offered in reset are taken from the first edge
    after it."""
    env = RiskEnv(dut, seed=51)
    env.emulator.enabled = False
    starting = cocotb.start_soon(env.start(reset_cycles=RESET_CYCLES))

    # Inputs are idle and rst is high, but no edge has come yet. If every
    # output is already known the run did not start from X.
    await Timer(500, unit="ps")
    unknown = [name for name in CONTROL_OUTPUTS if level(getattr(dut, name)) is None]
    dut._log.info("unknown before the first edge: %s", ", ".join(unknown) or "none")
    assert unknown, "every control output is known before the first edge"

    watch = Watch(dut, env)
    cocotb.start_soon(watch.run())

    # Register accesses offered from the first edge and the streams from the
    # third, all inside reset
    write = (beats.IRQ_ENABLE, 0x2)
    offer_axil_in_reset(dut, write, beats.INFO)
    rejected = env.send_order(NEW, 5, GROUP, 1, BUY, 100, 10, at=3)
    stray = env.send_report(OUT, 17, GROUP, 4, SELL, at=3)
    head = env.send_ref_beat(beats.ref_head(1, BUY, 50, 3, True), 0, GROUP, at=3)
    env.send_ref_beat(beats.ref_tail(env.next_seq(GROUP), True, True), 1, GROUP)
    access = cocotb.start_soon(register_access(env, write=write, read=beats.INFO))
    await starting
    end = env.reset_end
    assert end == RESET_CYCLES + 2, f"reset ended at edge {end}"

    await rejected.wait()
    await stray.wait()
    await head.done.wait()
    edges = await access
    dut._log.info("reset ended at edge %d, order %d, report %d, feed %d, register %s", end, rejected.edge,
                  stray.edge, head.edge, edges)
    assert rejected.edge == end, f"order taken {rejected.edge - end} edges after reset"
    assert head.edge == end, f"feed beat taken {head.edge - end} edges after reset"
    assert not rejected.lost and not stray.lost
    assert rejected.reason == beats.REASON["KILL"], f"first order: reason {rejected.reason}"
    assert stray.flags & (beats.FLAG_UNEXPECTED >> 27), "report on a free slot not unexpected"
    await env.quiesce()

    # The feed made the group LIVE and the stray report raised irq
    await env.check_state(groups=[GROUP])
    assert int(dut.irq.value) == 1, "irq low after an enabled unexpected report"

    # A report and a write, then a read, each offered in an ordinary reset
    for ports in (("exec", "write"), ("read",)):
        end = env.begin_reset(cycles=4)
        handles = []
        if "exec" in ports:
            handles.append(env.send_report(OUT, 18, GROUP, 0, BUY, at=end - 2))
        await env.wait_edge(end - 3)
        if "write" in ports:
            offer_axil_in_reset(dut, (beats.IRQ_ENABLE, 0x7), beats.ID)
            dut.s_axil_arvalid.value = 0
            access = cocotb.start_soon(register_access(env, write=(beats.IRQ_ENABLE, 0x7)))
        else:
            offer_axil_in_reset(dut, (beats.IRQ_ENABLE, 0), beats.ID)
            dut.s_axil_awvalid.value = 0
            dut.s_axil_wvalid.value = 0
            access = cocotb.start_soon(register_access(env, read=beats.ID))
        edges = await access
        for handle in handles:
            await handle.wait()
            assert handle.edge == end, f"report taken {handle.edge - end} edges after reset"
        assert all(taken == end for channel, taken in edges.items() if channel in ("aw", "w", "ar")), \
            f"register channels taken at {edges}, reset ended at edge {end}"
        await env.quiesce()
        await env.check_state(groups=[GROUP])

    # Known through traffic too: the gate opened and a few orders passed
    await env.open_gate(groups=[GROUP])
    passed = [env.send_order(NEW, slot, GROUP, slot % beats.INSTRUMENTS, slot & 1, 100, 5)
              for slot in range(40, 60)]
    await env.quiesce()
    assert all(handle.result == "order" for handle in passed)
    await env.check_state(groups=[GROUP])

    env.finish()
    watch.check()
    dut._log.info("control outputs known in %d cycles out of reset, handshakes low in %d cycles in reset",
                  watch.known_cycles, watch.reset_cycles)
    dut._log.info("reset cycles with a transfer offered: %s",
                  ", ".join(f"{name} {count}" for name, count in watch.offered.items()))
    assert watch.known_cycles >= KNOWN_CYCLES, f"only {watch.known_cycles} cycles out of reset"
