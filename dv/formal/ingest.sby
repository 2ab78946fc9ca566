[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang -DFORMAL --top fg_ingest_formal fg_pkg.sv fg_snap_if.sv fg_time_if.sv fg_cfg_if.sv fg_cal_if.sv fg_beat_if.sv fg_stat_if.sv fg_ingest_cal_lane.sv fg_ingest_cal.sv fg_ingest.sv fg_ingest_chk.sv fg_ingest_time_chk.sv fg_ingest_formal.sv
prep -top fg_ingest_formal
# The calibration products feed nothing the proofs look at, so flattening
# lets them be removed before the solvers see the model.
flatten
opt_clean

[files]
$FG_RTL/pkg/fg_pkg.sv
$FG_RTL/if/fg_snap_if.sv
$FG_RTL/if/fg_time_if.sv
$FG_RTL/if/fg_cfg_if.sv
$FG_RTL/if/fg_cal_if.sv
$FG_RTL/if/fg_beat_if.sv
$FG_RTL/if/fg_stat_if.sv
$FG_RTL/ingest/fg_ingest_cal_lane.sv
$FG_RTL/ingest/fg_ingest_cal.sv
$FG_RTL/ingest/fg_ingest.sv
$FG_RTL/ingest/fg_ingest_chk.sv
$FG_RTL/ingest/fg_ingest_time_chk.sv
fg_ingest_formal.sv
