import cocotb

from interval_case import interval_round_trip, late_write, summary
from proportional_case import proportional_across_change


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


@cocotb.test()
async def test_interval_100us_proportional(dut):
    # Closed loop with tau = 16 epochs and e_T of tens of ps, then 10 us to
    # 100 us. The announcing run forms its terms for 100 us, so over the
    # first 100 us epoch its proportional term moves the time by e_T / 8 and
    # not ten times that. e_T between valid epochs is held against the
    # specification's steering to within one delay-line bin, and every
    # e_T, rate and DAC frame against the model.
    run, lines, worst = await proportional_across_change(dut, 91, 100)
    dut._log.info(f"e_T moves (to tick, from interval, design ps, specification ps) {lines}, "
                  f"worst difference {worst:.2f} ps")
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])


@cocotb.test()
async def test_interval_20us_late_write(dut):
    # A write of 20 us after the tick before the first whole second misses
    # its announcement, so the interval stays 10 us at that second and
    # changes at the next one, which a step of whole intervals brings near.
    # The servo's rate in each epoch, the announcing one included, is held
    # against the model.
    run = await late_write(dut, 92, 20)
    dut._log.info(f"epochs {summary(run)}")
    assert not run.failures, "\n".join(run.failures[:30])
