"""Unit suite of skd_twt_port, the fiber port front end. Every test runs the
cycle model of port_model.py beside the port and compares every output in
every cycle; the tests also check their own targets from the specification."""

import random
import zlib

import cocotb

from port_bench import PortBench, World
from port_model import (FINE_NS, FINE_SEC, MASTER_LEN, TIME_MOD, from_time, master_frame, reply_frame,
                        signed, to_time)
from testbench import start_watchdog

NS = FINE_NS
US = 1000 * NS


async def bench_for(dut, world=None, cycles=400000):
    start_watchdog(dut.clk, cycles)
    bench = PortBench(dut, world)
    await bench.start()
    return bench


def exchange(bench, x_mark, tag, reply_at=None, offset=0, deliver=None, status=0x01, gen=0,
             mark_gen=None, **reply):
    """A mark at x_mark, the station's reply from cycle reply_at (T_sof is the
    time of day there) and its receive mark at T_sof + offset, delivered at
    cycle deliver (by default 20 cycles before its deadline)."""
    world = bench.world
    bench.mark(x_mark, tag, world.tod(x_mark), gen=gen)
    reply_at = reply_at if reply_at is not None else x_mark + 400
    t_sof = world.tod(reply_at)
    frame = reply_frame(tag, t_sof - 3 * US, t_sof - 2 * US, status=status, **reply)
    last = bench.rx_bytes(reply_at, frame)
    if offset is not None:
        t4 = t_sof + offset
        g = world.step_generation(reply_at) if mark_gen is None else mark_gen
        if deliver is None:
            deliver = max(world.deadline(t4, g) - 20, x_mark + 1)
        bench.rx_mark(deliver, t4, g)
    return last


@cocotb.test()
async def smoke(dut):
    bench = await bench_for(dut)
    exchange(bench, 100, 7)
    await bench.run_until_quiet()
    assert len(bench.decisions) == 1 and bench.decisions[0][1]["exchange"] == 1
