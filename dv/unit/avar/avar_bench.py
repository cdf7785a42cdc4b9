import random

from cocotb.triggers import FallingEdge

from testbench import reset, start_clock
from window_ports import WindowPorts

MASK64 = (1 << 64) - 1
FLOOR_RESET = 0x0D800000

# load/store words
LS_DUE = 0x300
LS_STATE = 0x301
LS_VALID = 0x302
LS_FLOOR = 0x303
LS_INTERVAL = 0x304
LS_SCRATCH = 0x305
LS_TAU0 = 0x308
W_PAIRS = 6
W_COMMIT = 7
W_LAG1 = 8
W_LAG2 = 11
W_NEW = 16
W_RESULT = 24

# host registers
R_CONTROL = 0x000
R_STATUS = 0x004
R_FLOOR = 0x008
R_BUILD = 0x00C
R_INVALID = 0x010
R_MISSED = 0x014
R_DUE = 0x018
R_RESULTS = 0x100


def level_word(level, word):
    return 0x400 + 32 * level + word


def lag_of(level):
    return min(1 << level, 8)


def due_of(levels, epoch):
    mask = 0
    for k in range(levels):
        if k <= 3 or epoch % (1 << (k - 3)) == 0:
            mask |= 1 << k
    return mask


class AvarStateModel:
    """The load/store and register state of skd_avar as its notes define it."""

    def __init__(self, levels):
        self.levels = levels
        self.interval_us = 10
        self.reset()

    def reset(self):
        n = self.levels
        self.pending = True
        self.epoch = 0
        self.due = 0
        self.committed = 0
        self.rotate = 1
        self.restarted = 0
        self.pointer = [0] * n
        self.valid = [[0] * 16 for _ in range(n)]
        self.ring = [[[None] * 16 for _ in range(3)] for _ in range(n)]
        self.sums = [[None] * 8 for _ in range(n)]
        self.results = [[None] * 4 for _ in range(n)]
        self.valid_bits = 0
        self.scratch = [0, 0, 0]
        self.floor = FLOOR_RESET
        self.floor_host = FLOOR_RESET
        self.restart_pending = 0
        self.invalid_count = 0
        self.missed_count = 0

    def restart_levels(self):
        n = self.levels
        self.pointer = [0] * n
        self.valid = [[0] * 16 for _ in range(n)]
        self.sums = [[None] * 8 for _ in range(n)]
        self.results = [[None] * 4 for _ in range(n)]

    def tick(self, interval_changed):
        restart = interval_changed or self.restart_pending or self.pending
        if self.valid_bits != 7:
            self.invalid_count = min(self.invalid_count + 1, 0xFFFFFFFF)
        left_open = [k for k in range(self.levels) if self.open(k)]
        if left_open:
            self.missed_count = min(self.missed_count + 1, 0xFFFFFFFF)
        if restart:
            self.restart_levels()
            self.epoch = 0
        else:
            for k in left_open:
                self.valid[k][self.pointer[k]] = 0
                self.pointer[k] = (self.pointer[k] + 1) % 16
            self.epoch = (self.epoch + 1) % (1 << max(1, self.levels - 4))
        self.restarted = int(restart)
        self.pending = False
        self.restart_pending = 0
        self.due = due_of(self.levels, self.epoch)
        self.committed = 0
        self.rotate = 1 if self.rotate == self.levels - 1 else self.rotate + 1
        self.valid_bits = 0
        self.floor = self.floor_host

    def last_due(self):
        return self.due.bit_length() - 1 if self.due else 0

    def open(self, k):
        return bool(self.due >> k & 1) and not self.committed >> k & 1

    def pair_ok(self, k):
        m = lag_of(k)
        p = self.pointer[k]
        return (self.open(k) and self.valid_bits == 7 and self.valid[k][(p - m) % 16]
                and self.valid[k][(p - 2 * m) % 16])

    def lag(self, k, which, series):
        m = lag_of(k) * which
        slot = (self.pointer[k] - m) % 16
        if not self.valid[k][slot]:
            return 0
        value = self.ring[k][series][slot]
        assert value is not None, "model holds no sample for a valid slot"
        return value

    # program accesses
    def read(self, addr):
        if addr == LS_DUE:
            return self.due
        if addr == LS_STATE:
            return self.rotate | self.last_due() << 8 | self.restarted << 16
        if addr == LS_VALID:
            return self.valid_bits
        if addr == LS_FLOOR:
            return self.floor
        if addr == LS_INTERVAL:
            return self.interval_us
        if LS_SCRATCH <= addr < LS_SCRATCH + 3:
            return self.scratch[addr - LS_SCRATCH]
        if LS_TAU0 <= addr < LS_TAU0 + 4:
            return self.results[0][addr - LS_TAU0] or 0
        if 0x400 <= addr < 0x400 + 32 * self.levels:
            k, word = (addr - 0x400) >> 5, addr & 31
            if word <= W_PAIRS:
                return self.sums[k][word] or 0
            if word == W_COMMIT:
                return int(self.pair_ok(k))
            if W_LAG1 <= word < W_LAG1 + 3:
                return self.lag(k, 1, word - W_LAG1)
            if W_LAG2 <= word < W_LAG2 + 3:
                return self.lag(k, 2, word - W_LAG2)
        return 0

    def write(self, addr, data):
        if addr == LS_VALID:
            self.valid_bits = data & 7
        elif LS_SCRATCH <= addr < LS_SCRATCH + 3:
            self.scratch[addr - LS_SCRATCH] = data
        elif 0x400 <= addr < 0x400 + 32 * self.levels:
            k, word = (addr - 0x400) >> 5, addr & 31
            if word <= W_PAIRS:
                if self.pair_ok(k):
                    self.sums[k][word] = data
            elif word == W_COMMIT:
                if self.open(k):
                    self.valid[k][self.pointer[k]] = int(self.valid_bits == 7)
                    self.pointer[k] = (self.pointer[k] + 1) % 16
                    self.committed |= 1 << k
            elif W_NEW <= word < W_NEW + 3:
                if self.open(k):
                    self.ring[k][word - W_NEW][self.pointer[k]] = data
            elif W_RESULT <= word < W_RESULT + 4:
                self.results[k][word - W_RESULT] = data

    # host accesses: (data, error)
    def host_read(self, offset):
        if offset == R_CONTROL:
            return self.restart_pending, 0
        if offset == R_STATUS:
            return (self.rotate | self.last_due() << 8 | self.restart_pending << 16
                    | self.restarted << 17), 0
        if offset == R_FLOOR:
            return self.floor_host, 0
        if offset == R_BUILD:
            return self.levels, 0
        if offset == R_INVALID:
            return self.invalid_count, 0
        if offset == R_MISSED:
            return self.missed_count, 0
        if offset == R_DUE:
            return self.due, 0
        if R_RESULTS <= offset < R_RESULTS + 32 * self.levels and offset % 4 == 0:
            k, j = (offset - R_RESULTS) >> 5, (offset >> 2) & 7
            word = self.results[k][j >> 1] or 0
            return (word >> (32 * (j & 1))) & 0xFFFFFFFF, 0
        return 0, 1

    def host_write(self, offset, data):
        if offset == R_CONTROL:
            if data & 1:
                self.restart_pending = 1
            return 0
        if offset == R_FLOOR:
            self.floor_host = data
            return 0
        if offset == R_INVALID:
            self.invalid_count = 0
            return 0
        if offset == R_MISSED:
            self.missed_count = 0
            return 0
        return 1


class AvarBench(WindowPorts):
    """Drives skd_avar through its load/store port and host window."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.levels = int(dut.N_TAU.value)
        self.rng = random.Random(seed)
        self.model = AvarStateModel(self.levels)
        self.interval = self.model.interval_us

    async def start(self):
        dut = self.dut
        start_clock(dut.clk)
        self.idle_inputs()
        await reset(dut.clk, dut.rst)
        self.model.reset()
        await FallingEdge(dut.clk)

    def idle_inputs(self):
        dut = self.dut
        dut.epoch_tick.value = 0
        dut.interval_changed.value = 0
        dut.interval_us.value = self.interval
        dut.s_reg_req.value = 0
        dut.s_reg_write.value = 0
        dut.s_reg_addr.value = 0
        dut.s_reg_wdata.value = 0
        dut.s_ls_rd.value = 0
        dut.s_ls_wr.value = 0
        dut.s_ls_addr.value = 0
        dut.s_ls_wdata.value = 0

    # Every access starts and ends on a falling edge.
    async def tick(self, interval_changed=False):
        dut = self.dut
        dut.epoch_tick.value = 1
        dut.interval_changed.value = int(interval_changed)
        await FallingEdge(dut.clk)
        dut.epoch_tick.value = 0
        dut.interval_changed.value = 0
        self.model.tick(interval_changed)

    async def ls_write(self, addr, data):
        dut = self.dut
        dut.s_ls_wr.value = 1
        dut.s_ls_addr.value = addr
        dut.s_ls_wdata.value = data & MASK64
        await FallingEdge(dut.clk)
        dut.s_ls_wr.value = 0
        self.model.write(addr, data & MASK64)
