../../rtl/pkg/fg_pkg.sv
../../rtl/common/fakeregfile_32x46.sv
../../rtl/common/fakeregfile_64x64.sv
../../rtl/common/fakeregfile_128x64.sv
../../rtl/common/fakeregfile_model.sv
fg_gl_reset_tb.sv
