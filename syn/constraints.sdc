# One clock at 400 MHz, times in picoseconds.

set clock_period 2500
set io_share 0.2

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk]

# PORT DELAYS
set io_delay [expr {$io_share * $clock_period}]
set_input_delay $io_delay -clock clk [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y [all_inputs -no_clocks]
set_load 2.0 [all_outputs]

# DESIGN RULES
set_max_fanout 24 [current_design]

# The reset is asserted asynchronously and released through the reset
# synchronizer, so no path from the port is timed.
set_false_path -from [get_ports rst_ni]
