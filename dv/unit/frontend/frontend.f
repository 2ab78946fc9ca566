../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_snap_if.sv
../../../rtl/if/fg_beat_if.sv
../../../rtl/if/fg_cal_if.sv
../../../rtl/if/fg_couple_if.sv
../../../rtl/if/fg_take_if.sv
../../../rtl/if/fg_vec_if.sv
../../../rtl/if/fg_ctx_if.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/if/fg_slot_if.sv
../../../rtl/if/fg_push_if.sv
../../../rtl/if/fg_time_if.sv
../../../rtl/if/fg_cfg_if.sv
../../../rtl/if/fg_stat_if.sv
../../../rtl/ingest/fg_ingest_cal_lane.sv
../../../rtl/ingest/fg_ingest_cal.sv
../../../rtl/ingest/fg_ingest.sv
../../../rtl/couple/fg_couple_channel.sv
../../../rtl/couple/fg_couple_sets.sv
../../../rtl/couple/fg_couple.sv
../../../rtl/dwell/fg_dwell.sv
../../../rtl/rvt/fg_rvt.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/ingest/fg_ingest_chk.sv
../../../rtl/ingest/fg_ingest_time_chk.sv
../../../rtl/dwell/fg_dwell_chk.sv
../../../rtl/couple/fg_couple_chk.sv
../../../rtl/dwell/fg_dwell_queue_chk.sv
../../../rtl/ingest/fg_ingest_cal_chk.sv
tb_frontend.sv
tb_frontend_small.sv
tb_frontend_large.sv
