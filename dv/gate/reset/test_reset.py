import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from reset_levels import reset_misses, unknown_ports
from testbench import start_clock, start_watchdog

INPUTS = (
    "tdc_valid",
    "tdc_code",
    "s_axil_awaddr",
    "s_axil_awprot",
    "s_axil_awvalid",
    "s_axil_wdata",
    "s_axil_wstrb",
    "s_axil_wvalid",
    "s_axil_bready",
    "s_axil_araddr",
    "s_axil_arprot",
    "s_axil_arvalid",
    "s_axil_rready",
    "m_axis_tready",
)

RESET_CYCLES = 8
RUN_CYCLES = 64


@cocotb.test()
async def test_reset_from_x(dut):
    # Every flop and macro starts at X. From the first edge that samples
    # reset high, the ports of the reset table must be known and at their
    # levels, also in the cycle in which reset falls, and known from then on.
    dut.rst.value = 1
    for name in INPUTS:
        getattr(dut, name).value = 0
    start_clock(dut.clk)
    start_watchdog(dut.clk, RESET_CYCLES + RUN_CYCLES + 10)

    # The clock starts low, so its first rise is the first edge that samples
    # reset.
    failures = []
    await RisingEdge(dut.clk)
    for cycle in range(1, RESET_CYCLES + 1):
        await FallingEdge(dut.clk)
        failures += [f"reset cycle {cycle}: {miss}" for miss in reset_misses(dut, cycle)]
    dut.rst.value = 0
    failures += [f"cycle 0: {miss}" for miss in reset_misses(dut, RESET_CYCLES)]

    for cycle in range(1, RUN_CYCLES):
        await FallingEdge(dut.clk)
        failures += [f"cycle {cycle}: {miss}" for miss in unknown_ports(dut)]
    assert not failures, "\n".join(failures[:40])
