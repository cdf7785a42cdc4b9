from collections import namedtuple

ResetLevel = namedtuple("ResetLevel", "port level first_cycle strobe")

# Every bit of a port holds its level from reset cycle first_cycle to the
# cycle in which rst falls, both included. Reset cycle 1 is the cycle that
# the first edge sampling rst high starts, and no level is set before it.
# strobe names the pulse that qualifies a code or select port.
RESET_LEVELS = (
    # Interface specification, Clock and reset
    ResetLevel("s_axil_awready", 0, 1, None),
    ResetLevel("s_axil_wready", 0, 1, None),
    ResetLevel("s_axil_arready", 0, 1, None),
    ResetLevel("s_axil_bvalid", 0, 1, None),
    ResetLevel("s_axil_rvalid", 0, 1, None),
    ResetLevel("m_axis_tvalid", 0, 1, None),
    ResetLevel("pps_pulse", 0, 1, None),
    ResetLevel("lbk_pulse", 0, 1, None),
    ResetLevel("fe_cal_sel", 0, 1, None),
    ResetLevel("lbk_sel", 0, 1, "lbk_pulse"),
    ResetLevel("fib_mark_pulse", 0, 1, None),
    ResetLevel("m_fib_tx_valid", 0, 1, None),
    ResetLevel("dac_cs_n", 1, 1, None),
    ResetLevel("dac_sclk", 0, 1, None),

    # Interface specification, Ports
    ResetLevel("m_axis_tlast", 1, 1, None),

    # Time of day, Pulse outputs, and loopback calibration, Injection schedule
    ResetLevel("pps_fine", 0, 1, "pps_pulse"),
    ResetLevel("lbk_fine", 0, 1, "lbk_pulse"),
    ResetLevel("fib_mark_fine", 0, 1, "fib_mark_pulse"),

    # irq is registered (host interface, Interrupts), and every register
    # takes its reset value at the first edge that samples rst.
    ResetLevel("irq", 0, 1, None),
)


def expected_value(handle, level):
    return ((1 << len(handle)) - 1) if level else 0


def port_miss(dut, rule):
    handle = getattr(dut, rule.port)
    value = handle.value
    if not value.is_resolvable:
        return f"{rule.port}={value}"
    expected = expected_value(handle, rule.level)
    if int(value) != expected:
        return f"{rule.port}={int(value):#x}, expected {expected:#x}"
    return None


def reset_misses(dut, reset_cycle):
    """Ports off their level in the given reset cycle, as text."""
    found = []
    for rule in RESET_LEVELS:
        if reset_cycle >= rule.first_cycle:
            miss = port_miss(dut, rule)
            if miss is not None:
                found.append(miss)
    return found


def unknown_ports(dut):
    return [f"{rule.port}={getattr(dut, rule.port).value}" for rule in RESET_LEVELS
            if not getattr(dut, rule.port).value.is_resolvable]


def ports_off_level(dut):
    return sorted(rule.port for rule in RESET_LEVELS if port_miss(dut, rule) is not None)

