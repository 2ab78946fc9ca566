-F ../../rtl/fg_doa_common.f
../../rtl/top/fg_doa_small.sv
../../rtl/top/fg_doa_large.sv
../../rtl/common/fg_reset_chk.sv
../../rtl/ingest/fg_ingest_chk.sv
../../rtl/ingest/fg_ingest_time_chk.sv
../../rtl/dwell/fg_dwell_chk.sv
../../rtl/dwell/fg_dwell_queue_chk.sv
../../rtl/couple/fg_couple_chk.sv
../../rtl/ingest/fg_ingest_cal_chk.sv
../../rtl/cov/fg_cov_chk.sv
../../rtl/jacobi/fg_jacobi_chk.sv
../../rtl/jacobi/fg_jacobi_vect_chk.sv
../../rtl/rank/fg_rank_chk.sv
../../rtl/rank/fg_rank_recip_chk.sv
../../rtl/common/fg_overrun_queue_chk.sv
../../rtl/steer/fg_steer_chk.sv
../../rtl/spec/fg_spec_chk.sv
../../rtl/spec/fg_spec_code_chk.sv
../../rtl/polar/fg_polar_chk.sv
../../rtl/valley/fg_valley_chk.sv
../../rtl/dma/fg_dma_records_chk.sv
../../rtl/dma/fg_dma_writer_chk.sv
../../rtl/dma/fg_dma_chk.sv
../../rtl/dma/fg_dma_export_chk.sv
../../rtl/csr/fg_csr_chk.sv
fg_doa_chk.sv
fg_tb_probe.sv
fg_tb_axil.sv
fg_tb_axi_mem.sv
fg_tb_snap.sv
fg_tb_records.sv
fg_tb.sv
fg_tb_small.sv
fg_tb_large.sv
