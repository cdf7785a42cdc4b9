import cocotb
from cocotb.triggers import RisingEdge

from board_bench import DacSlave
from gnss_bench import CLOSE, INTERVAL_CYCLES, INTERVAL_FINE, GnssBench, ReferenceModel
from pm import PhaseModel
from servo import Servo
from timebase import signed
from top_bench import CSR, PM, SRV, TOD, TopBench

FINE_PER_S = 10**9 * 65_536
COUNT_MASK = (1 << 32) - 1
STEP_GAP = 1024                      # cycles between applied steps (time-of-day notes, Steps)
READ_AFTER_TICK = CLOSE + 300        # decision and program start are both done

# REGISTERS
INTERVAL = TOD + 0x030
INTERVAL_ACTIVE = TOD + 0x034
TOD_STATUS = TOD + 0x004
RATE_ACTIVE = TOD + 0x03C
IRQ_STATUS = CSR + 0x010
IRQ_ENABLE = CSR + 0x014
IRQ_EPOCH = 1 << 0
PM_STATUS = PM + 0x000
PM_COUNTERS = (("ab_steps", PM + 0x004), ("ag_restarts", PM + 0x008), ("b_old", PM + 0x00C))
PHASES = (("x_ag", PM + 0x010), ("x_ab", PM + 0x018), ("x_bg", PM + 0x020), ("e_t", PM + 0x028))

# PUBLISHED FLAGS
AG_VALID = 1 << 0
AB_VALID = 1 << 1
BG_VALID = 1 << 2
ET_VALID = 1 << 3
AG_ORIGIN = 1 << 4
AB_ORIGIN = 1 << 5


class EpochRun:
    """The GNSS reference and the phase unit of the whole block, epoch by
    epoch against the model, on any interval the ToD takes.

    The receiver pulses on UTC grid times of the interval in force, and the
    host writes each sawtooth correction one epoch ahead, tagged with the
    epoch number that the ToD gives the pulse's grid time. After a step of
    whole intervals that number differs from UTC's, and the host, which
    made the step, tags by the ToD. Every epoch the decision of the
    reference, the published phase set and the rate in force are read and
    compared. Once the servo is enabled its model runs on the model's e_T,
    and its rate moves the model's ToD from the next tick. Without B the
    board sends no edges of oscillator B.

    With `coarse_start` the testbench deposits the coarse count right after
    reset, so that the count of cycle n is coarse_start + n modulo 2^32
    from cycle 1 on."""

    def __init__(self, dut, seed, utc_fraction_ps, lead_ps, watchdog, coarse_start=0,
                 a_offset=5e-8, b_offset=3e-6, user_channels=False, with_b=True):
        self.bench = TopBench(dut, seed=seed, watchdog=watchdog)
        self.gnss = GnssBench(self.bench, seed, utc_fraction_ps=utc_fraction_ps)
        self.stamp = self.gnss.stamp
        self.stamp.clock.offset = a_offset
        self.stamp.oscillator_b.offset = b_offset
        if user_channels:
            self.stamp.enable |= (1 << self.bench.n_in) - 1
        self.with_b = with_b
        if not with_b:
            self.stamp.driver.oscillator_b = None
        self.reference = ReferenceModel(self.gnss)
        self.phase = PhaseModel()
        self.lead = lead_ps
        self.coarse_start = coarse_start
        self.interval_us = 10
        self.interval_pending = None         # (interval, ack cycle)
        self.interval_announced = None       # in force from the next tick
        self.step_pending = None             # (seconds, intervals, remainder, ack, onto UTC)
        self.last_step = None                # tick cycle of the last applied step
        self.whole_offset = 0                # ToD grid time less the UTC grid time of a pulse
        self.tick = None
        self.grid = None
        self.set_count = 0
        self.irq_rises = []
        self.servo = None
        self.servo_from = None               # ack cycle of the enable
        self.rate = 0                        # rate in force in the model
        self.rate_next = None                # rate of the last servo run
        self.rate_tolerance = 1              # the program rounds at a half either way
        self.rate_worst = 0
        self.dac = DacSlave(dut, self.bench.cycles, self.stamp.clock)
        self.pulses = {}                     # epoch grid time -> (index, tag)
        self.results = []
        self.failures = []

    # SET-UP
    async def start(self):
        bench = self.bench
        if self.coarse_start:
            plain_reset = bench.reset

            async def reset_and_deposit(cycles=4):
                await plain_reset(cycles)
                await self._deposit()
            bench.reset = reset_and_deposit
        await self.gnss.start()
        await bench.write(IRQ_ENABLE, IRQ_EPOCH)
        await self.configure()
        cocotb.start_soon(self._watch_irq())
        self.dac.start()

        # The ToD is stepped onto UTC plus the lead at the second tick. The
        # two epochs up to it have no pulse.
        self.tick = 0
        self.grid = 0
        await self.epoch(send=False)
        seconds, intervals, remainder = self.gnss.step_to_utc(self.lead, 2 * INTERVAL_CYCLES)
        await self.request_step(seconds, intervals, remainder, onto_utc=True)
        await self.epoch(send=False)
        assert self.tick == 2 * INTERVAL_CYCLES and self.step_pending is None

    async def configure(self):
        """Hook for registers that a run writes before the first tick."""

    async def _deposit(self):
        # Testbench action, not a feature of the block: the coarse count has
        # no preset, so its state is written straight into the counter and
        # into the modulo-48 count beside it, both in cycle 1, so that the
        # count of cycle n is coarse_start + n from then on. Cycle 0 keeps
        # the reset value that the time-of-day checker asserts. The jump
        # from cycle 0 to cycle 1 is not a counting fault, so the checker's
        # flag that arms its continuity check is cleared in the same cycle.
        dut = self.bench.dut
        await self.bench.cycles.fall(1)
        dut.u_tod.coarse_reg.value = self.coarse(1)
        dut.u_pm.u_bedge.residue_reg.value = (self.coarse_start + 1) % 48
        dut.u_tod.u_skd_tod_checker.after_reset.value = 0

    async def _watch_irq(self):
        # Only the epoch interrupt is enabled, and each epoch clears it, so
        # every rise of irq marks a tick.
        while True:
            await RisingEdge(self.bench.dut.irq)
            self.irq_rises.append(self.bench.cycles.now())

    def coarse(self, cycle):
        return (self.coarse_start + cycle) & COUNT_MASK

    # HOST
    async def request_interval(self, interval_us):
        await self.bench.write(INTERVAL, interval_us)
        self.interval_pending = (interval_us, self.bench.cycles.now())

    async def request_step(self, seconds, intervals, remainder, onto_utc=False):
        bench = self.bench
        for offset, value in ((0x050, seconds & 0xFFFFFFFF), (0x054, (seconds >> 32) & 0xFFFF),
                              (0x058, intervals), (0x05C, remainder >> 16),
                              (0x060, remainder & 0xFFFF)):
            await bench.write(TOD + offset, value)
        await bench.write(TOD + 0x000, 2)
        self.step_pending = (seconds, intervals, remainder, bench.cycles.now(), onto_utc)

    async def enable_servo(self, config):
        """Servo on from the next tick, with the configuration's loop and DAC
        range. The program's requests are run through the servo model."""
        bench = self.bench
        await bench.write(SRV + 0x04, config.fit_log2 << 8 | config.tc_log2)
        await bench.write(SRV + 0x0C, config.dac_min)
        await bench.write(SRV + 0x10, config.dac_max)
        await bench.write(SRV + 0x00, 1)
        self.servo = Servo(config)
        self.servo_from = bench.cycles.now()

    # GRID
    def next_tick(self):
        """Cycle and grid time of the next tick, whether it changes the
        interval, whether it announces a change for the tick after it, and
        whether it applies a step, which moves the grid time. A tick that
        changes or announces applies no step."""
        tod = self.stamp.tod
        interval_fine = self.interval_us * 65_536_000
        grid = self.grid + interval_fine
        tick = tod.tick_cycles([grid], start=self.tick + 1)[0]
        if self.rate_next is not None:
            # The program's rate of the last epoch is taken at this tick.
            self.rate = self.rate_next
            self.rate_next = None
            tod.set_rate(tick, self.rate)
        changed = announced = stepped = False
        if self.interval_announced is not None:
            self.interval_us = self.interval_announced
            self.interval_announced = None
            tod.interval_us = self.interval_us
            interval_fine = self.interval_us * 65_536_000
            changed = True
        # A tick whose next grid time is a whole second announces a pending
        # interval, which the following tick puts in force.
        pending = self.interval_pending
        if pending and pending[1] + 8 <= tick and (grid + interval_fine) % FINE_PER_S == 0:
            self.interval_announced = pending[0]
            self.interval_pending = None
            announced = True
        elif (self.step_pending and self.step_pending[3] + 37 <= tick and not changed
              and (self.last_step is None or self.last_step + STEP_GAP <= tick)):
            seconds, intervals, remainder, _, onto_utc = self.step_pending
            self.step_pending = None
            tod.step(tick, seconds, intervals, remainder)
            self.last_step = tick
            stepped = True
            moved = seconds * FINE_PER_S + intervals * interval_fine
            grid += moved
            if not onto_utc:
                self.whole_offset += moved
        return tick, grid, changed, announced, stepped

    # RECEIVER AND HOST CORRECTIONS
    def send_pulse(self, grid):
        """Pulse of the UTC grid time that the ToD grid time `grid` marks,
        and the tag of its correction, the ToD epoch number."""
        utc_fine = grid - self.whole_offset
        index = utc_fine // INTERVAL_FINE - self.gnss.first_epoch
        self.gnss.pulse(index)
        tag = (grid // (self.interval_us * 65_536_000)) & 0xFF
        self.pulses[grid] = (index, tag)
        return index, tag

    async def write_correction(self, grid):
        index, tag = self.pulses[grid]
        await self.gnss.write_correction(index, self.bench.cycles.now() + 1, tag=tag)
        self.reference.write(tag, self.gnss.pulses[index][1], self.bench.cycles.now())

    # EPOCHS
    async def epoch(self, send=True, label=""):
        """Runs to the next tick and checks its decision and phase set."""
        bench = self.bench
        previous = self.tick
        tick, grid, changed, announced, stepped = self.next_tick()
        # The pulse of the coming epoch is known once the step and the
        # interval of its tick are, and its correction goes ahead of it.
        if send:
            self.send_pulse(grid)
            await self.write_correction(grid)
        await bench.cycles.fall(tick + READ_AFTER_TICK)
        self.tick, self.grid = tick, grid
        self.set_count += 1
        result = self.reference.epoch(tick, previous, interval_us=self.interval_us, grid=grid)
        interval_next = self.interval_announced if announced else self.interval_us
        result.update(tick=tick, grid=grid, interval=self.interval_us, changed=changed,
                      announced=announced, interval_next=interval_next, stepped=stepped)
        self.results.append(result)
        await self._check_reference(result, label)
        await self._check_phases(result, label)
        result["freq_a"] = await self.statistics(result, label)
        await self._run_servo(result, label)
        await bench.write(IRQ_STATUS, IRQ_EPOCH)
        return result

    async def _check_reference(self, result, label):
        status, offset, residual = await self.gnss.decision()
        expected_status = result["mode"] | (int(result["valid"]) << 2)
        where = f"{label} epoch at tick {result['tick']} ({result['interval']} us)"
        if (status & 0x7) != expected_status:
            self.failures.append(f"{where}: gref status {status & 0x7:#x}, "
                                 f"model {expected_status:#x}")
        if result["pulse"] and (offset, residual) != (result["oc"], result["residual"]):
            strobe = result["strobe"]
            self.failures.append(f"{where}: oc, e {(offset, residual)}, model "
                                 f"{(result['oc'], result['residual'])} (record C={strobe.coarse} "
                                 f"code {strobe.code})")
        active = await self.bench.read(INTERVAL_ACTIVE)
        if active != result["interval"]:
            self.failures.append(f"{where}: INTERVAL_ACTIVE {active}")

    def _b_record(self, grid, tick):
        # B's epoch record: the first B record with time at or after the grid.
        best = None
        for strobe in reversed(self.stamp.driver.driven):
            if strobe.coarse < tick - 8:
                break
            if strobe.kind != "bedge":
                continue
            if self.gnss.record_time(strobe) >= grid and (best is None
                                                           or strobe.coarse < best.coarse):
                best = strobe
        return best

    async def _check_phases(self, result, label):
        bench, model = self.bench, self.phase
        where = f"{label} epoch at tick {result['tick']} ({result['interval']} us)"
        model.tick(result["interval"])
        flags = 0
        expected = {"x_ag": 0, "x_ab": 0, "x_bg": 0, "e_t": 0}
        if result["valid"]:
            strobe = result["strobe"]
            channel = strobe.channel
            fine = self.stamp.model.tables[channel][strobe.code]
            latency = self.stamp.model.latencies[channel]
            correction = result["oc"] - (self.gnss.record_time(strobe) - result["grid"])
            origin, x_ag = model.reference(self.coarse(strobe.coarse),
                                           fine + latency - correction)
            flags |= AG_VALID | (AG_ORIGIN if origin else 0)
            expected["x_ag"] = x_ag
            if abs(result["oc"]) <= FINE_PER_S:
                flags |= ET_VALID
                expected["e_t"] = result["oc"]
        record = self._b_record(result["grid"], result["tick"])
        if record is None:
            if self.with_b:
                self.failures.append(f"{where}: the board sent no B record")
        else:
            fine = self.stamp.model.tables[record.channel][record.code]
            valid, origin, x_ab = model.b_sample(self.coarse_start + record.coarse, fine, 0)
            if valid:
                flags |= AB_VALID
                expected["x_ab"] = x_ab
            flags |= AB_ORIGIN if origin else 0
        if flags & AG_VALID and flags & AB_VALID:
            flags |= BG_VALID
            expected["x_bg"] = expected["x_ag"] - expected["x_ab"]
        status = await bench.read(PM_STATUS)
        seen = {name: signed(await bench.host.read64(address), 64) for name, address in PHASES}
        if status & 0x3F != flags:
            self.failures.append(f"{where}: phase flags {status & 0x3F:#x}, model {flags:#x}")
        if (status >> 8) & 0xFF != self.set_count & 0xFF:
            self.failures.append(f"{where}: set count {(status >> 8) & 0xFF}, "
                                 f"model {self.set_count & 0xFF}")
        for name, value in expected.items():
            if seen[name] != value:
                self.failures.append(f"{where}: {name} {seen[name]}, model {value}")
        result["phases"] = seen
        result["flags"] = status & 0x3F
        result["model_phases"] = expected
        result["model_flags"] = flags

    async def statistics(self, result, label):
        """Hook for a run that models the Allan and ensemble sections of
        the program. It returns f_A for the servo model, or None for the
        ensemble of A alone."""
        return None

    async def _run_servo(self, result, label):
        where = f"{label} epoch at tick {result['tick']} ({result['interval']} us)"
        # The program's rate is rounded from a fixed-point product, which may
        # round the other way from float64 at a half.
        active = signed(await self.bench.read(RATE_ACTIVE), 32)
        if abs(active - self.rate) > self.rate_tolerance:
            self.failures.append(f"{where}: RATE_ACTIVE {active}, model {self.rate}")
        if self.servo is None or result["tick"] <= self.servo_from:
            return
        error_valid = bool(result["flags"] & ET_VALID)
        outcome = self.servo.epoch(result["mode"], result["oc"] if error_valid else 0,
                                   error_valid, result["residual"], result["valid"], False,
                                   result["interval"] * 1000.0, result["freq_a"],
                                   result["interval_next"] * 1000.0)
        if outcome.step is not None or outcome.slew is not None:
            self.failures.append(f"{where}: the model's servo asks for a step or slew")
        self.rate_next = outcome.rate
        if self.rate_tolerance > 1:
            # The rate may then part from the model's within the tolerance,
            # so the ToD of the testbench takes the program's rate once it
            # has been checked.
            written = signed(await self.bench.read(SRV + 0x38), 32)
            self.rate_worst = max(self.rate_worst, abs(written - outcome.rate))
            if abs(written - outcome.rate) > self.rate_tolerance:
                self.failures.append(f"{where}: RATE {written}, model {outcome.rate}")
            else:
                self.rate_next = written
        result["servo"] = (outcome.rate, outcome.dac)

    def check_dac_frames(self):
        """Frames start in the cycle after a tick: D_base at the first tick
        after reset, then at each tick the code of the servo run before it."""
        expected = [(self.results[0]["tick"], self.servo.config.dac_base)]
        for index, result in enumerate(self.results[:-1]):
            if "servo" in result:
                expected.append((self.results[index + 1]["tick"], result["servo"][1]))
        seen = [(start - 1, code) for start, _, code in self.dac.frames]
        if seen[:len(expected)] != expected:
            self.failures.append(f"DAC frames (tick, code) {seen}, model {expected}")
        self.failures += self.dac.errors
        return len(expected)

    async def check_counters(self):
        counts = await self.gnss.counters()
        if counts != self.reference.counts:
            self.failures.append(f"gref counters {counts}, model {self.reference.counts}")
        seen = {name: await self.bench.read(address) for name, address in PM_COUNTERS}
        expected = {"ab_steps": self.phase.ab_steps, "ag_restarts": self.phase.ag_restarts,
                    "b_old": 0}
        if seen != expected:
            self.failures.append(f"phase counters {seen}, model {expected}")

    def check_ticks(self):
        """The epoch interrupt rises a fixed number of cycles after each of
        the model's ticks, whatever the interval."""
        delays = []
        for result in self.results:
            rise = next((cycle for cycle in self.irq_rises if cycle >= result["tick"]), None)
            delays.append(None if rise is None else rise - result["tick"])
        if len(set(delays)) != 1 or delays[0] is None or delays[0] > 16:
            self.failures.append(f"epoch interrupt after the model's ticks by {delays} cycles")
        if len(self.irq_rises) != len(self.results):
            self.failures.append(f"{len(self.irq_rises)} epoch interrupts for "
                                 f"{len(self.results)} ticks")
        return delays

    async def tod_status(self):
        return await self.bench.read(TOD_STATUS)
