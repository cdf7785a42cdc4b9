import random

from cocotb.triggers import FallingEdge, ReadOnly

from testbench import reset, start_clock
from window_ports import WindowPorts

MASK64 = (1 << 64) - 1
WEIGHT_ONE = 1 << 30

# load/store words
LS_PHASE = 0x200
LS_DAC_LAST = 0x201
LS_GAINS = 0x202
LS_CAP = 0x203
LS_KSIGMA2 = 0x204
LS_DROP_EPOCHS = 0x205
LS_MIN_PAIRS = 0x206
LS_CHECK = 0x208
LS_STATUS = 0x209
LS_SCRATCH0 = 0x20A
LS_SCRATCH1 = 0x20B
W_WEIGHT, W_FREQ, W_FREQ_GNSS, W_REF_LAST, W_GNSS_LAST, W_VARIANCE, W_DROP, W_FLAGS, \
    W_DEFAULT, W_DROP_EVENT = range(10)
MEMBER_WIDTHS = [31, 64, 64, 64, 64, 64, 16, 4]

# host registers
R_CAP = 0x000
R_KSIGMA2 = 0x004
R_GAINS = 0x008
R_DROP_EPOCHS = 0x00C
R_MIN_PAIRS = 0x010
R_STATUS = 0x018
R_WEIGHT_ERRORS = 0x01C
R_CHECK_SUM = 0x020
R_PHASE_LO = 0x024
R_PHASE_HI = 0x028
R_DEFAULT = 0x040
R_DROPS = 0x060
R_MEMBER = 0x100

CONFIG = {  # host offset: (load/store word, reset value, write mask)
    R_CAP: (LS_CAP, 1 << 30, 0xFFFFFFFF),
    R_KSIGMA2: (LS_KSIGMA2, 6400, 0xFFFFFFFF),
    R_GAINS: (LS_GAINS, 0x0206, 0x1F1F),
    R_DROP_EPOCHS: (LS_DROP_EPOCHS, 64, 0xFFFF),
    R_MIN_PAIRS: (LS_MIN_PAIRS, 32, 0xFFFFFFFF),
}
DEFAULT_AVAR_RESET = 0x2B8CBCCC


def member_word(member, word):
    return 0x210 + 16 * member + word


class EnsStateModel:
    """The load/store and register state of skd_ens as its notes define it."""

    def __init__(self, members):
        self.members = members
        self.reset()

    def reset(self):
        self.globals = {LS_PHASE: 0, LS_DAC_LAST: 0, LS_STATUS: 0, LS_SCRATCH0: 0,
                        LS_SCRATCH1: 0}
        self.state = [[0] * 8 for _ in range(self.members)]
        self.state[0][W_WEIGHT] = WEIGHT_ONE
        self.config_host = {offset: spec[1] for offset, spec in CONFIG.items()}
        self.config = dict(self.config_host)
        self.default_host = [DEFAULT_AVAR_RESET] * self.members
        self.default = list(self.default_host)
        self.drop_counts = [0] * self.members
        self.weight_errors = 0
        self.weight_error = 0
        self.check_sum = WEIGHT_ONE
        self.drop_events = 0

    def tick(self):
        self.config = dict(self.config_host)
        self.default = list(self.default_host)

    def inactive(self, j):
        return self.state[j][W_DROP] != 0 or self.state[j][W_FLAGS] >> 2 & 1

    def check(self):
        total = sum(self.state[j][W_WEIGHT] for j in range(self.members))
        stray = any(self.inactive(j) and self.state[j][W_WEIGHT] for j in range(self.members))
        expected = 0 if all(self.inactive(j) for j in range(self.members)) else WEIGHT_ONE
        self.check_sum = total
        error = stray or total != expected
        if error:
            self.weight_error = 1
            self.weight_errors = min(self.weight_errors + 1, 0xFFFFFFFF)
        return error

    def read(self, addr):
        if addr in self.globals:
            return self.globals[addr]
        for offset, (word, _, _) in CONFIG.items():
            if addr == word:
                return self.config[offset]
        if addr == LS_CHECK:
            return self.check_sum
        if 0x210 <= addr < 0x210 + 16 * self.members:
            j, word = (addr - 0x210) >> 4, addr & 15
            if word < 8:
                return self.state[j][word]
            if word == W_DEFAULT:
                return self.default[j]
        return 0

    def write(self, addr, data):
        """Returns True when the write starts a weight check."""
        if addr in self.globals:
            self.globals[addr] = data
        elif 0x210 <= addr < 0x210 + 16 * self.members:
            j, word = (addr - 0x210) >> 4, addr & 15
            if word < 8:
                self.state[j][word] = data & ((1 << MEMBER_WIDTHS[word]) - 1)
            elif word == W_DROP_EVENT:
                self.drop_counts[j] = min(self.drop_counts[j] + 1, 0xFFFFFFFF)
                self.drop_events += 1
        return addr == LS_CHECK

    def host_read(self, offset):
        if offset % 4:
            return 0, 1
        if offset in CONFIG:
            return self.config_host[offset], 0
        if offset == R_STATUS:
            dropped = sum(1 << j for j in range(self.members) if self.state[j][W_DROP])
            unavailable = sum(1 << j for j in range(self.members)
                              if self.state[j][W_FLAGS] >> 2 & 1)
            program = self.globals[LS_STATUS] & 0xFF
            return dropped | unavailable << 8 | self.weight_error << 16 | program << 24, 0
        if offset == R_WEIGHT_ERRORS:
            return self.weight_errors, 0
        if offset == R_CHECK_SUM:
            return self.check_sum, 0
        if offset == R_PHASE_LO:
            return self.globals[LS_PHASE] & 0xFFFFFFFF, 0
        if offset == R_PHASE_HI:
            return self.globals[LS_PHASE] >> 32, 0
        if R_DEFAULT <= offset < R_DEFAULT + 4 * self.members:
            return self.default_host[(offset - R_DEFAULT) >> 2], 0
        if R_DROPS <= offset < R_DROPS + 4 * self.members:
            return self.drop_counts[(offset - R_DROPS) >> 2], 0
        if R_MEMBER <= offset < R_MEMBER + 32 * self.members:
            j, index = (offset - R_MEMBER) >> 5, (offset >> 2) & 7
            state = self.state[j]
            values = [state[W_WEIGHT], state[W_FREQ] & 0xFFFFFFFF, state[W_FREQ] >> 32,
                      state[W_DROP], state[W_VARIANCE] & 0xFFFFFFFF, state[W_VARIANCE] >> 32,
                      state[W_FLAGS]]
            if index < 7:
                return values[index], 0
        return 0, 1

    def host_write(self, offset, data):
        if offset % 4:
            return 1
        if offset in CONFIG:
            self.config_host[offset] = data & CONFIG[offset][2]
            return 0
        if offset == R_WEIGHT_ERRORS:
            self.weight_errors = 0
            self.weight_error = 0
            return 0
        if R_DEFAULT <= offset < R_DEFAULT + 4 * self.members:
            self.default_host[(offset - R_DEFAULT) >> 2] = data
            return 0
        if R_DROPS <= offset < R_DROPS + 4 * self.members:
            self.drop_counts[(offset - R_DROPS) >> 2] = 0
            return 0
        return 1


class EnsBench(WindowPorts):
    """Drives skd_ens through its load/store port and host window."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.members = int(dut.N_MEMBERS.value)
        self.rng = random.Random(seed)
        self.model = EnsStateModel(self.members)
        self.drop_pulses = 0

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
        dut.s_reg_req.value = 0
        dut.s_reg_write.value = 0
        dut.s_reg_addr.value = 0
        dut.s_reg_wdata.value = 0
        dut.s_ls_rd.value = 0
        dut.s_ls_wr.value = 0
        dut.s_ls_addr.value = 0
        dut.s_ls_wdata.value = 0

    async def tick(self):
        dut = self.dut
        dut.epoch_tick.value = 1
        await FallingEdge(dut.clk)
        dut.epoch_tick.value = 0
        self.model.tick()

    async def ls_write(self, addr, data):
        dut = self.dut
        dut.s_ls_wr.value = 1
        dut.s_ls_addr.value = addr
        dut.s_ls_wdata.value = data & MASK64
        events = self.model.drop_events
        checking = self.model.write(addr, data & MASK64)
        await FallingEdge(dut.clk)
        dut.s_ls_wr.value = 0
        await ReadOnly()
        pulse = int(dut.member_drop.value)
        assert pulse == (self.model.drop_events - events), "member_drop pulse"
        await FallingEdge(dut.clk)
        if checking:
            error = self.model.check()
            for _ in range(self.members + 3):
                await FallingEdge(dut.clk)
            return error
        return None
