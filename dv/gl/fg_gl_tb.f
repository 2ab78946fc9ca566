../../rtl/pkg/fg_pkg.sv
../../rtl/common/fakeregfile_32x46.sv
../../rtl/common/fakeregfile_64x64.sv
../../rtl/common/fakeregfile_128x64.sv
../../rtl/common/fakeregfile_model.sv
../tb/fg_doa_chk.sv
fg_gl_bind.sv
../tb/fg_tb_axil.sv
../tb/fg_tb_axi_mem.sv
../tb/fg_tb_snap.sv
../tb/fg_tb_records.sv
../tb/fg_tb.sv
../tb/fg_tb_large.sv
