import cocotb

from axil import RESP_OKAY, RESP_SLVERR
from top_bench import ALU, CSR, DNL, GREF, LBK, PM, SRV, TWT, TopBench

ID = 0x534B4430
VERSION = 1 << 16 | 1  # register map 1.1
PORT_STRIDE = 0x100


def reset_values(bench):
    all_channels = (1 << bench.n_ch) - 1
    return {
        CSR + 0x000: ID,
        CSR + 0x004: VERSION,
        CSR + 0x008: bench.n_in | (bench.n_out << 8) | (bench.n_tau << 16) | (bench.n_fib << 24),
        CSR + 0x00C: 0,
        CSR + 0x014: 0,
        CSR + 0x020: 1,
        CSR + 0x024: 0,
        CSR + 0x028: 0,
        CSR + 0x02C: 0,
        DNL + 0x000: 0x00010010,
        DNL + 0x00C: 0,
        DNL + 0x010: 0,
        DNL + 0x014: 0,
        DNL + 0x018: 0,
        DNL + 0x01C: all_channels,
        DNL + 0x020: 0,
        DNL + 0x0C0: 0,
        LBK + 0x000: 0,
        LBK + 0x004: 0x502,
        LBK + 0x008: 136533,
        LBK + 0x00C: 64,
        LBK + 0x010: 0,
        LBK + 0x020: 0,
        GREF + 0x000: 0,
        GREF + 0x004: 0x1,
        GREF + 0x00C: 1096,
        GREF + 0x010: 6553600,
        GREF + 0x014: 1310720,
        GREF + 0x018: 65536,
        GREF + 0x01C: 1000,
        GREF + 0x020: 200,
        GREF + 0x024: 0x0404,
        PM + 0x000: 0,
        PM + 0x004: 0,
        ALU + 0x004: 0,
        ALU + 0x008: 0,
        SRV + 0x000: 0,
        SRV + 0x004: 0x606,
        SRV + 0x008: 1844674,
        SRV + 0x00C: 0,
        SRV + 0x010: 0xFFFFF,
        SRV + 0x014: 0x80000,
        SRV + 0x018: 0,
        SRV + 0x01C: 0x10,
        SRV + 0x020: 65536,
        SRV + 0x024: 4,
        SRV + 0x034: 0x80000,
        **{TWT + PORT_STRIDE * port + offset: value for port in (0, bench.n_fib - 1)
           for offset, value in ((0x000, 0), (0x004, 0), (0x008, 0), (0x00C, 0), (0x010, 0),
                                 (0x028, 2000), (0x02C, 500), (0x030, 65536),
                                 (0x034, 6553600), (0x038, 4), (0x040, 0), (0x0C0, 0))},
    }


def idle_outputs(dut):
    # Every port that must be quiet in reset and in the first cycle after it.
    return {
        "s_axil_awready": int(dut.s_axil_awready.value),
        "s_axil_wready": int(dut.s_axil_wready.value),
        "s_axil_arready": int(dut.s_axil_arready.value),
        "s_axil_bvalid": int(dut.s_axil_bvalid.value),
        "s_axil_rvalid": int(dut.s_axil_rvalid.value),
        "m_axis_tvalid": int(dut.m_axis_tvalid.value),
        "pps_pulse": int(dut.pps_pulse.value),
        "lbk_pulse": int(dut.lbk_pulse.value),
        "fe_cal_sel": int(dut.fe_cal_sel.value),
        "lbk_sel": int(dut.lbk_sel.value),
        "fib_mark_pulse": int(dut.fib_mark_pulse.value),
        "m_fib_tx_valid": int(dut.m_fib_tx_valid.value),
        "dac_sclk": int(dut.dac_sclk.value),
        "dac_cs_n": int(dut.dac_cs_n.value) ^ 1,
    }


@cocotb.test()
async def test_reset_outputs_and_first_cycle_read(dut):
    bench = TopBench(dut, watchdog=20_000)
    cycles = bench.cycles
    dut.rst.value = 1
    dut.s_axil_arvalid.value = 1
    dut.s_axil_awvalid.value = 1
    dut.s_axil_wvalid.value = 1
    dut.s_axil_araddr.value = CSR + 0x000
    dut.s_axil_awaddr.value = CSR + 0x00C
    dut.s_axil_wdata.value = 0xA5A55A5A
    dut.s_axil_wstrb.value = 0xF
    dut.m_axis_tready.value = 1

    # Requests held during reset are never taken.
    for _ in range(6):
        await cocotb.triggers.FallingEdge(dut.clk)
    for _ in range(3):
        await cocotb.triggers.FallingEdge(dut.clk)
        busy = {name: value for name, value in idle_outputs(dut).items() if value}
        assert not busy, f"outputs active in reset: {busy}"
    bench.host.idle()

    # Read issued in the cycle that reset falls, held until it is taken.
    # It may not be taken at e_1, where reset was sampled high last.
    await bench.reset(cycles=2)
    busy = {name: value for name, value in idle_outputs(dut).items() if value}
    assert not busy, f"outputs active in cycle 0: {busy}"
    data, response = await bench.host.read(CSR + 0x000, first_cycle=0)
    taken = bench.host.handshakes["ar"]
    assert taken >= 1, f"read address taken at edge e_{taken + 1}"
    assert (data, response) == (ID, RESP_OKAY), f"id read {data:#x} response {response}"

    # Write issued in cycle 1.
    await bench.reset(cycles=3)
    response = await bench.host.write(CSR + 0x00C, 0x12345678, first_cycle=1)
    assert response == RESP_OKAY
    assert await bench.read(CSR + 0x00C) == 0x12345678


@cocotb.test()
async def test_first_cycle_blackout(dut):
    # The reset rule in edges: nothing is taken at e_1, the ports work from
    # the cycle that e_1 starts, so a request held across the release of
    # reset is taken exactly at e_2.
    bench = TopBench(dut, watchdog=20_000)
    await bench.reset()
    await bench.cycles.fall(1)
    busy = {name: value for name, value in idle_outputs(dut).items()
            if value and name not in ("s_axil_awready", "s_axil_wready", "s_axil_arready")}
    assert not busy, f"outputs active in cycle 1: {busy}"
    await bench.reset(cycles=2)
    await bench.host.read(CSR + 0x000, first_cycle=0)
    taken = bench.host.handshakes["ar"]
    assert taken == 1, f"read address taken at edge e_{taken + 1}, expected e_2"


@cocotb.test()
async def test_identity_and_reset_values(dut):
    bench = TopBench(dut, watchdog=20_000)
    await bench.reset()
    mismatches = []
    for address, expected in reset_values(bench).items():
        data = await bench.read(address)
        if data != expected:
            mismatches.append(f"{address:#06x}: read {data:#x}, reset value {expected:#x}")
    assert not mismatches, "\n".join(mismatches)


@cocotb.test()
async def test_unmapped_addresses_slverr(dut):
    bench = TopBench(dut, watchdog=40_000)
    await bench.reset()
    host = bench.host
    failures = []

    # Windows 12 to 63 answer SLVERR with zero data.
    for window in list(range(12, 64, 7)) + [63]:
        for offset in (0x000, 0x3FC):
            data, response = await host.read(window * 0x400 + offset)
            if (data, response) != (0, RESP_SLVERR):
                failures.append(f"read {window * 0x400 + offset:#06x}: {data:#x} resp {response}")
            response = await host.write(window * 0x400 + offset, 0xFFFFFFFF)
            if response != RESP_SLVERR:
                failures.append(f"write {window * 0x400 + offset:#06x}: resp {response}")

    # Offsets that no register table lists.
    for address in (CSR + 0x01C, CSR + 0x030, CSR + 0x3FC, DNL + 0x034, DNL + 0x3FC,
                    LBK + 0x018, GREF + 0x060, PM + 0x030, ALU + 0x01C, SRV + 0x04C,
                    TWT + 0x03C, TWT + PORT_STRIDE * bench.n_fib,
                    TWT + PORT_STRIDE * (bench.n_fib - 1) + 0x0CC):
        data, response = await host.read(address)
        if response != RESP_SLVERR:
            failures.append(f"read {address:#06x}: {data:#x} resp {response}")

    # A write with a strobe clear is refused and changes nothing.
    await bench.write(CSR + 0x00C, 0x0BADF00D)
    for strobe in (0x0, 0x1, 0x7, 0xE):
        response = await host.write(CSR + 0x00C, 0xFFFFFFFF, strobe=strobe)
        if response != RESP_SLVERR:
            failures.append(f"write with wstrb {strobe:#x}: resp {response}")
    scratch = await bench.read(CSR + 0x00C)
    if scratch != 0x0BADF00D:
        failures.append(f"scratch {scratch:#x} after refused writes")

    # Address bits 1:0 are ignored.
    data, response = await host.read(CSR + 0x00F)
    if (data, response) != (0x0BADF00D, RESP_OKAY):
        failures.append(f"read of 0x00F: {data:#x} resp {response}")

    # Writes to read-only registers of the units that refuse them.
    for address in (DNL + 0x010, LBK + 0x014):
        response = await host.write(address, 1)
        if response != RESP_SLVERR:
            failures.append(f"write to read-only {address:#06x}: resp {response}")
    assert not failures, "\n".join(failures)
