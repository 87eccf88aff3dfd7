# CLOCK
# ASAP7 Liberty is in picoseconds, so 3.125 ns is written as 3125.
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
# Every input arrives and every output is due at 30% of the period, which
# leaves 70% of the cycle for the logic on either side of a unit border.
set io_delay [expr {0.3 * $clk_period}]
set data_inputs [all_inputs -no_clocks]
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

# RESET
# rst_n is asserted asynchronously and released by the two-flop synchronizer
# at the top, so no path from the port is timed. The reset net is unbuffered
# until placement, which would make any recovery figure before then fictional.
set_false_path -from [get_ports rst_n]
