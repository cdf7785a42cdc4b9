import cocotb
from cocotb.triggers import FallingEdge, RisingEdge

from testbench import start_clock, start_watchdog

# Ports that the reset rules keep quiet, with their value in reset and in
# the cycle in which reset falls.
QUIET = {
    "s_axil_awready": 0,
    "s_axil_wready": 0,
    "s_axil_arready": 0,
    "s_axil_bvalid": 0,
    "s_axil_rvalid": 0,
    "m_axis_tvalid": 0,
    "pps_pulse": 0,
    "lbk_pulse": 0,
    "fe_cal_sel": 0,
    "lbk_sel": 0,
    "dac_cs_n": 1,
    "dac_sclk": 0,
}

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


def misses(dut, expect_values):
    found = []
    for name, level in QUIET.items():
        value = getattr(dut, name).value
        if not value.is_resolvable:
            found.append(f"{name}={value}")
        elif expect_values and int(value) != level * ((1 << len(value)) - 1):
            found.append(f"{name}={int(value):#x}")
    return found


@cocotb.test()
async def test_reset_from_x(dut):
    # Every flop and macro starts at X. From the first edge that samples
    # reset high, the quiet ports must be known and at their reset values,
    # also in the cycle in which reset falls, and known from then on.
    dut.rst.value = 1
    for name in INPUTS:
        getattr(dut, name).value = 0
    start_clock(dut.clk)
    start_watchdog(dut.clk, RESET_CYCLES + RUN_CYCLES + 10)

    # The clock's rise at time 0 comes from X and is no edge of the rules,
    # so the first edge that samples reset is the next one.
    failures = []
    await FallingEdge(dut.clk)
    await RisingEdge(dut.clk)
    for cycle in range(RESET_CYCLES):
        await FallingEdge(dut.clk)
        failures += [f"reset cycle {cycle}: {miss}" for miss in misses(dut, True)]
    dut.rst.value = 0
    failures += [f"cycle 0: {miss}" for miss in misses(dut, True)]

    for cycle in range(1, RUN_CYCLES):
        await FallingEdge(dut.clk)
        failures += [f"cycle {cycle}: {miss}" for miss in misses(dut, False)]
    assert not failures, "\n".join(failures[:40])
