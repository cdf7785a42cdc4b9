import cocotb

from fiber_bench import CONTROL_CAL, CONTROL_ENABLE
from station import FINE_PER_PS
from twt_stat_checks import (A0_TARGET_PS, HOLDOVER_TARGET_PS, STAMP_NOISE_PS, Results,
                             counters_against_model, make_stations, ratio_register, rms,
                             setup_ports, theta_errors_ps, true_a0_fine)
from twt_unit_bench import EPOCH_CYCLES, UnitBench


@cocotb.test()
async def test_asymmetry_calibration(dut):
    # Calibration with K = 12 at 1 ns rms GNSS noise at each end: A0 after the
    # sum phase against the true fixed asymmetry.
    n_fib = min(2, len(dut.mark_valid))
    stations = make_stations(22, n_fib, gnss_noise_ps=1000.0)
    bench = UnitBench(dut, stations, seed=22, our_stamp_noise_ps=STAMP_NOISE_PS,
                      our_gnss_noise_ps=1000.0, fast=True)
    await bench.start()
    ports = list(range(n_fib))
    ratio = [0] * n_fib
    await setup_ports(bench, ports, ratio=ratio, control=CONTROL_ENABLE | CONTROL_CAL | 12 << 8)
    results = Results(bench, ports)
    epochs = (1 << 12) + 16
    await bench.run_epochs(1, epochs,
                           each=lambda epoch: results.read(epoch, with_a0=epoch % 16 == 0))
    await results.read(epochs, with_a0=True)
    await counters_against_model(bench, ports)
    failures = list(bench.failures) + bench.tx.errors
    for port in ports:
        model_port = bench.model.ports[port]
        truth = true_a0_fine(stations[port], 0.0, 0.0)
        a0 = results.a0[port][-1]
        error_ps = (a0 - truth) / FINE_PER_PS
        samples = [value for index, value in bench.model.samples if index == port]
        dut._log.info(f"port {port}: A0 after {len(samples)} samples (K = 12) {a0 / FINE_PER_PS:.1f} ps, "
                      f"true {truth / FINE_PER_PS:.1f} ps, error {error_ps:.1f} ps "
                      f"(target {A0_TARGET_PS} ps)")
        if not model_port.calibrated:
            failures.append(f"port {port}: the model did not finish the sum phase")
        if not abs(error_ps) <= A0_TARGET_PS:
            failures.append(f"port {port}: A0 {error_ps:.1f} ps from the true asymmetry")
    assert not failures, "\n".join(failures[:20])


@cocotb.test()
async def test_holdover_theta(dut):
    # Calibration with K = 14 at 0.5 ns rms per end, with R set to the fibre's
    # ratio and the round trip drifting 2 ns over the run, then 1,000 epochs
    # with GNSS unusable at both ends: theta against the true offset.
    n_fib = min(2, len(dut.mark_valid))
    stations = make_stations(23, n_fib, gnss_noise_ps=500.0)
    calibration = (1 << 14) + 8
    outage = 1000
    span_ps = (calibration + outage + 2) * EPOCH_CYCLES * 2083.333
    for station in stations:
        station.fiber.drift_for_round_trip(2000.0, span_ps)
    bench = UnitBench(dut, stations, seed=23, our_stamp_noise_ps=STAMP_NOISE_PS,
                      our_gnss_noise_ps=500.0, fast=True)
    await bench.start()
    ports = list(range(n_fib))
    ratio = [ratio_register(station) for station in stations]
    await setup_ports(bench, ports, ratio=ratio, control=CONTROL_ENABLE | CONTROL_CAL | 14 << 8)
    results = Results(bench, ports)
    await bench.run_epochs(1, calibration,
                           each=lambda epoch: results.read(epoch, with_a0=epoch % 64 == 0
                                                           or epoch == calibration))
    for station in stations:
        station.gnss_usable = False
    bench.our_usable = False
    bench.gnss_mode = 2
    samples_before = len(bench.model.samples)
    first = calibration + 1
    await bench.run_epochs(first, outage, each=lambda epoch: results.read(epoch))
    await results.read(first + outage, with_a0=True)
    await counters_against_model(bench, ports)
    failures = list(bench.failures) + bench.tx.errors
    outage_tags = {epoch & 0xFFFF for epoch in range(first + 1, first + outage)}
    for port in ports:
        truth = true_a0_fine(stations[port], 0.0, ratio[port] / 2**40)
        a0 = results.a0[port][-1]
        errors = theta_errors_ps(bench, results, port, outage_tags)
        figure = rms(errors)
        dut._log.info(f"port {port}: A0 after calibration {(a0 - truth) / FINE_PER_PS:.1f} ps from "
                      f"the true fixed asymmetry; theta error through {outage} outage epochs "
                      f"{figure:.2f} ps rms over {len(errors)} exchanges "
                      f"(target {HOLDOVER_TARGET_PS} ps rms)")
        if not figure <= HOLDOVER_TARGET_PS:
            failures.append(f"port {port}: theta error in the outage {figure:.2f} ps rms")
        if len(errors) < outage - 4:
            failures.append(f"port {port}: only {len(errors)} results in the outage")
        if not bench.model.ports[port].calibrated:
            failures.append(f"port {port}: the model did not finish the sum phase")
    if len(bench.model.samples) != samples_before:
        failures.append(f"{len(bench.model.samples) - samples_before} samples formed in the outage")
    assert not failures, "\n".join(failures[:20])
