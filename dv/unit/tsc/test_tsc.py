import cocotb

from testbench import start_watchdog
from tsc_bench import REG_ENABLE, TscBench
from tsc_model import PERIOD_FINE


@cocotb.test()
async def smoke(dut):
    start_watchdog(dut.clk, 5000)
    bench = TscBench(dut)
    await bench.start()
    bench.reg(True, REG_ENABLE, (1 << bench.n_ch) - 1)
    await bench.run(10)
    for i in range(20):
        for ch in range(bench.n_ch):
            bench.add_event(ch, (100 + 37 * i) * PERIOD_FINE + ch * 1000)
    await bench.run(200)
    await bench.settle()
    bench.check(dut._log)


@cocotb.test()
async def debug(dut):
    start_watchdog(dut.clk, 5000)
    bench = TscBench(dut)
    await bench.start()
    bench.reg(True, REG_ENABLE, (1 << bench.n_ch) - 1)
    await bench.run(30)
    dut._log.info("regs %s enable %x", bench.reg_results, bench.enable)
