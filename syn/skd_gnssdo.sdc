# Clock of 480 MHz from the board PLL, in picoseconds
set clock_period 2083

create_clock -name clk -period $clock_period [get_ports clk]

# Setup margin for PLL jitter and clock-tree skew that the ideal clock of
# synthesis does not see. It also keeps synthesis from settling on ripple
# adders that only just meet the period in its own wire estimate.
set_clock_uncertainty -setup 100 [get_clocks clk]

# PORT BUDGET
# Every port meets a flip-flop on the board side, and the logic outside the
# block takes 30% of the period. The minimum delays give the outside 5% of
# the period of hold on outputs and at least that much clock-to-output on
# inputs, so that hold is timed at every port. The reset is synchronous and
# is timed like any other data input.
set io_max [expr {0.30 * $clock_period}]
set io_min [expr {0.05 * $clock_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

# PORT DRIVE AND LOAD
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
