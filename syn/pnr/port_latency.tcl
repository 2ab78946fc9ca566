# The port budget counts from the registers' clock edge. Once the tree exists,
# the virtual clock takes its mean insertion delay as source latency, because
# a propagated clock drops network latency.
set_propagated_clock [get_clocks clk]
estimate_parasitics -placement

set clock_pins [all_registers -clock_pins]
set latest 0.0
set earliest 0.0
foreach pin $clock_pins {
  set latest [expr {$latest + [get_property $pin arrival_max_rise]}]
  set earliest [expr {$earliest + [get_property $pin arrival_min_rise]}]
}
set latest [expr {$latest / [llength $clock_pins]}]
set earliest [expr {$earliest / [llength $clock_pins]}]

set_clock_latency -source -max $latest [get_clocks clk_io]
set_clock_latency -source -min $earliest [get_clocks clk_io]
puts [format "clk_io source latency %.1f ps late, %.1f ps early" $latest $earliest]
