[tasks]
prove: small cut_span
progress: small real_span
bmc: full cut_span
cover: full cut_span
progress_cover: small real_span

[options]
prove: mode prove
prove: depth 5
progress: mode prove
progress: depth 5
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 40
progress_cover: mode cover
progress_cover: depth 24

[engines]
prove: smtbmc yices
progress: smtbmc yices
bmc: smtbmc bitwuzla
cover: smtbmc yices
progress_cover: smtbmc yices

[script]
cut_span: read_slang -DFORMAL --top fg_dwell_formal fg_pkg.sv fg_snap_if.sv fg_cfg_if.sv fg_stat_if.sv fg_push_if.sv fg_slot_if.sv fg_take_if.sv fg_ctx_if.sv fg_cmpl_if.sv fg_cal_if.sv fg_dwell.sv fg_dwell_chk.sv fg_dwell_queue_chk.sv fg_dwell_formal.sv
real_span: read_slang -DFORMAL -DPROGRESS --top fg_dwell_formal fg_pkg.sv fg_snap_if.sv fg_cfg_if.sv fg_stat_if.sv fg_push_if.sv fg_slot_if.sv fg_take_if.sv fg_ctx_if.sv fg_cmpl_if.sv fg_cal_if.sv fg_dwell.sv fg_dwell_chk.sv fg_dwell_queue_chk.sv fg_dwell_formal.sv
prep -top fg_dwell_formal
flatten
memory_map
opt_clean
# The bounded wait of a head and its start after a running dwell need the
# real span, which only the progress tasks keep.
cut_span: chformal -assert -remove c:*a_head_wait c:*a_head_after_running
cut_span: cutpoint w:u_dwell.span_q w:u_dwell.span_less_q

[files]
small: fg_pkg.sv $FG_SMALL_PKG/fg_pkg.sv
full: $FG_RTL/pkg/fg_pkg.sv
$FG_RTL/if/fg_snap_if.sv
$FG_RTL/if/fg_cfg_if.sv
$FG_RTL/if/fg_stat_if.sv
$FG_RTL/if/fg_push_if.sv
$FG_RTL/if/fg_slot_if.sv
$FG_RTL/if/fg_take_if.sv
$FG_RTL/if/fg_ctx_if.sv
$FG_RTL/if/fg_cmpl_if.sv
$FG_RTL/if/fg_cal_if.sv
$FG_RTL/dwell/fg_dwell.sv
$FG_RTL/dwell/fg_dwell_chk.sv
$FG_RTL/dwell/fg_dwell_queue_chk.sv
fg_dwell_formal.sv
