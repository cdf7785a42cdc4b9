import math

import cocotb

from epoch_bench import RATE_ACTIVE
from gnss_bench import INTERVAL_FINE
from gref import ACQUISITION, HOLDOVER, TRACKING, GnssReference
from test_held import ET_VALID, HeldRun
from timebase import signed
from top_bench import GREF, SRV, tod_snapshot

LAG_PS = -39e3
TC_LOG2 = 12                         # least proportional pull while tracking
FIT_LOG2 = 4
INTERVAL_NS = 10_000.0
FINE = 65_536.0
MODE_NAMES = {TRACKING: "tracking", ACQUISITION: "acquisition", HOLDOVER: "holdover"}

# REGISTERS
GREF_CTRL = GREF + 0x000
ACQUIRE = 1 << 0
GREF_OFFSET = GREF + 0x050
GREF_COUNTS = GREF + 0x024
STEP_COUNT = SRV + 0x44
SLEW_COUNT = SRV + 0x48

# COUNTS
STAY = 0xFF04                        # LOCK 255, HOLD 4
LOCK_ONE = 0x0104
LOCK_HOLD_ONE = 0x0101
STAY_HOLD_ONE = 0xFF01

# TIME OF DAY
PERIOD_U = 25                        # coarse period in u, times 2^48 + r
FINE_U = 12 << 32                    # u per fine unit
RATE_LAG = 31                        # a tick's rate acts on the increment from here
STEP_TOLERANCE = 2                   # fine units, the snapshot truncates at both ends
WRITE_MARGIN = 8                     # a GNSS configuration write must lead its tick by this


def counts_fields(value):
    return value & 0xFF, value >> 8 & 0xFF


def increments(cycles, rate):
    # Sum of the increments of `cycles` cycles at rate r, in u.
    return cycles * PERIOD_U * ((1 << 48) + rate)


def next_tick(snapshot):
    # Cycle of the first tick after a snapshot, to within a cycle.
    coarse, time, rate = snapshot
    grid = (time // INTERVAL_FINE + 1) * INTERVAL_FINE
    return coarse + math.ceil((grid - time) * FINE_U / increments(1, rate))


def tod_moved(first, second):
    """ToD movement between two snapshots that one tick lies between, in
    fine units, beyond the increments at the rate of each side. With no
    slew running this is the step applied at that tick."""
    start, time_first, rate_first = first
    end, time_second, rate_second = second
    change = next_tick(first) + RATE_LAG
    counted = increments(change - start, rate_first) + increments(end - change, rate_second)
    return time_second - time_first - counted / FINE_U


def ns(fine):
    return f"{fine / FINE:.3f} ns"


class AcquireRun(HeldRun):
    """The held bench with the GNSS host writes of a plan after given runs,
    and with the GNSS pulses following every step that the ToD takes, so
    that the lag returns after each step. Epochs are numbered from the first
    pulse. The reference's modes and validity come from its model, fed with
    the block's corrected offsets, and the servo model takes those and the
    block's residual and e_T."""

    def __init__(self, dut, seed, epochs, writes, missing=()):
        super().__init__(dut, seed, LAG_PS, epochs, TC_LOG2, FIT_LOG2)
        self.count = epochs
        self.writes = writes
        self.missing = set(missing)
        hold, lock = counts_fields(STAY)
        self.reference = GnssReference(hold=hold, lock=lock)
        self.predicted = 0
        self.counts_next = None
        self.acquire_next = False
        self.snapshots = []
        self.entries = []
        self.base = None

    async def start(self):
        await super().start()
        bench = self.bench
        await bench.write(GREF_COUNTS, STAY)
        if bench.cycles.now() + WRITE_MARGIN >= self.pulse_cycle(self.first):
            self.failures.append("COUNTS written too late for the first pulse's epoch")
        self.base = (await bench.read(STEP_COUNT), await bench.read(SLEW_COUNT))

    async def _snapshot(self):
        coarse, time = await tod_snapshot(self.bench)
        rate = signed(await self.bench.read(RATE_ACTIVE), 32)
        return coarse, time, rate

    def _followed(self, epoch):
        # A step applied at tick j + 1 is first seen by the pulse of epoch
        # j + 2, because each pulse comes the lag ahead of its tick.
        moved = [tod_moved(first, second) for first, second
                 in zip(self.snapshots, self.snapshots[1:])]
        return sum(moved[:max(0, epoch - 1)])

    # EPOCHS
    async def run_plan(self):
        bench, gnss = self.bench, self.gnss
        for epoch in range(self.count):
            index = self.first + epoch
            pulse = epoch not in self.missing
            if pulse:
                await bench.cycles.fall(max(bench.cycles.now() + 1,
                                            self.pulse_cycle(index) - 1300))
                gnss.pulse(index, shift_ps=-self._followed(epoch) / 65.536)
                await gnss.write_correction(index, bench.cycles.now() + 1)
            await bench.cycles.fall(self.pulse_cycle(index) + 3400)
            seen = await self._observe()
            seen["offset"] = signed(await bench.host.read64(GREF_OFFSET), 64)
            for address, value in self.writes.get(epoch, ()):
                await bench.write(address, value)
            snapshot = await self._snapshot()
            if next_tick(snapshot) - snapshot[0] <= WRITE_MARGIN:
                self.failures.append(f"epoch {epoch}: host writes and snapshot too close to "
                                     f"the next tick")
            self.snapshots.append(snapshot)
            self._model(epoch, index, pulse, seen)
            for address, value in self.writes.get(epoch, ()):
                if address == GREF_COUNTS:
                    self.counts_next = value
                elif address == GREF_CTRL and value & ACQUIRE:
                    self.acquire_next = True
        # The last run's step lands at the next tick, after which one more
        # snapshot measures it.
        await bench.cycles.fall(self.pulse_cycle(self.first + self.count) + 3400)
        self.snapshots.append(await self._snapshot())

    def _model(self, epoch, index, pulse, seen):
        reference = self.reference
        if self.counts_next is not None:
            reference.hold, reference.lock = (field or 1 for field in
                                              counts_fields(self.counts_next))
            self.counts_next = None
        correction = self.gnss.pulses[index][1] if pulse else None
        offset = seen["offset"] - correction if pulse else None
        decision = reference.epoch(offset, correction, self.predicted)
        mode = decision["mode"]
        if self.acquire_next:
            reference._enter(ACQUISITION)
            reference.extra = 0
            mode = ACQUISITION
            self.acquire_next = False
        valid = decision["valid"]
        if valid:
            self.predicted = decision["oc"]

        # No epoch sees a slew: the ToD only lags, so no slew is requested,
        # and a slew of the block fails the SLEW_COUNT comparison below.
        residual = seen["residual"] if valid else 0
        result = self.servo.epoch(mode, seen["e_t"] if valid else 0, valid, residual, valid,
                                  False, INTERVAL_NS, seen["frequencies"][0])
        last = self.entries[-1] if self.entries else None
        steps, slews = (last["steps"], last["slews"]) if last else self.base
        self.entries.append({"epoch": epoch, "mode": mode, "valid": valid,
                             "residual": residual, "step": result.step, "slew": result.slew,
                             "seen": seen, "steps": seen["steps"], "slews": seen["slews"],
                             "new_steps": seen["steps"] - steps,
                             "new_slews": seen["slews"] - slews})

    # CHECKS
    def check(self, plan, needed):
        """plan: the model modes that the case is built to reach, needed:
        the epochs in which the case needs a model request."""
        requests = []
        failures = []
        moved = [tod_moved(first, second) for first, second
                 in zip(self.snapshots, self.snapshots[1:])]
        last_request = None
        for entry, amount in zip(self.entries, moved):
            epoch, seen = entry["epoch"], entry["seen"]
            entry["moved"] = amount
            where = f"epoch {epoch}"
            if seen["raced"]:
                failures.append(f"{where}: the registers were read across the next run")
            if epoch and seen["runs"] != 1:
                failures.append(f"{where}: {seen['runs']} program runs ended since the last "
                                f"epoch")
            if seen["mode"] != entry["mode"]:
                failures.append(f"{where}: GNSS mode {MODE_NAMES.get(seen['mode'], seen['mode'])}"
                                f", model {MODE_NAMES[entry['mode']]}")
            if seen["valid"] != entry["valid"]:
                failures.append(f"{where}: pulse valid {seen['valid']}, model {entry['valid']}")
            if bool(seen["published"] & ET_VALID) != entry["valid"]:
                failures.append(f"{where}: e_T valid {bool(seen['published'] & ET_VALID)}, "
                                f"model {entry['valid']}")
            if entry["slew"] is not None:
                failures.append(f"{where}: the model slews, the case needs a lagging ToD")
            if entry["new_slews"]:
                failures.append(f"{where}: SLEW_COUNT rose by {entry['new_slews']}, the model "
                                f"makes no slew")
            expected = entry["step"] or 0
            block = self._block_request(entry)
            model = f"a step of {ns(expected)}" if entry["step"] else "no request"
            context = (f"{MODE_NAMES[entry['mode']]}, e {ns(entry['residual'])} "
                       f"{'valid' if entry['valid'] else 'not valid'}, last model request "
                       f"{'none' if last_request is None else f'in epoch {last_request}'}")
            if entry["new_steps"] != int(entry["step"] is not None):
                requests.append(f"{where} ({context}): model {model}, block {block}")
            elif abs(amount - expected) > STEP_TOLERANCE:
                requests.append(f"{where} ({context}): model {model}, the ToD moved "
                                f"{ns(amount)} at the next tick")
            if entry["step"] is not None:
                last_request = epoch
        model_modes = [entry["mode"] for entry in self.entries]
        if model_modes[:len(plan)] != plan:
            failures.append(f"the model's modes {model_modes} miss the case's plan {plan}")
        model_epochs = self.model_steps()
        missed = [epoch for epoch in needed if epoch not in model_epochs]
        if missed:
            failures.append(f"the model makes no request in epochs {missed}, which the case "
                            f"needs")
        if requests:
            failures.insert(0, f"steps in epochs {model_epochs} from the model and "
                               f"{self.block_steps()} from the block")
            failures[1:1] = requests
        self.failures = failures + self.failures

    @staticmethod
    def _block_request(entry):
        if entry["new_steps"] == 0:
            return f"no request (STEP_COUNT {entry['steps']})"
        if entry["new_steps"] == 1:
            return f"a step of {ns(entry['moved'])} (STEP_COUNT {entry['steps']})"
        return f"{entry['new_steps']} step requests (STEP_COUNT {entry['steps']})"

    def model_steps(self):
        return [entry["epoch"] for entry in self.entries if entry["step"] is not None]

    def block_steps(self):
        return [entry["epoch"] for entry in self.entries for _ in range(entry["new_steps"])]

    def table(self):
        for entry in self.entries:
            seen = entry["seen"]
            yield (f"epoch {entry['epoch']}: mode {seen['mode']} model {entry['mode']}, "
                   f"e {entry['residual']}, STEP_COUNT {entry['steps']}, model step "
                   f"{entry['step'] or 0}, ToD moved {entry['moved']:.1f} (fine units)")


async def skip_case(dut, seed, label, epochs, writes, plan, needed, missing=()):
    run = AcquireRun(dut, seed, epochs, writes, missing)
    await run.start()
    await run.run_plan()
    run.check(plan, needed)
    for line in run.table():
        dut._log.info(line)
    if run.failures:
        run.failures[0] = f"{label}: {run.failures[0]}"
    assert not run.failures, "\n".join(run.failures[:20])


def tracking_case(tracking):
    # A 39 ns lag in acquisition with LOCK 255, a request in epoch 3, the
    # last acquisition epoch before LOCK 1 locks the reference in epoch 4,
    # and CTRL.ACQUIRE after `tracking` epochs of tracking.
    back = 4 + tracking
    writes = {3: [(GREF_COUNTS, LOCK_ONE)],
              back - 1: [(GREF_COUNTS, STAY), (GREF_CTRL, ACQUIRE)]}
    plan = [ACQUISITION] * 4 + [TRACKING] * tracking + [ACQUISITION] * 6
    label = (f"39 ns lag, step in epoch 3, the last acquisition epoch before the lock, "
             f"{tracking} tracking epoch{'s' if tracking > 1 else ''}, acquisition again "
             f"from epoch {back}")
    return label, back + 6, writes, plan


@cocotb.test()
async def test_acquire_after_one_tracking(dut):
    # Epoch 5 is the second epoch after the request and is skipped.
    label, epochs, writes, plan = tracking_case(1)
    await skip_case(dut, 341, label, epochs, writes, plan, needed=(0, 3, 6))


@cocotb.test()
async def test_acquire_after_two_tracking(dut):
    label, epochs, writes, plan = tracking_case(2)
    await skip_case(dut, 342, label, epochs, writes, plan, needed=(0, 3, 6))


@cocotb.test()
async def test_acquire_after_three_tracking(dut):
    label, epochs, writes, plan = tracking_case(3)
    await skip_case(dut, 343, label, epochs, writes, plan, needed=(0, 3, 7))


@cocotb.test()
async def test_acquire_after_holdover(dut):
    # LOCK 1 and HOLD 1 from epoch 4: the reference locks in epoch 4, the
    # missing pulse of epoch 5 puts it in holdover, and the valid pulse of
    # epoch 6 returns it to acquisition. LOCK 255 holds it there from 7.
    writes = {3: [(GREF_COUNTS, LOCK_HOLD_ONE)], 6: [(GREF_COUNTS, STAY_HOLD_ONE)]}
    plan = [ACQUISITION] * 4 + [TRACKING, HOLDOVER] + [ACQUISITION] * 6
    label = ("39 ns lag, step in epoch 3, the last acquisition epoch before the lock, "
             "tracking in epoch 4, holdover in 5, acquisition again from epoch 6")
    await skip_case(dut, 344, label, 12, writes, plan, needed=(0, 3, 6), missing=(5,))
