-F ../../rtl/fg_doa_common.f
../../rtl/top/fg_doa_small.sv
../../rtl/top/fg_doa_large.sv
fg_doa_chk.sv
fg_tb_axil.sv
fg_tb_axi_mem.sv
fg_tb_snap.sv
fg_tb_records.sv
fg_tb.sv
fg_tb_small.sv
fg_tb_large.sv
