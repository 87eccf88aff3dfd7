# PORT CLOCK
# The CTS stage runs its own repair only after this hook (SKIP_CTS_REPAIR_TIMING
# in config.mk), because before it every input would have to hold for the
# whole insertion delay of the slice's tree. The port delays are read again
# from the constraints with port_clock_pin set to the clock pin of the register
# of median clock arrival, which is where a balanced tree clocks the top's
# flops too.
set register_clocks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  lappend register_clocks [list [get_property $pin arrival_max_rise] $pin]
}
set register_clocks [lsort -real -index 0 $register_clocks]
set median [lindex $register_clocks [expr {[llength $register_clocks] / 2}]]
set ::port_clock_pin [lindex $median 1]
puts [format "Port clock: %s, %.1f ps, of %d register clock pins from %.1f to %.1f ps" \
  [get_full_name $::port_clock_pin] [lindex $median 0] [llength $register_clocks] \
  [lindex $register_clocks 0 0] [lindex $register_clocks end 0]]

# The CTS stage drops SDC_FILE from its environment, so the file is found
# beside this hook.
set port_sdc [file join [file dirname [file normalize [info script]]] .. constraints bslc_slice.sdc]
read_sdc $port_sdc
set_propagated_clock [all_clocks]
estimate_parasitics -placement

# REPAIR
# The same steps as the CTS stage runs when its repair is on.
repair_timing_helper
detailed_placement
check_placement -verbose
