# The port budget counts from the registers' clock edge. From the clock tree
# on, it counts from the clock pin of the register whose latest arrival is
# closest to the tree's mean, read again from the constraints.
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

set clock_pins [all_registers -clock_pins]
set arrivals {}
foreach pin $clock_pins {
  lappend arrivals [get_property $pin arrival_max_rise]
}
set mean [expr {[tcl::mathop::+ {*}$arrivals] / [llength $arrivals]}]

set closest ""
foreach pin $clock_pins arrival $arrivals {
  set distance [expr {abs($arrival - $mean)}]
  if {$closest eq "" || $distance < $closest} {
    set closest $distance
    set ::fg_port_reference $pin
  }
}
puts [format "port reference %s, %.1f ps late, tree mean %.1f ps" \
  [get_full_name $::fg_port_reference] [get_property $::fg_port_reference arrival_max_rise] $mean]

read_sdc $::env(FG_CONSTRAINTS)
set_propagated_clock [get_clocks clk]
