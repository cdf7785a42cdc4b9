import cocotb

from interval_case import interval_round_trip, summary


@cocotb.test()
async def test_interval_20us_round_trip_locked(dut):
    # 10 us to 20 us and back, four epochs at 20 us.
    run = await interval_round_trip(dut, 81, 20, 4)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_20us_round_trip_servo(dut):
    # The same with the servo on from lock, proportional only.
    run = await interval_round_trip(dut, 83, 20, 4, servo=True)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_20us_round_trip_loop(dut):
    # 10 us to 20 us and back with the loop closed from lock: DAC free, B
    # present and the ensemble, weights, members and DAC frames against the
    # model in every epoch.
    run = await interval_round_trip(dut, 85, 20, 4, loop=True)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_20us_round_trip_loop_slow_b(dut):
    # The closed loop with B 3e-7 off A, so that B's prediction error while
    # its frequency is learned stays far below the pair threshold at the
    # variance floor, and B keeps its weight across both changes in either
    # build.
    run = await interval_round_trip(dut, 88, 20, 4, loop=True, b_offset=3e-7)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])
