from epoch_bench import AG_ORIGIN, EpochRun
from gnss_bench import INTERVAL_CYCLES, INTERVAL_PS
from gref import TRACKING
from servo import ServoConfig

LEAD_PS = 40_000.0
SECOND_EPOCH = 14                    # the first whole second, in 10 us epochs after reset
INTERVAL_PENDING = 1 << 3            # TOD STATUS


# The servo case pins the DAC to D_base, so the integrator is held and the
# loop is proportional only. B sends no edges, so the ensemble is A alone,
# and A's frequency against it stays zero. The rate then depends on e_T and
# the interval alone. This keeps the ensemble's frequencies, which are held
# per epoch and whose handling at an interval change is not specified, out
# of the case.
SERVO = ServoConfig(tc_log2=12, dac_min=0x80000, dac_max=0x80000)


async def interval_round_trip(dut, seed, interval_us, epochs_at_interval, epochs_after=6,
                              servo=False):
    """10 us to `interval_us` at a whole second and back at the next one,
    with the reference locked throughout. After the first change the host
    steps the ToD by whole intervals to `epochs_at_interval` epochs before
    the next second, so that the second change comes within reach. Whole
    intervals move the grid with the time, so the reference, the phases and
    the pulses see no step."""
    cycles_at_interval = epochs_at_interval * interval_us * 480
    watchdog = (SECOND_EPOCH + epochs_after + 8) * INTERVAL_CYCLES + 2 * cycles_at_interval
    utc_fraction_ps = 1e12 - SECOND_EPOCH * INTERVAL_PS + 1234.5
    run = EpochRun(dut, seed, utc_fraction_ps, LEAD_PS, watchdog, with_b=not servo)
    await run.start()

    # LOCK AT 10 US
    while run.results[-1]["mode"] != TRACKING:
        await run.epoch(label="acquisition")
        if len(run.results) > SECOND_EPOCH - 4:
            raise AssertionError(f"no lock before the whole second: {summary(run)}")
    if servo:
        await run.enable_servo(SERVO)
    await run.request_interval(interval_us)
    if not await run.tod_status() & INTERVAL_PENDING:
        run.failures.append("interval request not pending")

    # TO THE NEW INTERVAL
    while not run.results[-1]["changed"]:
        await run.epoch(label="10 us")
    per_second = 1_000_000 // interval_us
    await run.request_step(0, per_second - epochs_at_interval, 0)
    await run.request_interval(10)
    while not (run.results[-1]["changed"] and run.results[-1]["interval"] == 10):
        await run.epoch(label=f"{interval_us} us")

    # BACK AT 10 US
    for _ in range(epochs_after):
        await run.epoch(label="10 us again")
    dut._log.info(f"epoch interrupt after each tick by {run.check_ticks()} cycles")
    if servo:
        dut._log.info(f"{run.check_dac_frames()} DAC frames compared")
    await run.check_counters()
    checks(run, interval_us, epochs_at_interval)
    return run


def summary(run):
    return [(result["tick"], result["interval"], result["mode"], int(result["valid"]),
             result.get("flags"), result.get("phases"), result.get("servo"))
            for result in run.results]


def checks(run, interval_us, epochs_at_interval):
    """Sanity of the case itself, on the model's side. The design has been
    compared with the model in every epoch."""
    locked = next(index for index, result in enumerate(run.results)
                  if result["mode"] == TRACKING)
    modes = [result["mode"] for result in run.results[locked:]]
    if any(mode != TRACKING for mode in modes):
        run.failures.append(f"model lost lock: modes {modes}")
    # The epoch number jumps at a change (seconds times the new E) and at a
    # step of whole intervals, so the correction of such an epoch goes stale
    # when its tag lies at or before the last closed tag. Every other epoch
    # after lock is valid.
    invalid = [result["tick"] for result in run.results[locked:]
               if not (result["valid"] or result["changed"] or result["stepped"])]
    if invalid:
        run.failures.append(f"model has invalid epochs after lock at ticks {invalid}")
    at_interval = [result for result in run.results if result["interval"] == interval_us]
    if len(at_interval) != epochs_at_interval:
        run.failures.append(f"{len(at_interval)} epochs at {interval_us} us in the model, "
                            f"{epochs_at_interval} planned")
    changes = [index for index, result in enumerate(run.results) if result["changed"]]
    if len(changes) != 2:
        run.failures.append(f"{len(changes)} interval changes in the model")
    for index in changes:
        first_valid = next((result for result in run.results[index:] if result["valid"]), None)
        if first_valid is None or not first_valid["flags"] & AG_ORIGIN:
            run.failures.append(f"no x_AG origin at the first reference after the change at "
                                f"tick {run.results[index]['tick']}")
