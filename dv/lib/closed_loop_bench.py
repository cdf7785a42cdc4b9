import cocotb
import numpy as np

from board import FrontEnd, GnssReceiver, Interpolator, OscillatorA, OscillatorB
from board_bench import DacSlave, PulseMonitor
from gnss_bench import GnssBench
from loop import LoopModel
from top_bench import ENS, SRV, TOD

INTERVAL_CYCLES = 4800
FINE_PER_S = 10**9 * 65_536
BOUND_CAP = 1_717_986_918_400
UTC_SECONDS = 1_800_000_000


def board_options(bench, seed, utc_fraction_ps, a_offset, b_offset, gnss_noise_ps,
                  a_white=0.0, a_walk=0.0, a_aging=0.0, b_white=0.0, gnss_latency_ps=3000.0):
    # One description of the board, built twice: for the testbench and for
    # the model, so that both see the same noise.
    first_grid = np.ceil(utc_fraction_ps / 1e7) * 1e7 - utc_fraction_ps
    return {
        "a": dict(offset=a_offset, white_fm=a_white, random_walk_fm=a_walk,
                  aging_per_s=a_aging, seed=seed),
        "b": dict(offset=b_offset, white_fm=b_white, seed=seed + 1, start_ps=37_000.0),
        "receiver": dict(interval_ps=1e7, noise_ps=gnss_noise_ps, quantum_ps=8000.0,
                         phase_ps=3217.0, grid_origin_ps=float(first_grid), seed=seed + 7),
        "gnss_interpolator": dict(seed=seed * 100 + bench.gnss_channel),
        "b_interpolator": dict(seed=seed * 100 + bench.b_channel),
        "gnss_front": dict(latency_ps=gnss_latency_ps),
        "b_front": dict(latency_ps=0.0),
    }


class LoopRun:
    """The closed loop at the top: servo enabled, the DAC steering A, GNSS
    pulses with their corrections, and output 0 on the grid, next to the
    loop model built from the same board description."""

    def __init__(self, bench, seed, utc_fraction_ps=0.99993e12, lead_ps=0.0, tc_log2=4,
                 outage=(), cap=None, b_step=None, **noise):
        self.bench = bench
        self.options = board_options(bench, seed, utc_fraction_ps, **noise)
        self.gnss = GnssBench(bench, seed, UTC_SECONDS, utc_fraction_ps,
                              latency_ps=self.options["gnss_front"]["latency_ps"])
        stamp = self.gnss.stamp
        stamp.clock = OscillatorA(**self.options["a"])
        stamp.oscillator_b = OscillatorB(**self.options["b"])
        stamp.driver.clock = stamp.clock
        stamp.driver.oscillator_b = stamp.oscillator_b
        stamp.interpolators[bench.gnss_channel] = Interpolator(**self.options["gnss_interpolator"])
        stamp.interpolators[bench.b_channel] = Interpolator(**self.options["b_interpolator"])
        stamp.frontends[bench.gnss_channel] = FrontEnd(**self.options["gnss_front"])
        stamp.frontends[bench.b_channel] = FrontEnd(**self.options["b_front"])
        self.gnss.receiver = GnssReceiver(**self.options["receiver"])
        self.lead = lead_ps
        self.tc_log2 = tc_log2
        self.outage = set(outage)
        self.model = LoopModel(self.options, UTC_SECONDS, utc_fraction_ps, 2 * INTERVAL_CYCLES,
                               bench.n_tau, bench.gnss_channel, bench.b_channel,
                               stamp.latency_fine[bench.gnss_channel],
                               servo_options=dict(tc_log2=tc_log2, fit_log2=4,
                                                  slew_bound=BOUND_CAP),
                               outage=outage)
        self.cap = cap
        if cap is not None:
            self.model.ensemble.cap = cap
        if b_step is not None:
            stamp.oscillator_b.add_step(*b_step)
            self.model.b.add_step(*b_step)
        self.pulses = None
        self.dac = None

    async def start(self, pulses):
        bench, gnss = self.bench, self.gnss
        await gnss.start()
        self.dac = DacSlave(bench.dut, bench.cycles, gnss.stamp.clock).start()
        self.pulses = PulseMonitor(bench.dut, bench.cycles, gnss.stamp.clock, bench.n_out).start()
        await bench.write(TOD + 0x040, BOUND_CAP & 0xFFFFFFFF)
        await bench.write(TOD + 0x044, BOUND_CAP >> 32)
        await bench.write(SRV + 0x018, BOUND_CAP & 0xFFFFFFFF)
        await bench.write(SRV + 0x01C, BOUND_CAP >> 32)
        await bench.write(SRV + 0x004, self.tc_log2 | 4 << 8)
        await bench.write(SRV + 0x000, 1)
        if self.cap is not None:
            await bench.write(ENS + 0x000, self.cap)
        assert bench.cycles.now() < INTERVAL_CYCLES - 10, "set-up ran past the first tick"
        self.model.run_first()
        seconds, intervals, remainder = gnss.step_to_utc(self.lead, 2 * INTERVAL_CYCLES)
        await gnss.host_step(seconds, intervals, remainder)
        self.model.utc_step_amount(2 * INTERVAL_CYCLES, seconds, intervals, remainder)
        self.schedule = cocotb.start_soon(self._corrections(pulses))

        # Output 0 starts once the UTC step is in force, so its first
        # target is the next whole second of UTC.
        await bench.cycles.fall(2 * INTERVAL_CYCLES + 100)
        await bench.write(TOD + 0x100, 10_000)
        await bench.write(TOD + 0x110, 1)
        self.enabled_at = bench.cycles.now()

    async def _corrections(self, count):
        # Every pulse with its correction 2,000 cycles ahead. Pulses of the
        # outage are drawn and dropped, so the receiver noise stays aligned.
        gnss = self.gnss
        clock = gnss.stamp.clock
        for index in range(count):
            if index in self.outage:
                gnss.receiver.pulse(index)
                continue
            strobe = gnss.pulse(index)
            at = clock.first_edge_at_or_after(gnss.pulses[index][0]) - 2000
            if at > self.bench.cycles.now():
                await gnss.write_correction(index, at)

    def errors(self):
        # Output pulses against the UTC instants of their targets, design
        # and model, from the first whole second on.
        design = []
        model = []
        first_target = (UTC_SECONDS + 1) * FINE_PER_S
        for number, (cycle, code, leave_ps) in enumerate(self.pulses.pulses[0]):
            target = first_target + number * 10_000 * 65_536
            utc_ps = (target - UTC_SECONDS * FINE_PER_S) / 65.536 - self.model.utc_fraction
            design.append(leave_ps - utc_ps)
            model.append(self.model.pulse_error_ps(target, self.enabled_at + 12))
        return np.asarray(design), np.asarray(model)
