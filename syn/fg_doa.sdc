# CLOCK
set clock_period 1667  ;# ps, the library's unit
set clock_uncertainty 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup $clock_uncertainty [get_clocks clk]

# PORT BUDGET
# Every port meets a register of a neighbouring block on the same clock tree.
# The budget therefore counts from the registers' clock edge, which is what
# port delays on a virtual clock of the same period mean. The outside takes
# 30% of the period on each side.
create_clock -name clk_io -period $clock_period
set_clock_uncertainty -setup $clock_uncertainty [get_clocks clk_io]

set input_delay_max [expr {round(0.30 * $clock_period)}]
set input_delay_min 50
set output_delay_max [expr {round(0.30 * $clock_period)}]
set output_delay_min 0

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

# Once the clock tree exists, the layout flow sets fg_port_reference to the
# clock pin of a register with the tree's mean insertion delay and reads these
# constraints again. The budget then counts from that pin at every corner,
# which a single latency on clk_io cannot do.
if {[info exists ::fg_port_reference]} {
  set port_clock [list -clock clk -reference_pin $::fg_port_reference]
} else {
  set port_clock [list -clock clk_io]
}

set_input_delay -max $input_delay_max {*}$port_clock $data_inputs
set_input_delay -min $input_delay_min {*}$port_clock $data_inputs
set_output_delay -max $output_delay_max {*}$port_clock [all_outputs]
set_output_delay -min $output_delay_min {*}$port_clock [all_outputs]

# PORT LOADS
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 4 [all_outputs]  ;# fF

# RESET
# The synchronous reset reaches only data pins. It has no buffer tree before
# placement, so until then its net is ideal and only the logic between the
# net and the data pins is timed. The layout flow sets FG_RESET_TIMED=1 from
# placement on, when the tree exists.
if {![info exists ::env(FG_RESET_TIMED)] || $::env(FG_RESET_TIMED) != 1} {
  set_ideal_network [get_ports rst_ni]
}
