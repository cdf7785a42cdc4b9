import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from testbench import start_watchdog
from tsc_bench import REG_STATUS, TscBench
from tsc_model import pack, tod

STATUS_LATE = 1 << 1


@cocotb.test()
async def late_record(dut):
    """A corrected record behind the watermark sets LATE and still leaves once."""
    start_watchdog(dut.clk, 10000)
    bench = TscBench(dut, seed=19)
    await bench.start()
    bench.enable_all()
    await bench.reg_idle()
    await bench.run(200)

    # Drive one record by hand that lies 100 periods in the past.
    late_time = tod(bench.t0, bench.cycle - 100)
    await FallingEdge(dut.clk)
    dut.s_corr_valid.value = 1
    dut.s_corr_channel.value = 0
    dut.s_corr_cal.value = 0
    dut.s_corr_gate.value = 0
    dut.s_corr_time.value = pack(late_time)
    await RisingEdge(dut.clk)
    await FallingEdge(dut.clk)
    dut.s_corr_valid.value = 0
    bench.drive_cache["s_corr_valid"] = 0
    seen = 0
    for _ in range(60):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.m_rec_valid.value):
            seen += 1
            assert int(dut.m_rec_time.value) == pack(late_time)
        await FallingEdge(dut.clk)
    assert seen == 1
    status, _ = await bench.read(REG_STATUS)
    assert status & STATUS_LATE
    assert not await bench.write(REG_STATUS, STATUS_LATE)
    status, _ = await bench.read(REG_STATUS)
    assert status == 0


