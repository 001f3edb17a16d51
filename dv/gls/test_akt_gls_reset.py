"""Gate-level check that reset brings every control output of akt_top out of the unknown start."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

CLOCK_PS = 2500
RESET_CYCLES = 4
IDLE_CYCLES = 64

# Valid and ready outputs, busy and the AXI4-Lite handshakes
CONTROL_OUTPUTS = [
    "cmd_tready",
    "s_axil_awready",
    "s_axil_wready",
    "s_axil_bvalid",
    "s_axil_arready",
    "s_axil_rvalid",
    "phys_tvalid",
    "spy_tvalid",
    "busy",
]

# Inputs other than clk and rst: the ready inputs idle high, the rest low
READY_INPUTS = ["phys_tready", "spy_tready", "s_axil_bready", "s_axil_rready"]
LOW_INPUTS = [
    "xing_strobe", "xing_bc0", "link_valid", "link_header", "link_error", "link_data",
    "cmd_tvalid", "cmd_tdata", "s_axil_awvalid", "s_axil_awaddr", "s_axil_awprot",
    "s_axil_wvalid", "s_axil_wdata", "s_axil_wstrb", "s_axil_arvalid", "s_axil_araddr",
    "s_axil_arprot",
]


def level(handle):
    """The value of a one-bit signal as 0 or 1, or None while it is x or z."""
    text = str(handle.value)
    return int(text) if text in ("0", "1") else None


@cocotb.test()
async def test_reset_from_unknown(dut):
    """Hold rst from an unknown start; every control output must be low in reset and known after it."""
    for name in READY_INPUTS:
        getattr(dut, name).value = 1
    for name in LOW_INPUTS:
        getattr(dut, name).value = 0
    dut.rst.value = 1
    cocotb.start_soon(Clock(dut.clk, CLOCK_PS, unit="ps").start())

    problems = []

    # The first edge loads the reset values; from then on, the specification
    # has every ready and valid output and busy low while rst is high.
    await RisingEdge(dut.clk)
    for cycle in range(1, RESET_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in CONTROL_OUTPUTS:
            value = level(getattr(dut, name))
            if value != 0:
                problems.append(f"reset cycle {cycle}: {name} is {getattr(dut, name).value}, expected 0")

    await RisingEdge(dut.clk)
    dut.rst.value = 0

    for cycle in range(IDLE_CYCLES):
        await RisingEdge(dut.clk)
        await ReadOnly()
        for name in CONTROL_OUTPUTS:
            if level(getattr(dut, name)) is None:
                problems.append(f"cycle {cycle} after reset: {name} is {getattr(dut, name).value}")

    for problem in problems[:20]:
        dut._log.error(problem)
    assert not problems, f"{len(problems)} unknown or wrong control outputs, first: {problems[0]}"
