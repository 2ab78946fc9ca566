# ARGUMENTS
lassign $argv top file_list sdc_file out_dir threads effort
set libraries [lrange $argv 6 end]

# LIBRARY
set_thread_count $threads
read_liberty $libraries
set_dont_use -quiet {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# DESIGN
set sources {}
set list_channel [open $file_list]
foreach line [split [read $list_channel] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_channel

set_reset_inputs rst_ni
# Arrays over 4,096 bits become RAM macros in layout. They are cut to one
# word here, so a unit's figures hold its logic and registers only.
set_memory_limit -mock 4096
# Every register with a reset that more than 24 pins read is copied so that
# no copy drives more than 24. Registers without a reset, such as the spectrum
# unit's steering terms, are never copied.
set_register_copies -max_fanout 24
# SYNTH_REGISTER_POLICY=keep pairs every register with one of the source, for
# units whose equivalence proof finds no relation for merged registers.
if {[info exists ::env(SYNTH_REGISTER_POLICY)]} {
  set_register_policy $::env(SYNTH_REGISTER_POLICY)
}
set_design_rules -same_polarity
read_rtl -top $top {*}$sources
read_sdc $sdc_file

# BUILD
# SYNTH_STAGES names a folder for the inner stages that guide eqcheck.
if {[info exists ::env(SYNTH_STAGES)]} {
  synthesize -effort $effort -stages $::env(SYNTH_STAGES)
} else {
  synthesize -effort $effort
}
# SYNTH_HINTS names a folder for write_hints: the stages together with the
# ties of each register copy to its source, as hints for eqcheck.
if {[info exists ::env(SYNTH_HINTS)]} {
  write_hints $::env(SYNTH_HINTS)
}

# REPORTS
report_results > $out_dir/results.txt
report_estimate -path_count 4 > $out_dir/estimate.txt
report_checks -path_count 10 > $out_dir/paths.txt
report_checks -path_count 200 -format end > $out_dir/endpoints.txt
report_cell_usage > $out_dir/cells.txt
report_check_types > $out_dir/design_rules.txt
report_memories > $out_dir/memories.txt

set cells [get_cells *]
set area 0.0
foreach cell $cells {
  set area [expr {$area + [get_property $cell area]}]
}
set slack [worst_slack -max]
set summary [open $out_dir/summary.txt w]
puts $summary [format "%s %d %.1f %.1f" $top [llength $cells] $area $slack]
close $summary

write_netlist $out_dir/netlist.v
