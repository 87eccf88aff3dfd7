# CLOCK
# ASAP7 Liberty is in picoseconds, so 3.125 ns is written as 3125.
set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# PORT BUDGET
# Every input arrives and every output is due at 30% of the period, which
# leaves 70% of the cycle for the logic on either side of a unit border.
set io_delay [expr {0.3 * $clk_period}]
set data_inputs [all_inputs -no_clocks]

# EARLIEST CHANGE
# Every port is taken to face a flop of the chip that sees the same clock edge
# as the clk port, and the figures are those of the slice. The earliest input
# change is the clock-to-Q of DFFHQNx1 at FF into one D pin (30 ps), less the
# 5 ps that the driving cell adds for that load. The largest FF hold time of
# the library's flops at clock and data slews of 40 ps or less is 18.3 ps
# (DFFASRHQNx1).
set input_min 24
set output_min -19
set_input_delay -max $io_delay -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $io_delay -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# DRIVE AND LOAD
# Each input is driven by a DFFHQNx1, the smallest flop of the library. Each
# output drives one D pin (0.6 fF) and about 8 um of signal wire (0.17 fF/um),
# taken as 2 fF.
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
set_load 2.0 [all_outputs]

# RESET
# rst_n of the top is the raw reset of the chip, asserted and released at any
# time. It reaches nothing but the asynchronous clears of the two-flop
# synchronizer (bslc_rst_sync), whose first flop may go metastable on a
# release by design, so no path from the port is timed. The synchronizer's
# output is the rst_n of every slice and is timed in the slice constraints.
set_false_path -from [get_ports rst_n]
