-F fg_doa_common.f
top/fg_doa_large.sv
