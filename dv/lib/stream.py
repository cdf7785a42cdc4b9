import random

import cocotb
from cocotb.triggers import RisingEdge

from timebase import Record


class StreamMonitor:
    """Takes records from m_axis with random backpressure. `ready` gives the
    probability of tready in a cycle, or a function of the cycle number that
    returns it."""

    def __init__(self, dut, cycles, ready=1.0, rng=None):
        self.dut = dut
        self.cycles = cycles
        self.ready = ready
        self.rng = rng or random.Random(2)
        self.records = []
        self.cycles_of = []
        self.errors = []
        self.task = None
        dut.m_axis_tready.value = 0

    def start(self):
        self.task = cocotb.start_soon(self._run())
        return self

    def stop(self):
        self.running = False
        self.dut.m_axis_tready.value = 0

    def _probability(self, cycle):
        return self.ready(cycle) if callable(self.ready) else self.ready

    async def _run(self):
        dut = self.dut
        self.running = True
        while True:
            if not int(dut.m_axis_tvalid.value):
                dut.m_axis_tready.value = int(self.rng.random() < self._probability(self.cycles.now()))
                await RisingEdge(dut.m_axis_tvalid)
            if not self.running:
                return
            cycle = await self.cycles.next_fall()
            if not self.running:
                return
            dut.m_axis_tready.value = int(self.rng.random() < self._probability(cycle))
            await self.cycles.before_rise()
            if int(dut.m_axis_tvalid.value):
                if int(dut.m_axis_tlast.value) != 1:
                    self.errors.append(f"tlast low at cycle {cycle}")
                if int(dut.m_axis_tready.value):
                    self.records.append(Record(int(dut.m_axis_tdata.value)))
                    self.cycles_of.append(cycle)
