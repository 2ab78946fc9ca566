../../../rtl/pkg/fg_pkg.sv
../../../rtl/if/fg_cmpl_if.sv
../../../rtl/if/fg_slot_if.sv
../../../rtl/if/fg_cfg_if.sv
../../../rtl/if/fg_stat_if.sv
../../../rtl/if/fg_axi_wr_if.sv
../../../rtl/if/fg_dump_if.sv
../../../rtl/if/fg_export_if.sv
../../../rtl/if/fg_bulk_if.sv
../../../rtl/if/fg_record_if.sv
../../../rtl/common/fakeregfile_32x46.sv
../../../rtl/common/fakeregfile_64x64.sv
../../../rtl/common/fakeregfile_128x64.sv
../../../rtl/common/fakeregfile_model.sv
../../../rtl/common/fg_ram_1r1w_tile.sv
../../../rtl/common/fg_ram_1r1w.sv
../../../rtl/dma/fg_dma_records.sv
../../../rtl/dma/fg_dma_slot_addr.sv
../../../rtl/dma/fg_dma_dump.sv
../../../rtl/dma/fg_dma_export.sv
../../../rtl/dma/fg_dma_wdata.sv
../../../rtl/dma/fg_dma_writer.sv
../../../rtl/dma/fg_dma_status.sv
../../../rtl/dma/fg_dma.sv
../../../rtl/common/fg_reset_chk.sv
../../../rtl/dma/fg_dma_records_chk.sv
../../../rtl/dma/fg_dma_writer_chk.sv
../../../rtl/dma/fg_dma_chk.sv
../../../rtl/dma/fg_dma_export_chk.sv
fg_axi_mem_model.sv
fg_dma_harness.sv
tb_fg_dma.sv
tb_fg_dma_small.sv
tb_fg_dma_large.sv
tb_fg_dma_export.sv
tb_fg_dma_export_small.sv
tb_fg_dma_export_large.sv
