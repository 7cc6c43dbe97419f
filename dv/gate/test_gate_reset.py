# Netlist from unknown state through reset

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

RESET_CYCLES = 8
IDLE_CYCLES = 16

# Outputs that must be low while rst is high
LOW_IN_RESET = (
    "m_axis_tvalid",
    "s_axis_tready",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_arready",
    "s_axil_bvalid",
    "s_axil_rvalid",
)

# Value of each control output once reset ends with no traffic, or None where
# the specification leaves it free but it must still be known
AFTER_RESET = {
    "s_axis_tready": 1,
    "m_axis_tvalid": 0,
    "s_axil_awready": None,
    "s_axil_wready": None,
    "s_axil_arready": None,
    "s_axil_bvalid": 0,
    "s_axil_rvalid": 0,
    "launch_trace_valid": 0,
}

IDLE_INPUTS = (
    "s_axis_tvalid",
    "s_axis_tdata",
    "s_axis_tlast",
    "s_axis_tdest",
    "m_axis_tready",
    "s_axil_awvalid",
    "s_axil_awaddr",
    "s_axil_awprot",
    "s_axil_wvalid",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_bready",
    "s_axil_arvalid",
    "s_axil_araddr",
    "s_axil_arprot",
    "s_axil_rready",
)


def level(handle):
    value = handle.value
    return int(value) if value.is_resolvable else None


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Every control output is known and right from the first edge in reset on."""
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.instance_id.value = 5
    for name in IDLE_INPUTS:
        getattr(dut, name).value = 0
    dut.rst.value = 1

    # Before the first rising edge the outputs must still be unknown, or the
    # run did not start from X
    await Timer(1, unit="ns")
    unknown = [name for name in AFTER_RESET if level(getattr(dut, name)) is None]
    dut._log.info("unknown before the first edge: %s", ", ".join(unknown) or "none")
    assert unknown, "every control output is known before the first edge"

    # The first edge in reset clears the registers behind the outputs
    await RisingEdge(dut.clk)
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        for name in LOW_IN_RESET:
            seen = level(getattr(dut, name))
            assert seen == 0, f"{name} is {getattr(dut, name).value} in reset cycle {cycle}"
        await RisingEdge(dut.clk)

    dut.rst.value = 0
    for cycle in range(IDLE_CYCLES):
        await FallingEdge(dut.clk)
        for name, want in AFTER_RESET.items():
            seen = level(getattr(dut, name))
            assert seen is not None, f"{name} is {getattr(dut, name).value} {cycle} cycles after reset"
            if want is not None:
                assert seen == want, f"{name} is {seen} {cycle} cycles after reset, want {want}"
        await RisingEdge(dut.clk)
