import cocotb
import numpy as np

from twt_stat_checks import (LINK_EPOCHS, STAMP_NOISE_PS, THETA_TARGET_PS, Results,
                             check_frames, counters_against_model, make_stations, rms,
                             setup_ports, theta_errors_ps, true_a0_fine)
from twt_unit_bench import UnitBench


@cocotb.test()
async def test_theta_with_true_asymmetry(dut):
    # A0 written as each station's true asymmetry, R zero and a fixed length:
    # theta against the station's true offset over 300 epochs on every port.
    n_fib = len(dut.mark_valid)
    stations = make_stations(21, n_fib)
    bench = UnitBench(dut, stations, seed=21, our_stamp_noise_ps=STAMP_NOISE_PS, fast=True)
    await bench.start()
    ports = list(range(n_fib))
    a0 = [true_a0_fine(station, 0.0, 0.0) for station in stations]
    await setup_ports(bench, ports, a0=a0, ratio=[0] * n_fib)
    results = Results(bench, ports)
    epochs = 300
    await bench.run_epochs(1, epochs, each=lambda epoch: results.read(epoch))
    await counters_against_model(bench, ports)
    check_frames(bench)
    failures = list(bench.failures) + bench.tx.errors
    for port in ports:
        errors = theta_errors_ps(bench, results, port)
        figure = rms(errors)
        dut._log.info(f"port {port}: theta error {figure:.2f} ps rms, mean {np.mean(errors):.2f} ps, "
                      f"over {len(errors)} exchanges (target {THETA_TARGET_PS} ps rms)")
        if not figure <= THETA_TARGET_PS:
            failures.append(f"port {port}: theta error {figure:.2f} ps rms above "
                            f"{THETA_TARGET_PS} ps")
        if len(errors) < epochs - LINK_EPOCHS - 2:
            failures.append(f"port {port}: only {len(errors)} valid results in {epochs} epochs")
    dut._log.info(f"master frames compared with the model: {bench.frames_checked}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_no_exchange_lost(dut):
    # One exchange per port and epoch on every port, with back-pressure on
    # transmit and gaps on receive, no faults: every epoch's exchange is
    # accepted once the link is up, and no error counter moves.
    n_fib = len(dut.mark_valid)
    stations = make_stations(24, n_fib)
    bench = UnitBench(dut, stations, seed=24, our_stamp_noise_ps=STAMP_NOISE_PS,
                      tx_ready=0.7, rx_gap=0.1)
    await bench.start()
    ports = list(range(n_fib))
    await setup_ports(bench, ports, ratio=[0] * n_fib)
    results = Results(bench, ports)
    epochs = 200
    await bench.run_epochs(1, epochs, each=lambda epoch: results.read(epoch))
    counters = await counters_against_model(bench, ports)
    failures = list(bench.failures) + bench.tx.errors
    for port in ports:
        counts = counters[port]
        lost = [epoch for epoch in range(LINK_EPOCHS + 1, epochs)
                if epoch & 0xFFFF not in results.seen[port]]
        dut._log.info(f"port {port}: {counts['accepted']} exchanges accepted in {epochs} epochs, "
                      f"{len(lost)} lost, {counts['tx_frames']} frames sent")
        if lost:
            failures.append(f"port {port}: exchanges of epochs {lost[:8]} lost")
        for name in ("tx_skip", "rx_crc", "rx_length", "rx_type", "rx_phy", "rx_restart",
                     "queue_full", "stale", "duplicate", "no_mark", "multi_mark",
                     "mark_unpaired", "stepped", "outlier"):
            if counts[name]:
                failures.append(f"port {port}: {name} counted {counts[name]}")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_station_faults(dut):
    # Each fault of the station in turn on port 0, with port 1 clean beside
    # it: a bad CRC, a lost mark, a lost frame, a duplicated reply, a late
    # reply, a step between t2 and t3, a PHY error, a short frame, a wrong
    # type and a frame cut by the next. Every counter, frame and result
    # against the model, and port 1 loses no exchange.
    n_fib = min(2, len(dut.mark_valid))
    stations = make_stations(25, n_fib)
    bench = UnitBench(dut, stations, seed=25, our_stamp_noise_ps=STAMP_NOISE_PS,
                      tx_ready=0.9, rx_gap=0.05)
    await bench.start()
    ports = list(range(n_fib))
    await setup_ports(bench, ports, ratio=[0] * n_fib)
    results = Results(bench, ports)
    # The late reply pairs with a later exchange's mark, so it comes last.
    faults = ("crc", "lose_mark", "lose_frame", "duplicate", "step", "phy_error", "length",
              "type", "restart", "late")
    clean = 4
    epochs = clean + 3 * len(faults) + 6

    async def each(epoch):
        await results.read(epoch)
        index = epoch - clean
        if index >= 0 and index % 3 == 0 and index // 3 < len(faults):
            stations[0].inject(faults[index // 3])

    await bench.run_epochs(1, epochs, each=each)
    counters = await counters_against_model(bench, ports)
    failures = list(bench.failures) + bench.tx.errors
    dut._log.info(f"port 0 counters with faults: {counters[0]}")
    for name in ("rx_crc", "no_mark", "duplicate", "stepped", "rx_phy", "rx_length",
                 "rx_type", "rx_restart", "mark_unpaired"):
        if not counters[0][name]:
            failures.append(f"port 0: {name} not counted")
    lost = [epoch for epoch in range(LINK_EPOCHS + 1, epochs)
            if epoch & 0xFFFF not in results.seen[1]]
    if lost:
        failures.append(f"port 1: exchanges of epochs {lost[:8]} lost")
    assert not failures, "\n".join(failures[:20])
