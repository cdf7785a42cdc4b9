import math
import os

import cocotb

from allan import binary32_bits
from ensemble import ONE
from loop_bench import FIRST_PULSE, IRQ_MEMBER_DROP, LoopRun
from top_bench import AVAR, CSR, ENS

# Registers of the ensemble and Allan windows with their reset values. The
# tests read them back, and only the case of a member dropped again then
# writes one of them (DROP_EPOCHS). Their other writes are to the
# ToD (the host step to UTC, the slew bound and the outputs), to the servo
# (slew bound, loop filter and ENABLE, so that the program steers A) and the
# receiver's sawtooth corrections, which the block needs to lock at all.
RESET_VALUES = {
    ENS + 0x000: 0x4000_0000,          # CAP
    ENS + 0x004: 6400,                 # KSIGMA2, k = 5
    ENS + 0x008: 0x0000_0206,          # GAINS
    ENS + 0x00C: 64,                   # DROP_EPOCHS
    ENS + 0x010: 32,                   # MIN_PAIRS
    ENS + 0x040: 0x2B8C_BCCC,          # DEFAULT_AVAR of A, 1e-12
    ENS + 0x044: 0x2B8C_BCCC,          # DEFAULT_AVAR of B
    AVAR + 0x008: 0x0D80_0000,         # FLOOR, 2^-100
}
FLOOR_BITS = 0x0D80_0000
MIN_PAIRS = 32
LAG_PS = -300e3
WHITE_FM = (1e-8, 2e-7)                # A and B, the levels of the Allan suite at 10 us
B_STEP = 2e-5                          # 200 ps per epoch at 10 us
REDROP_EPOCHS = 19
REDROP_STEP_EPOCH = 10
REDROP_STEP = 1e-4                     # 1 ns per epoch at 10 us
REDROP_DROP_EPOCHS = 6

# RUN LENGTHS
# Epochs of the noise, quiet-pair and B-step cases and the epoch at which B
# steps. make test runs the short set, which still leaves at least 20
# epochs on measured variances (MIN_PAIRS is reached near epoch 33) and
# steps B once they are in use. The long variant runs the full set.
LENGTHS = {
    "short": {"noise": 60, "quiet_pair": 60, "b_step": 64, "step_epoch": 40},
    "long": {"noise": 240, "quiet_pair": 80, "b_step": 120, "step_epoch": 80},
}
LENGTH = LENGTHS[os.environ.get("ENS_RESET_LENGTH", "short")]
STEP_EPOCH = LENGTH["step_epoch"]


def weight_tolerance(weights):
    # Hat results of one binary32 ulp and the program's 2 LSB on each raw
    # weight, as in the ensemble harness.
    return 4 + math.ceil(2e-6 * weights[0] * weights[1] / ONE)


class ResetRun(LoopRun):
    """The loop with every ensemble and Allan register at its reset value.
    Each epoch also reads the level-0 results and the ensemble status.
    White FM on A and B reaches the model through the measured phases only,
    which is all that its ensemble and Allan estimator take."""

    def __init__(self, dut, seed, epochs, b_steps=(), white_fm=WHITE_FM, noise_ps=30.0):
        super().__init__(dut, seed, LAG_PS, epochs + 4, noise_ps=noise_ps, b_steps=b_steps,
                         ensemble_reset=True, measured_gnss=True, white_fm=white_fm)

    async def _observe(self):
        seen = await super()._observe()
        bench = self.bench
        seen["hats"] = (await bench.read(AVAR + 0x10C), await bench.read(AVAR + 0x110))
        seen["pairs"] = await bench.host.read64(AVAR + 0x118)
        seen["status"] = await bench.read(ENS + 0x018)
        return seen


def program_status(status):
    return (int(status["coast"]) | int(status["default"]) << 1
            | int(status["gnss_decided"]) << 2 | int(status["stepped"]) << 3)


async def check_reset_values(run):
    assert binary32_bits(1e-12) == RESET_VALUES[ENS + 0x040]
    for address, value in RESET_VALUES.items():
        seen = await run.bench.read(address)
        if seen != value:
            run.failures.append(f"register {address:#06x} reads {seen:#x}, reset value {value:#x}")


def compare_epochs(run):
    """Compares STATUS (the weight-sum error included), the weights and
    the level-0 pair count with the model at every epoch. Returns the
    epochs past MIN_PAIRS with a hat of the design at FLOOR."""
    # The block has read x_AB in the ticks before the run, so B is
    # available one epoch before the model has a last reading of it, and
    # the first epoch's weights and unavailable members are not compared.
    floored = []
    for number, (index, seen, record) in enumerate(run.records):
        countdown = sum(1 << j for j, count in enumerate(record["countdown"]) if count)
        unavailable = sum(1 << j for j, on in enumerate(record["status"]["available"]) if not on)
        expected_status = countdown | unavailable << 8 | program_status(record["status"]) << 24
        mask = 0xFF01FFFF if number else 0xFF0100FF
        if seen["status"] & mask != expected_status & mask:
            run.failures.append(f"epoch {index}: STATUS {seen['status']:#010x}, model "
                                f"{expected_status:#010x}")
        tolerance = weight_tolerance(record["weights"])
        if number and any(abs(a - b) > tolerance
                          for a, b in zip(seen["weights"], record["weights"])):
            run.failures.append(f"epoch {index}: weights {seen['weights']}, model "
                                f"{record['weights']}")
        if seen["pairs"] != record["pairs"]:
            run.failures.append(f"epoch {index}: level-0 pairs {seen['pairs']}, model "
                                f"{record['pairs']}")
        if seen["pairs"] >= MIN_PAIRS and FLOOR_BITS in seen["hats"]:
            floored.append(index)
    return floored


async def check_counters(run, expected_drops):
    bench = run.bench
    drops = [await bench.read(ENS + 0x060 + 4 * j) for j in range(2)]
    model_drops = run.model.ensemble.drops
    if drops != expected_drops or model_drops != expected_drops:
        run.failures.append(f"DROPS {drops}, model {model_drops}, expected {expected_drops}")
    if await bench.read(ENS + 0x01C):
        run.failures.append("WEIGHT_ERRORS not zero")
    if await bench.read(ENS + 0x020) != ONE:
        run.failures.append("CHECK_SUM not 2^30")
    dropped = bool(await run.irq_status() & IRQ_MEMBER_DROP)
    if dropped != any(expected_drops):
        run.failures.append(f"member_drop interrupt {dropped}, expected drops {expected_drops}")


def reach(run, floored, epochs_after=20):
    # The case only counts once the weights run on the measured hats for a
    # while and a hat has sat at FLOOR.
    measured = [index for index, _, record in run.records if not record["status"]["default"]]
    if len(measured) < epochs_after:
        run.failures.append(f"only {len(measured)} epochs past MIN_PAIRS")
    if not floored:
        run.failures.append("no level-0 hat of the design at FLOOR past MIN_PAIRS")
    run.bench.dut._log.info(f"{len(measured)} epochs on measured variances, "
                            f"{len(floored)} of them with a hat at FLOOR")


@cocotb.test()
async def test_reset_values_noise(dut):
    # White GNSS noise of 30 ps, white FM on A and B and the bins of every
    # reading, most epochs past MIN_PAIRS (200 of 240 in the long run). The
    # step test must drop no member, while the hat of A sits at FLOOR in
    # many epochs.
    epochs = LENGTH["noise"]
    run = ResetRun(dut, 501, epochs)
    await run.start()
    await check_reset_values(run)
    await run.run(epochs)
    floored = compare_epochs(run)
    reach(run, floored)
    await check_counters(run, [0, 0])
    dut._log.info(f"weights (epoch, design, model) "
                  f"{[(i, s['weights'], r['weights']) for i, s, r in run.records]}")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_reset_values_quiet_pair(dut):
    # A and B without noise of their own, B 1.5e-9 from A. B's edges then
    # keep their place against A's clock for hundreds of epochs, so x_AB
    # reads the same bin every epoch and both level-0 hats sit at FLOOR.
    # The only noise is the receiver's 30 ps. No member may be dropped.
    epochs = LENGTH["quiet_pair"]
    run = ResetRun(dut, 503, epochs, white_fm=(0.0, 0.0))
    await run.start()
    await check_reset_values(run)
    await run.run(epochs)
    floored = compare_epochs(run)
    reach(run, floored)
    await check_counters(run, [0, 0])
    dut._log.info(f"STATUS (epoch, design) "
                  f"{[(i, hex(s['status'])) for i, s, _ in run.records[28:44]]}")
    assert not run.failures, "\n".join(run.failures[:20])


async def b_step_case(dut, seed):
    epochs = LENGTH["b_step"]
    run = ResetRun(dut, seed, epochs, b_steps=[(FIRST_PULSE + STEP_EPOCH, B_STEP)])
    await run.start()
    await check_reset_values(run)
    await run.run(epochs)
    floored = compare_epochs(run)
    reach(run, floored)
    await check_counters(run, [0, 1])
    dut._log.info(f"STATUS (epoch, design) "
                  f"{[(i, hex(s['status'])) for i, s, _ in run.records[STEP_EPOCH - 4:]]}")
    assert not run.failures, "\n".join(run.failures[:20])


@cocotb.test()
async def test_reset_values_b_step(dut):
    # The same reset values and noise with a frequency step of 2e-5 in B
    # after STEP_EPOCH epochs. GNSS pins the step on B, so B alone is
    # dropped, in the epoch the model drops it.
    await b_step_case(dut, 502)



class DropCountRun(ResetRun):
    """Also reads the drop counters, the drop counts and member_drop in each
    epoch, and clears member_drop once it has been seen."""

    async def _observe(self):
        seen = await super()._observe()
        bench = self.bench
        seen["drops"] = [await bench.read(ENS + 0x060 + 4 * j) for j in range(2)]
        seen["countdown"] = [await bench.read(ENS + 0x10C + 32 * j) & 0xFFFF for j in range(2)]
        seen["member_drop"] = bool(await self.irq_status() & IRQ_MEMBER_DROP)
        if seen["member_drop"]:
            await bench.write(CSR + 0x010, IRQ_MEMBER_DROP)
        return seen


@cocotb.test()
async def test_reset_values_b_dropped_again(dut):
    # DROP_EPOCHS of 6 and a step of 1e-4 in B after ten epochs, with 20 ps
    # of GNSS noise. GNSS blames B. Six epochs of re-estimation at KR leave
    # B's frequency short of the step by more than the pair threshold, so
    # the run that brings its count to zero drops it again. Every drop must
    # count in DROPS[1] and raise member_drop.
    run = DropCountRun(dut, 504, REDROP_EPOCHS, white_fm=(0.0, 0.0), noise_ps=20.0,
                       b_steps=[(FIRST_PULSE + REDROP_STEP_EPOCH, REDROP_STEP)])
    run.model.ensemble.config.drop_epochs = REDROP_DROP_EPOCHS
    await run.start()
    await check_reset_values(run)
    await run.bench.write(ENS + 0x00C, REDROP_DROP_EPOCHS)
    await run.run(REDROP_EPOCHS)

    # DROPS AND COUNTS BY EPOCH
    previous = [0, 0]
    for index, seen, record in run.records:
        raised = record["drops"] != previous
        previous = record["drops"]
        if seen["drops"] != record["drops"]:
            run.failures.append(f"epoch {index}: DROPS {seen['drops']}, model {record['drops']}")
        if seen["countdown"] != record["countdown"]:
            run.failures.append(f"epoch {index}: MEMBER DROP {seen['countdown']}, model "
                                f"{record['countdown']}")
        if seen["member_drop"] != raised:
            run.failures.append(f"epoch {index}: member_drop {seen['member_drop']}, model "
                                f"drops {record['drops']}")
    compare_epochs(run)
    if await run.bench.read(ENS + 0x01C):
        run.failures.append("WEIGHT_ERRORS not zero")

    # CASE REACHED
    # The model must drop B twice, GNSS deciding each time, and the second
    # time in the run where B's count of the first drop runs out.
    drop_epochs = [number for number, (_, _, record) in enumerate(run.records)
                   if record["status"]["stepped"]]
    records = [record for _, _, record in run.records]
    reached = (run.model.ensemble.drops == [0, 2] and len(drop_epochs) == 2
               and all(records[number]["status"]["gnss_decided"] for number in drop_epochs)
               and records[drop_epochs[1] - 1]["countdown"][1] == 1)
    if not reached:
        run.failures.append(f"the model did not drop B again: drops {run.model.ensemble.drops}, "
                            f"step test in epochs {drop_epochs}")
    dut._log.info("(epoch, DROPS, MEMBER DROP, member_drop) "
                  f"{[(i, s['drops'], s['countdown'], s['member_drop']) for i, s, _ in run.records]}")
    assert not run.failures, "\n".join(run.failures[:20])
