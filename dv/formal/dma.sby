[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
prove: read_slang -DFORMAL --top fg_dma_formal fg_pkg.sv fg_cmpl_if.sv fg_slot_if.sv fg_dump_if.sv fg_export_if.sv fg_bulk_if.sv fg_record_if.sv fg_cfg_if.sv fg_axi_wr_if.sv fg_stat_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_model.sv fg_ram_1r1w_tile.sv fg_ram_1r1w.sv fg_dma_records.sv fg_dma_slot_addr.sv fg_dma_dump.sv fg_dma_export.sv fg_dma_wdata.sv fg_dma_writer.sv fg_dma_status.sv fg_dma.sv fg_dma_formal.sv
cover: read_slang -DFORMAL --top fg_dma_formal -G N=6 -G M_MAX=1 fg_pkg.sv fg_cmpl_if.sv fg_slot_if.sv fg_dump_if.sv fg_export_if.sv fg_bulk_if.sv fg_record_if.sv fg_cfg_if.sv fg_axi_wr_if.sv fg_stat_if.sv fakeregfile_32x46.sv fakeregfile_64x64.sv fakeregfile_128x64.sv fakeregfile_model.sv fg_ram_1r1w_tile.sv fg_ram_1r1w.sv fg_dma_records.sv fg_dma_slot_addr.sv fg_dma_dump.sv fg_dma_export.sv fg_dma_wdata.sv fg_dma_writer.sv fg_dma_status.sv fg_dma.sv fg_dma_formal.sv
prep -top fg_dma_formal
# Dump and export bursts are left free: they may be issued at any time, which
# covers every way the bulk sources can share the write channels with records.
cutpoint w:u_dma.u_writer.bulk_valid w:u_dma.u_writer.bulk_addr w:u_dma.u_writer.bulk_len w:u_dma.u_writer.bulk_id w:u_dma.u_writer.bulk_hold w:u_dma.u_writer.bulk_hold_seq w:u_dma.u_records.note_valid w:u_dma.u_records.note_seq w:u_dma.u_records.note_flags w:u_dma.u_records.note_count w:u_dma.u_writer.bulk_data

[files]
$FG_RTL/pkg/fg_pkg.sv
$FG_RTL/if/fg_cmpl_if.sv
$FG_RTL/if/fg_slot_if.sv
$FG_RTL/if/fg_dump_if.sv
$FG_RTL/if/fg_export_if.sv
$FG_RTL/if/fg_bulk_if.sv
$FG_RTL/if/fg_record_if.sv
$FG_RTL/if/fg_cfg_if.sv
$FG_RTL/if/fg_axi_wr_if.sv
$FG_RTL/if/fg_stat_if.sv
$FG_RTL/common/fakeregfile_32x46.sv
$FG_RTL/common/fakeregfile_64x64.sv
$FG_RTL/common/fakeregfile_128x64.sv
$FG_RTL/common/fakeregfile_model.sv
$FG_RTL/common/fg_ram_1r1w_tile.sv
$FG_RTL/common/fg_ram_1r1w.sv
$FG_RTL/dma/fg_dma_records.sv
$FG_RTL/dma/fg_dma_slot_addr.sv
$FG_RTL/dma/fg_dma_dump.sv
$FG_RTL/dma/fg_dma_export.sv
$FG_RTL/dma/fg_dma_wdata.sv
$FG_RTL/dma/fg_dma_writer.sv
$FG_RTL/dma/fg_dma_status.sv
$FG_RTL/dma/fg_dma.sv
fg_dma_formal.sv
