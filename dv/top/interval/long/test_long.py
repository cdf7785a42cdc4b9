import os
import sys

import cocotb

sys.path.append(os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))

from interval_case import interval_round_trip, summary  # noqa: E402


@cocotb.test()
async def test_interval_1ms_round_trip_locked(dut):
    # 10 us to 1 ms and back, three epochs at 1 ms.
    run = await interval_round_trip(dut, 82, 1000, 3)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_1ms_round_trip_servo(dut):
    # The same with the servo on from lock, proportional only.
    run = await interval_round_trip(dut, 84, 1000, 3, servo=True)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_1ms_round_trip_loop(dut):
    # 10 us to 1 ms and back with the loop closed, as in make top-interval.
    run = await interval_round_trip(dut, 86, 1000, 3, loop=True)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_1ms_b_offset(dut):
    # 10 us to 1 ms with the loop closed and B 1e-7 off A, so that B's
    # frequency against the ensemble is 1 ps an epoch before the change and
    # 100 ps after it. The ensemble time must follow the model across it.
    run = await interval_round_trip(dut, 87, 1000, 4, loop=True, b_offset=1e-7,
                                    round_trip=False)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_1ms_round_trip_loop_slow_b(dut):
    # The closed loop round trip with B 3e-7 off A, as the slow-B case of
    # make top-interval, so that B keeps its weight while its frequency is
    # learned and is in the ensemble at both changes.
    run = await interval_round_trip(dut, 89, 1000, 3, loop=True, b_offset=3e-7)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])
