[tasks]
prove
bmc
progress
cover

[options]
prove: mode prove
prove: depth 5
bmc: mode bmc
bmc: depth 8
progress: mode bmc
progress: depth 40
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
bmc: smtbmc bitwuzla
progress: smtbmc yices
cover: smtbmc yices

[script]
~progress: read_slang -DFORMAL --top fg_dwell_formal fg_pkg.sv fg_snap_if.sv fg_cfg_if.sv fg_stat_if.sv fg_push_if.sv fg_slot_if.sv fg_take_if.sv fg_ctx_if.sv fg_cmpl_if.sv fg_dwell_cal_lane.sv fg_dwell_cal.sv fg_dwell.sv fg_dwell_chk.sv fg_dwell_queue_chk.sv fg_dwell_formal.sv
progress: read_slang -DFORMAL -DPROGRESS --top fg_dwell_formal fg_pkg.sv fg_snap_if.sv fg_cfg_if.sv fg_stat_if.sv fg_push_if.sv fg_slot_if.sv fg_take_if.sv fg_ctx_if.sv fg_cmpl_if.sv fg_dwell_cal_lane.sv fg_dwell_cal.sv fg_dwell.sv fg_dwell_chk.sv fg_dwell_queue_chk.sv fg_dwell_formal.sv
prep -top fg_dwell_formal
flatten
memory_map
opt_clean
# Two checker properties bound a distance in sequence numbers by the queue
# depth, which legal traffic exceeds: started dwells between two late
# records, and more than 16 late pushes during one dwell. The queue checker
# proves the order itself instead (a_late_in_push_order,
# a_closed_last_started).
chformal -assert -remove c:*a_late_in_order c:*a_closed_seq_started
# The bounded wait needs the real span, which only the progress task keeps.
~progress: chformal -assert -remove c:*a_head_wait
~progress: cutpoint w:u_dwell.span_q w:u_dwell.span_less_q

[files]
prove: fg_pkg.sv $FG_SMALL_PKG/fg_pkg.sv
progress: fg_pkg.sv $FG_SMALL_PKG/fg_pkg.sv
bmc: $FG_RTL/pkg/fg_pkg.sv
cover: $FG_RTL/pkg/fg_pkg.sv
$FG_RTL/if/fg_snap_if.sv
$FG_RTL/if/fg_cfg_if.sv
$FG_RTL/if/fg_stat_if.sv
$FG_RTL/if/fg_push_if.sv
$FG_RTL/if/fg_slot_if.sv
$FG_RTL/if/fg_take_if.sv
$FG_RTL/if/fg_ctx_if.sv
$FG_RTL/if/fg_cmpl_if.sv
$FG_RTL/dwell/fg_dwell_cal_lane.sv
$FG_RTL/dwell/fg_dwell_cal.sv
$FG_RTL/dwell/fg_dwell.sv
$FG_RTL/dwell/fg_dwell_chk.sv
$FG_RTL/dwell/fg_dwell_queue_chk.sv
fg_dwell_formal.sv
