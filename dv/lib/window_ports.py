from cocotb.triggers import FallingEdge, ReadOnly


class WindowPorts:
    """Load/store and host-window accesses of a unit, checked against its model.

    The bench provides ``dut`` and ``model``; the model answers ``read``,
    ``host_read`` and ``host_write``. Every access starts and ends on a
    falling edge."""

    async def ls_read(self, addr, check=True):
        dut = self.dut
        dut.s_ls_rd.value = 1
        dut.s_ls_addr.value = addr
        expected = self.model.read(addr)
        await FallingEdge(dut.clk)
        dut.s_ls_rd.value = 0
        assert int(dut.s_ls_rdata.value) == 0, "read data one cycle early"
        await FallingEdge(dut.clk)
        value = int(dut.s_ls_rdata.value)
        if check:
            assert value == expected, f"ls {addr:#05x}: {value:#x}, expected {expected:#x}"
        await FallingEdge(dut.clk)
        assert int(dut.s_ls_rdata.value) == 0, "read data held past its cycle"
        return value

    async def reg(self, offset, data=None):
        dut = self.dut
        write = data is not None
        dut.s_reg_req.value = 1
        dut.s_reg_write.value = int(write)
        dut.s_reg_addr.value = offset
        dut.s_reg_wdata.value = data or 0
        if write:
            expected = (0, self.model.host_write(offset, data))
        else:
            expected = self.model.host_read(offset)
        await FallingEdge(dut.clk)
        dut.s_reg_req.value = 0
        for _ in range(16):
            await ReadOnly()
            if int(dut.s_reg_ack.value):
                got = (int(dut.s_reg_rdata.value), int(dut.s_reg_err.value))
                await FallingEdge(dut.clk)
                assert got == expected, f"reg {offset:#05x}: {got}, expected {expected}"
                return got
            await FallingEdge(dut.clk)
        raise AssertionError(f"no acknowledge for register {offset:#05x}")
