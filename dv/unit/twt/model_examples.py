import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import twt  # noqa: E402
from timebase import tod_pack, tod_to_fine  # noqa: E402

NS = 65536


def check(label, got, expected):
    if got != expected:
        raise SystemExit(f"{label}: {got}, expected {expected}")


# ENGINE, WORKED BY HAND
t1 = tod_pack(10, 0, 0)
t2 = tod_pack(10, 1000, 0)
t3 = tod_pack(10, 1500, 0)
t4 = tod_pack(10, 2700, 0)
result = twt.exchange(t1, t2, t3, t4, 0, 0)
check("fwd", result["fwd"], 65_536_000)
check("rev", result["rev"], 78_643_200)
check("rtt", result["rtt"], 144_179_200)
check("diff", result["diff"], -13_107_200)
check("theta", result["theta"], -6_553_600)
check("d_ms", result["d_ms"], 72_089_600)
check("sat", result["sat"], False)

check("across a second", twt.time_difference(tod_pack(6, 100, 0), tod_pack(5, 999_999_900, 0)),
      200 * NS)
check("seconds wrap", twt.time_difference(tod_pack(0, 0, 1),
                                          tod_pack((1 << 48) - 1, 999_999_999, 65535)), 2)
check("time_add wraps", twt.time_add(tod_pack(0, 0, 1), -2),
      tod_pack((1 << 48) - 1, 999_999_999, 65535))

far = twt.exchange(tod_pack(0, 0, 0), tod_pack(40000, 0, 0), tod_pack(40000, 0, 0),
                   tod_pack(40000, 0, 0), 0, 0)
check("fwd saturates", far["fwd"], twt.D_MAX)
check("rtt saturates", far["rtt"], twt.D_MAX)
check("prod not formed", far["prod"], 0)
check("sat flag", far["sat"], True)

# PROD rounds half up: 1000 x 2^-10 = 0.977 and -0.977
base = tod_pack(1, 0, 0)
short = twt.exchange(base, tod_pack(1, 0, 500), tod_pack(1, 0, 500), tod_pack(1, 0, 1000), 1 << 30, 0)
check("rtt 1000", short["rtt"], 1000)
check("prod +", short["prod"], 1)
short = twt.exchange(base, tod_pack(1, 0, 500), tod_pack(1, 0, 500), tod_pack(1, 0, 1000), -(1 << 30), 0)
check("prod -", short["prod"], -1)
# 512 x 2^-10 = 0.5 rounds to 1; -0.5 rounds to 0
half = twt.exchange(base, tod_pack(1, 0, 256), tod_pack(1, 0, 256), tod_pack(1, 0, 512), 1 << 30, 0)
check("prod half", half["prod"], 1)
half = twt.exchange(base, tod_pack(1, 0, 256), tod_pack(1, 0, 256), tod_pack(1, 0, 512), -(1 << 30), 0)
check("prod minus half", half["prod"], 0)
# theta floors: DIFF - A = -3 gives -2, RTT + A = 5 gives 2
odd = twt.exchange(base, tod_pack(1, 0, 1), tod_pack(1, 0, 1), tod_pack(1, 0, 5), 0, 0)
check("odd rtt", odd["rtt"], 5)
check("odd diff", odd["diff"], -3)
check("theta floor", odd["theta"], -2)
check("d_ms floor", odd["d_ms"], 2)
# A saturates with A0 near the limit
edge = twt.exchange(base, tod_pack(1, 0, 1), tod_pack(1, 0, 1), tod_pack(1, 0, 5), 0, twt.D_MAX + 7)
check("a saturates", (edge["a"], edge["sat"]), (twt.D_MAX, True))

# SORT KEY RUNS ON ACROSS A SECOND
check("key across a second",
      (twt.sort_key(tod_pack(8, 0, 0)) - twt.sort_key(tod_pack(7, 999_999_999, 0))) % (1 << 32), NS)
check("bound passed", twt.bound_passed((1 << 32) | 5, 1, 4), True)
check("bound equal", twt.bound_passed((1 << 32) | 5, 1, 5), False)
check("bound next generation", twt.bound_passed((2 << 32), 1, 9), True)
check("bound older generation", twt.bound_passed((0 << 32) | 99, 1, 9), False)


# ONE PORT, THREE EXCHANGES
def now_at(cycle, time, generation=0, slewing=False, bound_time=None):
    bound = twt.sort_key(bound_time if bound_time is not None else time)
    return twt.Now(cycle, time, generation, slewing, 0, bound, 0)


model = twt.TwtModel(1)
port = model.ports[0]
check("enable", model.host_write(0x000, 0x0101), 0)
model.host_write(0x014, 100)            # TX_DELAY
model.tick()
check("tx delay in force", model.host_read(0x014), (100, 0))


def one_exchange(tag, mark_ns, rtt_ns):
    mark = tod_pack(20, mark_ns, 0)
    model.mark(now_at(0, mark), 0, tag, 3, False, mark)
    frame = model.frame_sent(0)
    check("master type", frame[0], 0x4D)
    check("master t1", twt.bytes_time(frame[4:16]), tod_pack(20, mark_ns, 100))
    t2 = tod_pack(20, mark_ns + 300, 0)
    t3 = tod_pack(20, mark_ns + 800, 0)
    t4 = tod_pack(20, mark_ns + rtt_ns + 500, 100)
    model.receive_mark(0, t4, 0)
    sof = tod_pack(20, mark_ns + rtt_ns + 400, 0)
    reply = twt.reply_frame(1, tag, t2, t3, 5, tag, 1, 5, 0)
    for index, byte in enumerate(reply):
        model.rx_byte(now_at(0, sof), 0, byte, index == 0, index == len(reply) - 1, False)
    check("not yet", model.decide(now_at(0, sof, bound_time=tod_pack(20, mark_ns + rtt_ns + 900, 0))), [])
    return model.decide(now_at(0, sof, 3, bound_time=tod_pack(20, mark_ns + rtt_ns + 901, 0)))


check("first", one_exchange(7, 1000, 600), [(0, "EXCHANGE")])
check("first not valid", port.result["flags"], 0)
check("link down", port.link_up, False)
# RTT = 600 ns - 100 fine + 100 fine, and within the gate of the next
check("second", one_exchange(8, 5000, 600), [(0, "EXCHANGE")])
check("link up", port.link_up, True)
check("second valid", port.result["flags"], twt.FLAG_VALID)
check("second rtt", port.result["rtt"], 600 * NS)
check("outlier", one_exchange(9, 9000, 700), [(0, "EXCHANGE")])
check("outlier counted", port.counters["OUTLIER"], 1)
check("result kept", port.result["tag"], 8)
check("accepted", port.counters["ACCEPTED"], 2)
check("irq", model.host_read(0x008), (twt.IRQ_LINK_UP, 0))
check("rx frames", port.counters["RX_FRAMES"], 3)
check("tx frames", port.counters["TX_FRAMES"], 3)
check("status", model.host_read(0x004), (1 | 9 << 16, 0))
check("result tag", model.host_read(0x040), (8 | 1 << 16, 0))
check("rtt lo", model.host_read(0x054), (600 * NS, 0))

# A STALE REPLY IS DECIDED AT ITS END, AND TWO MARKS IN THE WINDOW ARE BOTH UNPAIRED
stale = twt.reply_frame(1, 99, tod_pack(20, 0, 0), tod_pack(20, 0, 0), 0, 99, 0, 0, 0)
for index, byte in enumerate(stale):
    model.rx_byte(now_at(0, tod_pack(20, 9500, 0)), 0, byte, index == 0, index == len(stale) - 1, False)
check("stale at once", (port.counters["STALE"], port.replies), (1, []))
mark = tod_pack(20, 12000, 0)
model.mark(now_at(0, mark), 0, 10, 3, False, mark)
model.frame_sent(0)
model.receive_mark(0, tod_pack(20, 12900, 0), 0)
model.receive_mark(0, tod_pack(20, 13000, 0), 0)
reply = twt.reply_frame(1, 10, tod_pack(20, 12300, 0), tod_pack(20, 12800, 0), 5, 10, 1, 5, 0)
for index, byte in enumerate(reply):
    model.rx_byte(now_at(0, tod_pack(20, 12850, 0)), 0, byte, index == 0, index == len(reply) - 1, False)
check("multi", model.decide(now_at(0, mark, 3, bound_time=tod_pack(20, 13351, 0))), [(0, "MULTI_MARK")])
check("both unpaired", port.counters["MARK_UNPAIR"], 2)

# THE TIMEOUT CLEARS THE MEMORY OF THE LAST EXCHANGE
for _ in range(3):
    model.tick()
check("up before the timeout", port.link_up, True)
model.tick()
check("down at the fourth tick", (port.link_up, port.memory), (False, None))
check("link down raised", port.irq_status & twt.IRQ_LINK_DOWN, twt.IRQ_LINK_DOWN)

# CALIBRATION, K = 1: the sum phase, then a gated update, then 16 rejections
model.host_write(0x034, 1000)                 # CAL_GATE
model.host_write(0x000, 0x0103)
check("sum phase", (port.sum_phase, port.k), (True, 1))
port.sample(101)
port.sample(-4)
check("a0 after the sum", port.shadow["a0"], 48)        # floor(97 / 2)
check("cal done", port.irq_status & twt.IRQ_CAL_DONE, twt.IRQ_CAL_DONE)
port.sample(51)
check("update", port.shadow["a0"], 49)                  # 48 + floor(3 / 2)
port.sample(44)
check("update down", port.shadow["a0"], 46)             # 49 + floor(-5 / 2)
for _ in range(15):
    port.sample(10_000)
check("no restart yet", port.sum_phase, False)
port.sample(10_000)
check("restart", (port.sum_phase, port.calibrated, port.shadow["a0"]), (True, True, 46))
check("rejects", port.counters["CAL_REJECT"], 16)
port.sample(1 << 47)
check("range reject", port.counters["CAL_REJECT"], 17)
check("samples", port.counters["SAMPLES"], 21)

# SAMPLE FROM THREE PARTS: X - 2 (g_s - g_m - bias)
model = twt.TwtModel(1)
port = model.ports[0]
model.host_write(0x01C, 10)                   # GNSS_BIAS
model.host_write(0x000, 0x0003)
model.tick()
port.part(70, "gs", (500, 2, True))
port.part(70, "x", (1000, 4, 2))
check("no sample before the third part", port.counters["SAMPLES"], 0)
port.part(70, "gm", (300, 4, True))
check("one sample", model.samples, [(0, 1000 - 2 * (500 - 300 - 10))])
check("k = 0 loads at once", port.shadow["a0"], 620)
port.part(71, "gs", (500, 2, True))
port.part(71, "x", (1000, 3, 2))
port.part(71, "gm", (300, 4, True))
check("generation mismatch forms none", port.counters["SAMPLES"], 1)
port.part(72 + 16, "gs", (0, 0, True))
port.part(72, "x", (0, 0, 0))
port.part(72, "gm", (0, 0, True))
check("other tag cleared the slot", port.counters["SAMPLES"], 1)

# REGISTER WINDOW
model = twt.TwtModel(2)
check("unknown offset", model.host_read(0x03C), (0, 1))
check("port above N_FIB", model.host_read(0x200), (0, 1))
check("link timeout 0 reads 1", (model.host_write(0x138, 0), model.host_read(0x138)), (0, (1, 0)))
check("K above 16", (model.host_write(0x000, 0x1F00), model.host_read(0x000)), (0, (0x1000, 0)))
model.host_write(0x020, 0x89ABCDEF)
model.host_write(0x024, 0x01234567)
check("A0 held", model.host_read(0x024), (0, 0))
model.tick()
check("A0 at the tick", (model.host_read(0x020), model.host_read(0x024)),
      ((0x89ABCDEF, 0), (0x01234567, 0)))
print("model examples passed")
