import random

from cocotb.triggers import Lock

RESP_OKAY = 0
RESP_SLVERR = 2


class TransferAborted(Exception):
    pass


class AxiLiteMaster:
    """AXI4-Lite master with random delays on every channel. Inputs change at
    the falling edge, and a handshake is read just ahead of the rising edge
    that takes it."""

    def __init__(self, dut, cycles, rng=None, max_delay=3):
        self.dut = dut
        self.cycles = cycles
        self.rng = rng or random.Random(1)
        self.max_delay = max_delay
        self.write_lock = Lock()
        self.read_lock = Lock()
        self.aborted = False
        self.idle()

    def abort(self):
        # Drops every transfer in flight, for a reset in mid-traffic. A
        # transfer that sees the flag idles the port again, because its task
        # may have raised a valid since.
        self.aborted = True
        self.idle()

    def idle(self):
        for name in ("awvalid", "wvalid", "arvalid", "bready", "rready"):
            getattr(self.dut, f"s_axil_{name}").value = 0
        for name in ("awprot", "arprot", "awaddr", "araddr", "wdata", "wstrb"):
            getattr(self.dut, f"s_axil_{name}").value = 0

    def _delay(self):
        return self.rng.randint(0, self.max_delay) if self.max_delay else 0

    def _high(self, name):
        return int(getattr(self.dut, f"s_axil_{name}").value) == 1

    async def write(self, address, data, strobe=0xF, limit=2000, first_cycle=None):
        # Callers in several tasks share the port, one write at a time.
        async with self.write_lock:
            return await self._write(address, data, strobe, limit, first_cycle)

    async def read(self, address, limit=2000, first_cycle=None):
        async with self.read_lock:
            return await self._read(address, limit, first_cycle)

    async def _write(self, address, data, strobe, limit, first_cycle):
        dut = self.dut
        waits = {"aw": self._delay(), "w": self._delay(), "b": self._delay()}
        done = {"aw": False, "w": False}
        if first_cycle is None:
            await self.cycles.next_fall()
        else:
            await self.cycles.fall(first_cycle)
            waits = {"aw": 0, "w": 0, "b": 0}
        self.handshakes = {}
        for _ in range(limit):
            if not done["aw"] and waits["aw"] == 0:
                dut.s_axil_awaddr.value = address
                dut.s_axil_awprot.value = self.rng.randint(0, 7)
                dut.s_axil_awvalid.value = 1
            if not done["w"] and waits["w"] == 0:
                dut.s_axil_wdata.value = data
                dut.s_axil_wstrb.value = strobe
                dut.s_axil_wvalid.value = 1
            dut.s_axil_bready.value = int(waits["b"] == 0)
            cycle = await self.cycles.before_rise()
            if self.aborted:
                self.idle()
                raise TransferAborted(f"write to {address:#06x}")
            for channel in ("aw", "w"):
                if not done[channel] and self._high(f"{channel}valid") and self._high(f"{channel}ready"):
                    done[channel] = True
                    self.handshakes[channel] = cycle
            if self._high("bready") and self._high("bvalid"):
                response = int(dut.s_axil_bresp.value)
                self.handshakes["b"] = cycle
                await self.cycles.next_fall()
                dut.s_axil_bready.value = 0
                return response
            await self.cycles.next_fall()
            for channel in ("aw", "w"):
                if done[channel]:
                    getattr(dut, f"s_axil_{channel}valid").value = 0
                waits[channel] = max(0, waits[channel] - 1)
            waits["b"] = max(0, waits["b"] - 1)
        raise AssertionError(f"write to {address:#06x} not answered in {limit} cycles")

    async def _read(self, address, limit, first_cycle):
        dut = self.dut
        waits = {"ar": self._delay(), "r": self._delay()}
        done = False
        if first_cycle is None:
            await self.cycles.next_fall()
        else:
            await self.cycles.fall(first_cycle)
            waits = {"ar": 0, "r": 0}
        self.handshakes = {}
        for _ in range(limit):
            if not done and waits["ar"] == 0:
                dut.s_axil_araddr.value = address
                dut.s_axil_arprot.value = self.rng.randint(0, 7)
                dut.s_axil_arvalid.value = 1
            dut.s_axil_rready.value = int(waits["r"] == 0)
            cycle = await self.cycles.before_rise()
            if self.aborted:
                self.idle()
                raise TransferAborted(f"read of {address:#06x}")
            if not done and self._high("arvalid") and self._high("arready"):
                done = True
                self.handshakes["ar"] = cycle
            if self._high("rready") and self._high("rvalid"):
                result = int(dut.s_axil_rdata.value), int(dut.s_axil_rresp.value)
                self.handshakes["r"] = cycle
                await self.cycles.next_fall()
                dut.s_axil_rready.value = 0
                if done:
                    dut.s_axil_arvalid.value = 0
                return result
            await self.cycles.next_fall()
            if done:
                dut.s_axil_arvalid.value = 0
            waits["ar"] = max(0, waits["ar"] - 1)
            waits["r"] = max(0, waits["r"] - 1)
        raise AssertionError(f"read of {address:#06x} not answered in {limit} cycles")

    async def read_ok(self, address):
        data, response = await self.read(address)
        assert response == RESP_OKAY, f"read of {address:#06x} answered {response}"
        return data

    async def write_ok(self, address, data):
        response = await self.write(address, data)
        assert response == RESP_OKAY, f"write of {data:#x} to {address:#06x} answered {response}"

    async def read64(self, address):
        async with self.read_lock:
            low, first = await self._read(address, 2000, None)
            high, second = await self._read(address + 4, 2000, None)
        assert first == second == RESP_OKAY, f"read of {address:#06x} answered {first}, {second}"
        return (high << 32) | low
