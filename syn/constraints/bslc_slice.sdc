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
# Every input of the slice is driven from flops of the top, directly or
# through logic. The earliest change is the clock-to-Q of DFFHQNx1 at FF into
# one D pin (30 ps), less the 5 ps that the driving cell below adds for that
# load. The top captures every output in a flop, and the largest FF hold time
# of the library's flops at clock and data slews of 40 ps or less is 18.3 ps
# (DFFASRHQNx1).
set input_min 24
set output_min -19

# PORT CLOCK
# The top's flops and the slice's registers hang from one balanced clock tree.
# Until the slice's own tree is built, the port delays count from the edge at
# clk. The layout then names in port_clock_pin the clock pin of a register
# whose clock arrival stands for that of the top's flops, and the delays count
# from the clock at that pin instead, at each corner.
if {[info exists ::port_clock_pin]} {
  set port_clock $::port_clock_pin
  set_input_delay -max $io_delay -clock clk -reference_pin $port_clock $data_inputs
  set_input_delay -min $input_min -clock clk -reference_pin $port_clock $data_inputs
  set_output_delay -max $io_delay -clock clk -reference_pin $port_clock [all_outputs]
  set_output_delay -min $output_min -clock clk -reference_pin $port_clock [all_outputs]
} else {
  set_input_delay -max $io_delay -clock clk $data_inputs
  set_input_delay -min $input_min -clock clk $data_inputs
  set_output_delay -max $io_delay -clock clk [all_outputs]
  set_output_delay -min $output_min -clock clk [all_outputs]
}

# DRIVE AND LOAD
# Each input is driven by a DFFHQNx1 of the top, the smallest flop of the
# library. Each output drives one D pin (0.6 fF) and about 8 um of signal wire
# (0.17 fF/um), taken as 2 fF.
set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
set_load 2.0 [all_outputs]

# RESET
# rst_n of the slice is the output of the top's two-flop synchronizer, which
# leaves reset on a clock edge, so its release is timed by the recovery and
# removal checks of the slice's flops. Its latest change is the port budget
# (the clock-to-Q of the synchronizer flop and the top's wire to four slices),
# and its earliest the rising clock-to-Q of DFFASRHQNx1 at FF into one reset
# pin (35 ps), less the 3 ps of the driving cell. The lines below replace the
# data-input figures for rst_n. The reset net reaches about 16,000 pins and is
# buffered only in placement, so the recovery slack that the floorplan stage
# reports, several nanoseconds short, means nothing.
set reset_min 32
if {[info exists ::port_clock_pin]} {
  set_input_delay -min $reset_min -clock clk -reference_pin $port_clock [get_ports rst_n]
} else {
  set_input_delay -min $reset_min -clock clk [get_ports rst_n]
}
set_driving_cell -lib_cell DFFASRHQNx1_ASAP7_75t_R -pin QN -from_pin CLK [get_ports rst_n]
