pkg/fg_pkg.sv
rank/fg_rank_trig_pkg.sv
steer/fg_steer_table_pkg.sv
polar/fg_polar_pkg.sv
if/fg_snap_if.sv
if/fg_beat_if.sv
if/fg_cal_if.sv
if/fg_take_if.sv
if/fg_vec_if.sv
if/fg_ctx_if.sv
if/fg_mat_if.sv
if/fg_eig_if.sv
if/fg_sub_if.sv
if/fg_point_if.sv
if/fg_steer_if.sv
if/fg_pval_if.sv
if/fg_pencil_if.sv
if/fg_pol_if.sv
if/fg_cmpl_if.sv
if/fg_slot_if.sv
if/fg_push_if.sv
if/fg_time_if.sv
if/fg_cfg_if.sv
if/fg_couple_if.sv
if/fg_stat_if.sv
if/fg_axil_if.sv
if/fg_axi_wr_if.sv
if/fg_dump_if.sv
if/fg_export_if.sv
if/fg_bulk_if.sv
if/fg_record_if.sv
common/fakeregfile_32x46.sv
common/fakeregfile_64x64.sv
common/fakeregfile_128x64.sv
common/fakeregfile_model.sv
common/fg_ram_1r1w_tile.sv
common/fg_ram_1r1w.sv
common/fg_overrun_queue.sv
common/fg_recip.sv
ingest/fg_ingest_cal_lane.sv
ingest/fg_ingest_cal.sv
ingest/fg_ingest.sv
couple/fg_couple_channel.sv
couple/fg_couple_sets.sv
couple/fg_couple.sv
dwell/fg_dwell.sv
rvt/fg_rvt.sv
cov/fg_cov.sv
jacobi/fg_jacobi_vect.sv
jacobi/fg_jacobi_rot.sv
jacobi/fg_jacobi_unit.sv
jacobi/fg_jacobi_ctrl.sv
jacobi/fg_jacobi.sv
rank/fg_rank_trig.sv
rank/fg_rank_recip.sv
rank/fg_rank.sv
steer/fg_steer_angle.sv
steer/fg_steer_phase.sv
steer/fg_steer.sv
spec/fg_spec_delay.sv
spec/fg_spec_strobe.sv
spec/fg_spec_mul.sv
spec/fg_spec_mul_wide.sv
spec/fg_spec_mul_bank.sv
spec/fg_spec_sum.sv
spec/fg_spec_wcol.sv
spec/fg_spec_code.sv
spec/fg_spec.sv
polar/fg_polar_vector.sv
polar/fg_polar_trig.sv
polar/fg_polar_sqrt.sv
polar/fg_polar_setup.sv
polar/fg_polar.sv
valley/fg_valley_list.sv
valley/fg_valley_min.sv
valley/fg_valley_scan.sv
valley/fg_valley_merge.sv
valley/fg_valley_seeds.sv
valley/fg_valley_plan.sv
valley/fg_valley_record.sv
valley/fg_valley.sv
dma/fg_dma_records.sv
dma/fg_dma_dump.sv
dma/fg_dma_wdata.sv
dma/fg_dma_writer.sv
dma/fg_dma_status.sv
dma/fg_dma.sv
dma/fg_dma_slot_addr.sv
dma/fg_dma_export.sv
csr/fg_csr_pkg.sv
csr/fg_csr_sets.sv
csr/fg_csr.sv
top/fg_doa.sv
