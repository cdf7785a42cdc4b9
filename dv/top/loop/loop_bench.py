import numpy as np

from allan import binary32_bits, binary32_value
from board import GnssReceiver, Interpolator
from board_bench import DacSlave, PulseMonitor
from ensemble import EnsembleConfig
from gnss_bench import INTERVAL_CYCLES, INTERVAL_PS, GnssBench
from gref import TRACKING
from loop import LoopModel
from servo import ServoConfig
from timebase import signed
from top_bench import CSR, ENS, GREF, PM, SRV, TOD, TopBench

BOUND_CAP = 1_717_986_918_400
UTC_FRACTION_PS = 1e12 - 16 * INTERVAL_PS + 1234.5
NEVER = 0xFFFFFFFF
FIRST_PULSE = 3                      # the first pulse after the step to UTC
IRQ_LOCK = 1 << 3
IRQ_HOLDOVER = 1 << 4
IRQ_MEMBER_DROP = 1 << 14
OUTPUT_PHASE_NS = 1_111              # phase step between outputs
OUTPUT_PHASE_FRAC = 0x1357


class LoopRun:
    """The whole block at a 10 us interval on the board: oscillator A
    steered by the DAC frames, B, the GNSS receiver with its sawtooth
    corrections written by the host, and every output pulsing once an
    interval, output k at a phase of k times 1,111.08 ns.
    The ToD is first stepped to UTC plus a lead, and the loop takes over
    from acquisition. Every epoch is run through the loop model as well."""

    def __init__(self, dut, seed, lead_ps, epochs, noise_ps=30.0, tc_log2=8, cap=1 << 30,
                 a_offset=1e-9, b_offset=-5e-10, efc_gain=1.05e-13, b_steps=(),
                 default_avar=(1e-13, 1e-13), ensemble_reset=False, measured_gnss=False,
                 white_fm=(0.0, 0.0)):
        self.bench = TopBench(dut, seed=seed, watchdog=(epochs + 8) * INTERVAL_CYCLES)
        self.gnss = GnssBench(self.bench, seed, utc_fraction_ps=UTC_FRACTION_PS,
                              noise_ps=noise_ps)
        stamp = self.gnss.stamp
        # Uniform bins, so that the linear table of a fresh reset has no
        # integral error and the measurement noise is the bin width alone.
        for channel in range(self.bench.n_ch):
            stamp.interpolators[channel] = Interpolator(seed=channel, spread=0.0)
        stamp.clock.offset = a_offset
        stamp.clock.efc_gain = efc_gain
        stamp.oscillator_b.offset = b_offset
        # The noise is drawn per segment as edges are first asked for, so it
        # is set before any edge is.
        assert not stamp.clock.noise and not stamp.oscillator_b.noise
        stamp.clock.white_fm, stamp.oscillator_b.white_fm = white_fm
        # B steps (pulse index, fractional step) land on B's first edge at
        # or after that grid time.
        self.first = FIRST_PULSE
        for index, size in b_steps:
            edge = stamp.oscillator_b.first_edge_at_or_after(self.gnss.receiver.grid_time(index))
            stamp.oscillator_b.add_step(edge, size)
        self.lead = lead_ps
        self.epochs = epochs
        self.servo_config = ServoConfig(tc_log2=tc_log2, slew_bound=BOUND_CAP)
        # The level-0 hat at 10 us is dominated by the record quantization,
        # which the model leaves out, so the weights stay on the default
        # variances (MIN_PAIRS out of reach).
        defaults = [binary32_value(binary32_bits(value)) for value in default_avar]
        self.ensemble_config = EnsembleConfig(cap=cap, efc_gain=1844674 / 2.0 ** 64,
                                              min_pairs=NEVER, default_avar=defaults)
        # With ensemble_reset the ensemble and Allan registers keep their
        # reset values, and the model takes the measured x_AG and x_BG as it
        # takes x_AB, so that its level-0 hats see the same quantization.
        self.ensemble_reset = ensemble_reset
        self.measured_gnss = measured_gnss
        if ensemble_reset:
            reset_avar = binary32_value(binary32_bits(1e-12))
            self.ensemble_config = EnsembleConfig(default_avar=(reset_avar, reset_avar))
        self.model = LoopModel(0.0, noise_ps / 1e3, a_offset=a_offset, b_offset=b_offset,
                               efc_gain=efc_gain, servo=self.servo_config,
                               ensemble=self.ensemble_config,
                               b_steps=[(index - self.first, size) for index, size in b_steps])
        self.receiver = GnssReceiver(INTERVAL_PS, noise_ps, seed=seed + 7)
        self.dac = DacSlave(dut, self.bench.cycles, stamp.clock)
        self.pulses = PulseMonitor(dut, self.bench.cycles, stamp.clock, self.bench.n_out)
        self.phases_fine = [k * (OUTPUT_PHASE_NS * 65_536 + OUTPUT_PHASE_FRAC)
                            for k in range(self.bench.n_out)]
        self.records = []
        self.failures = []
        self.noise = {}

    # SET-UP
    async def start(self):
        bench, gnss = self.bench, self.gnss
        await gnss.start()
        self.dac.start()
        self.pulses.start()
        await bench.write(TOD + 0x040, BOUND_CAP & 0xFFFFFFFF)
        await bench.write(TOD + 0x044, BOUND_CAP >> 32)
        await bench.write(SRV + 0x18, BOUND_CAP & 0xFFFFFFFF)
        await bench.write(SRV + 0x1C, BOUND_CAP >> 32)
        await bench.write(SRV + 0x04, self.servo_config.fit_log2 << 8 | self.servo_config.tc_log2)
        if not self.ensemble_reset:
            await bench.write(ENS + 0x000, self.ensemble_config.cap)
            await bench.write(ENS + 0x010, NEVER)
            for j, value in enumerate(self.ensemble_config.default_avar):
                await bench.write(ENS + 0x040 + 4 * j, binary32_bits(value))
        seconds, intervals, remainder = gnss.step_to_utc(self.lead, 2 * INTERVAL_CYCLES)
        applied = await gnss.host_step(seconds, intervals, remainder)
        await bench.write(SRV + 0x00, 1)
        for k, phase in enumerate(self.phases_fine):
            await bench.write(TOD + 0x100 + 32 * k, 10_000)
            await bench.write(TOD + 0x104 + 32 * k, phase >> 16)
            await bench.write(TOD + 0x108 + 32 * k, phase & 0xFFFF)
        # The first output target is the next whole second of the ToD, so
        # the outputs are enabled once the ToD is on UTC.
        await bench.cycles.fall(applied + 60)
        for k in range(bench.n_out):
            await bench.write(TOD + 0x110 + 32 * k, 1)
        self.model.x_t = self.lead / 1e3

    # EPOCHS
    def pulse_cycle(self, index):
        return self.gnss.stamp.clock.first_edge_at_or_after(self.gnss.receiver.grid_time(index))

    async def run(self, count, missing=()):
        """count epochs from the current one. Pulses of the epoch numbers in
        `missing` are not sent."""
        bench, gnss = self.bench, self.gnss
        for _ in range(count):
            index = self.first + len(self.records)
            pulse = index not in missing
            noise_ps = 0.0
            if pulse:
                await bench.cycles.fall(max(bench.cycles.now() + 1, self.pulse_cycle(index) - 1300))
                gnss.pulse(index)
                noise_ps = self._noise(index)
                await gnss.write_correction(index, bench.cycles.now() + 1)
            await bench.cycles.fall(self.pulse_cycle(index) + 3400)
            seen = await self._observe()
            # The model's ensemble takes the A-B phase that the block
            # measured, so that B's edge quantization reaches both alike.
            expected = self.model.epoch(noise_ps / 1e3, pulse, seen["x_ab"], seen.get("gnss"))
            self.records.append((index, seen, expected))
            if seen["mode"] != expected["mode"]:
                self.failures.append(f"epoch {index}: GNSS mode {seen['mode']}, "
                                     f"model {expected['mode']}")

    def _noise(self, index):
        # The board's receiver draws one value per pulse, in the order of
        # the pulses sent, and so does this copy.
        time_ps, correction = self.receiver.pulse(index)
        return time_ps + correction / 65.536 - self.receiver.grid_time(index)

    async def _observe(self):
        bench = self.bench
        status = await bench.read(GREF + 0x004)
        residual = signed(await bench.host.read64(GREF + 0x058), 64)
        e_t = signed(await bench.host.read64(PM + 0x028), 64)
        published = await bench.read(PM + 0x000)
        x_ab = (bool(published >> 1 & 1), signed(await bench.host.read64(PM + 0x018), 64))
        weights = [await bench.read(ENS + 0x100 + 32 * j) & 0x7FFFFFFF for j in range(2)]
        frequencies = [signed(await bench.host.read64(ENS + 0x104 + 32 * j), 64) * 2.0 ** -64
                       for j in range(2)]
        gnss = None
        if self.measured_gnss:
            gnss = (signed(await bench.host.read64(PM + 0x010), 64),
                    signed(await bench.host.read64(PM + 0x020), 64))
        return {"mode": status & 3, "gnss": gnss, "valid": bool(status >> 2 & 1), "residual": residual,
                "e_t": e_t, "x_ab": x_ab, "steps": await bench.read(SRV + 0x44),
                "slews": await bench.read(SRV + 0x48), "weights": weights,
                "frequencies": frequencies}

    # OUTPUT PULSES
    def pulse_errors(self, output=0):
        """Time error of each pulse of an output against true UTC plus the
        output's phase, in ps, by the epoch of its UTC grid time."""
        errors = {}
        receiver = self.gnss.receiver
        phase_ps = self.phases_fine[output] / 65.536
        for _, _, leave_ps in self.pulses.pulses[output]:
            target_ps = leave_ps - phase_ps
            index = int(np.floor((target_ps - receiver.grid_time(0)) / INTERVAL_PS + 0.5))
            errors[index] = target_ps - receiver.grid_time(index)
        return errors

    def measured(self, first=0):
        """e_T of the design and of the model (ps) by epoch."""
        return [(index, round(seen["e_t"] / 65.536, 2), round(record["error"] / 65.536, 2))
                for index, seen, record in self.records if index >= first]

    def frequencies(self, first=0):
        """f_A and f_B against the ensemble (1e-12), design and model."""
        return [(index, [round(value * 1e12, 4) for value in seen["frequencies"]],
                 [round(value * 1e12, 4) for value in record["frequencies"]])
                for index, seen, record in self.records if index >= first]

    def weights(self, first=0):
        """Weight of A in the design and in the model by epoch."""
        return [(index, seen["weights"][0], record["weights"][0])
                for index, seen, record in self.records if index >= first]

    def compare_pulses(self, first_epoch, tolerance_ps, outputs=(0,)):
        # A ToD ahead of UTC reaches each target early, so the pulse error
        # against true time is the negative of the model's x_T, at every
        # output alike. Returns the pulses of the first output compared.
        expected = {index: -record["x_t"] * 1e3 for index, _, record in self.records}
        compared = {}
        for output in outputs:
            compared[output] = []
            for index, error in sorted(self.pulse_errors(output).items()):
                if index < first_epoch or index not in expected:
                    continue
                compared[output].append((index, error, expected[index]))
                if abs(error - expected[index]) > tolerance_ps:
                    self.failures.append(f"output {output} pulse of epoch {index}: {error:.2f} ps "
                                         f"against UTC, model {expected[index]:.2f} ps")
            if not compared[output]:
                self.failures.append(f"output {output}: no pulse after epoch {first_epoch} "
                                     "to compare")
        return compared[outputs[0]]

    async def irq_status(self):
        return await self.bench.read(CSR + 0x010)


def locked_epoch(records):
    for index, seen, _ in records:
        if seen["mode"] == TRACKING:
            return index
    return None
