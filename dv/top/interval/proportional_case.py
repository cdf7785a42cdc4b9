from board import Interpolator
from epoch_bench import ET_VALID, EpochRun
from gnss_bench import INTERVAL_CYCLES, INTERVAL_PS
from gref import TRACKING
from interval_case import filler_events
from servo import ServoConfig
from timebase import CODES, P_PS
from top_bench import SRV

SECOND_EPOCH = 14                    # tick of the first whole second after reset
LEAD_PS = 100.0
A_OFFSET = 1e-9
FINE = 65_536.0

# A gain of about 1e-11 per LSB keeps the integrator far inside the DAC
# range. At the reset gain of 1e-13 an e_T of 100 ps at 10 us moves the
# code by about 390,000 LSB an epoch and clamps it in the second epoch.
EFC_GAIN = 184_467_441
SERVO = ServoConfig(tc_log2=4, efc_gain=EFC_GAIN)

# The servo is enabled after this tick, so that it runs four epochs before
# the change and e_T is still tens of ps in the announcing epoch.
ENABLE_AFTER = SECOND_EPOCH - 5

BIN_PS = P_PS / CODES
MARGIN_PS = 1.0


def spec_moves(run, config, a_offset):
    """Time moved between each tick and the next (ps), from the servo
    equations of the specification and the e_T that the design measured.

    With A alone in the ensemble, f = g (D - D_base) and the rate is
    y - f, so A's free offset a plus the steering y = -P - F is the
    frequency of the ToD against true time, up to the rounding of the rate
    (below 1e-6 ps over 100 us). The rate and code of run k act from tick
    k + 1 over the interval L_next(k) that this tick opens, so

      x(k + 2) - x(k + 1) = L_next(k) (a - F(k)) - e_T(k) / 2^(m - 1)

    with F(k) = F(k - 1) + e_T(k) / (L_next(k) 2^(2m)) in a tracking run
    with a valid e_T, P = 0 and F(k) = F(k - 1) in any other run, and no
    steering before the first run. The proportional term moves the time by
    e_T(k) / 2^(m - 1) whatever the interval. Had run k formed its terms
    with the interval in force, L(k), the move would be L_next(k) / L(k)
    times that, ten times for a change from 10 us to 100 us.

    The rate lags its tick by 31 cycles and the DAC code by one frame, and
    the steps of the code are compensated in the rate, so the lags move
    the time by less than 0.1 ps an interval in this case. The program's
    integrator may part from these equations by 5 fs of time an interval.
    MARGIN_PS covers both."""
    m = config.tc_log2
    integrator = 0.0
    moves = []                           # from the tick of each result to the next
    steering = 0.0                       # y of the run before
    for result in run.results:
        interval_ps = result["interval"] * 1e6
        moves.append(interval_ps * a_offset + steering * interval_ps)
        if "servo" not in result:
            steering = 0.0
            continue
        next_ps = result["interval_next"] * 1e6
        proportional = 0.0
        if result["mode"] == TRACKING and result["flags"] & ET_VALID:
            error_ps = result["phases"]["e_t"] / FINE * 1e3
            integrator += error_ps / next_ps / 2.0 ** (2 * m)
            proportional = error_ps / next_ps / 2.0 ** (m - 1)
        steering = -proportional - integrator
    return moves


def check_moves(run, config, a_offset, first):
    """e_T between each pair of valid epochs from `first` on against the
    sum of the moves of the specification. The record of each pulse is
    quantized to one delay-line bin, so two measurements differ from the
    time moved by less than one bin."""
    moves = spec_moves(run, config, a_offset)
    valid = [index for index in range(first, len(run.results))
             if run.results[index]["flags"] & ET_VALID]
    lines = []
    worst = 0.0
    for start, end in zip(valid, valid[1:]):
        seen = (run.results[end]["phases"]["e_t"]
                - run.results[start]["phases"]["e_t"]) / FINE * 1e3
        expected = sum(moves[start:end])
        worst = max(worst, abs(seen - expected))
        lines.append((run.results[end]["tick"], run.results[start]["interval"],
                      round(seen, 2), round(expected, 2)))
        if abs(seen - expected) > BIN_PS + MARGIN_PS:
            run.failures.append(f"e_T from tick {run.results[start]['tick']} to "
                                f"{run.results[end]['tick']} moved {seen:.2f} ps, the "
                                f"specification's steering gives {expected:.2f} ps "
                                f"(bound {BIN_PS + MARGIN_PS:.2f} ps)")
    return lines, worst


async def proportional_across_change(dut, seed, interval_us, epochs_after=2):
    """Closed loop with tau = 16 epochs and a 100 ps lead, and a change
    from 10 us to `interval_us` at the first whole second. The servo runs
    from four epochs before the change, so e_T is tens of ps when the
    announcing run forms its proportional term for the new interval."""
    cycles_after = epochs_after * interval_us * 480
    watchdog = (SECOND_EPOCH + 8) * INTERVAL_CYCLES + 2 * cycles_after
    utc_fraction_ps = 1e12 - SECOND_EPOCH * INTERVAL_PS + 1234.5
    run = EpochRun(dut, seed, utc_fraction_ps, LEAD_PS, watchdog, a_offset=A_OFFSET,
                   user_channels=True, with_b=False)
    # Uniform bins, so that the linear table of a fresh reset has no
    # integral error and each record is off by less than one bin.
    for channel in range(run.bench.n_ch):
        run.stamp.interpolators[channel] = Interpolator(seed=channel, spread=0.0)
    run.stamp.clock.efc_gain = EFC_GAIN / 2.0 ** 64
    await run.start()
    last_cycle = SECOND_EPOCH * INTERVAL_CYCLES + (epochs_after + 1) * interval_us * 480
    filler_events(run, run.bench.cycles.now() + 1000, last_cycle)

    # LOCK AND SERVO
    while run.results[-1]["mode"] != TRACKING:
        await run.epoch(label="acquisition")
        if len(run.results) >= ENABLE_AFTER:
            raise AssertionError(f"no lock by tick {ENABLE_AFTER}")
    locked = len(run.results) - 1
    await run.request_interval(interval_us)
    while len(run.results) < ENABLE_AFTER:
        await run.epoch(label="10 us")
    await run.bench.write(SRV + 0x08, EFC_GAIN)
    await run.enable_servo(SERVO)

    # ACROSS THE CHANGE
    while not run.results[-1]["changed"]:
        await run.epoch(label="10 us, servo")
    for _ in range(epochs_after):
        await run.epoch(label=f"{interval_us} us")

    run.check_dac_frames()
    await run.check_counters()
    case_checks(run, interval_us)
    lines, worst = check_moves(run, SERVO, A_OFFSET, locked)
    return run, lines, worst


def case_checks(run, interval_us):
    """The case itself: one change, announced by the tick before the
    whole second, and an announcing run whose proportional term, formed
    with the interval in force, would move the time by more than three
    times the bound."""
    announced = [index + 1 for index, result in enumerate(run.results) if result["announced"]]
    changed = [index + 1 for index, result in enumerate(run.results) if result["changed"]]
    if announced != [SECOND_EPOCH - 1] or changed != [SECOND_EPOCH]:
        run.failures.append(f"change announced at ticks {announced} and made at {changed}, "
                            f"planned {SECOND_EPOCH - 1} and {SECOND_EPOCH}")
        return
    result = run.results[SECOND_EPOCH - 2]
    if (result["mode"] != TRACKING or not result["flags"] & ET_VALID
            or result["interval_next"] != interval_us or "servo" not in result):
        run.failures.append(f"the announcing epoch did not track on a valid e_T for the new "
                            f"interval: {result['mode']}, {result['flags']:#x}, "
                            f"{result['interval_next']}")
        return
    error_ps = result["phases"]["e_t"] / FINE * 1e3
    excess = (interval_us / result["interval"] - 1) * abs(error_ps) / 2.0 ** (SERVO.tc_log2 - 1)
    if excess < 3 * (BIN_PS + MARGIN_PS):
        run.failures.append(f"e_T {error_ps:.2f} ps in the announcing epoch: a term formed "
                            f"with the interval in force would move the time by only "
                            f"{excess:.2f} ps more")
