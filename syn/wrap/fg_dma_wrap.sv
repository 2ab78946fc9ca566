// Synthesis top of the record writer with its interfaces as plain ports.
module fg_dma_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned M_MAX = 6
) (
  input logic clk_i,
  input logic rst_ni,
  output logic res_strobe_o,
  output logic [ID_W-1:0] res_dwell_id_o,
  output logic res_error_o,
  // slot
  input logic slot_alloc_i,
  output logic [SEQ_W-1:0] slot_next_seq_o,
  output logic slot_free_o,
  output logic [SLOT_W:0] slot_free_count_o,
  // result
  input logic result_valid_i,
  output logic result_ready_o,
  input cmpl_kind_e result_kind_i,
  input record_t result_record_i,
  // late
  input logic late_valid_i,
  output logic late_ready_o,
  input cmpl_kind_e late_kind_i,
  input record_t late_record_i,
  // overrun_a
  input logic overrun_a_valid_i,
  output logic overrun_a_ready_o,
  input cmpl_kind_e overrun_a_kind_i,
  input record_t overrun_a_record_i,
  // overrun_b
  input logic overrun_b_valid_i,
  output logic overrun_b_ready_o,
  input cmpl_kind_e overrun_b_kind_i,
  input record_t overrun_b_record_i,
  // dump
  input logic dump_start_i,
  input logic dump_request_i,
  input logic [SEQ_W-1:0] dump_seq_i,
  input logic [ID_W-1:0] dump_dwell_id_i,
  input logic dump_valid_i,
  input logic [PCODE_W-1:0] dump_code_i,
  input logic dump_last_i,
  // cov_export
  input logic cov_export_ahead_i,
  input logic [SEQ_W-1:0] cov_export_ahead_seq_i,
  input logic cov_export_ahead_request_i,
  input logic cov_export_take_i,
  input logic cov_export_header_valid_i,
  input logic [SEQ_W-1:0] cov_export_seq_i,
  input logic [ID_W-1:0] cov_export_dwell_id_i,
  input logic [FLAG_W-1:0] cov_export_flags_i,
  input logic [EXP_W-1:0] cov_export_exponent_i,
  input logic [LEN_W-1:0] cov_export_snapshots_i,
  input logic [TIME_W-1:0] cov_export_start_time_i,
  input logic [TIME_W-1:0] cov_export_end_time_i,
  input logic cov_export_entry_valid_i,
  input logic [ACC_W-1:0] cov_export_entry_i,
  input logic cov_export_entry_last_i,
  // cfg
  input dwell_cfg_t cfg_next_set_i,
  input dwell_cfg_t cfg_active_set_i,
  input logic [PROFILES-1:0] cfg_next_profile_ok_i,
  input logic cfg_apply_i,
  input logic [31:0] cfg_cycle_i,
  input logic cfg_ring_enable_i,
  input logic [AXI_ADDR_W-1:0] cfg_ring_base_i,
  input logic [4:0] cfg_ring_log2_size_i,
  input logic [SEQ_W-1:0] cfg_ring_tail_i,
  input logic [AXI_ADDR_W-1:0] cfg_dump_base_i,
  input logic [31:0] cfg_dump_stride_i,
  input logic [AXI_ADDR_W-1:0] cfg_export_base_i,
  input logic [31:0] cfg_export_stride_i,
  // axi
  output logic axi_awvalid_o,
  input logic axi_awready_i,
  output logic [AXI_ADDR_W-1:0] axi_awaddr_o,
  output logic [7:0] axi_awlen_o,
  output logic [2:0] axi_awsize_o,
  output logic [1:0] axi_awburst_o,
  output logic [3:0] axi_awcache_o,
  output logic [2:0] axi_awprot_o,
  output logic axi_wvalid_o,
  input logic axi_wready_i,
  output logic [AXI_DATA_W-1:0] axi_wdata_o,
  output logic [AXI_STRB_W-1:0] axi_wstrb_o,
  output logic axi_wlast_o,
  input logic axi_bvalid_i,
  output logic axi_bready_o,
  input logic [1:0] axi_bresp_i,
  // stat
  output logic stat_overrun_event_o,
  output logic stat_commit_o,
  output logic [31:0] stat_latency_o,
  output logic stat_latency_valid_o,
  output logic [SEQ_W-1:0] stat_ring_head_o,
  output logic [SEQ_W-1:0] stat_ring_issue_o,
  output logic [SLOT_W:0] stat_slots_free_o,
  output logic stat_bus_error_o,
  output logic [1:0] stat_bus_resp_o,
  output logic [AXI_ADDR_W-1:0] stat_bus_addr_o,
  output logic [ID_W-1:0] stat_bus_id_o,
  output logic stat_export_skip_o
);

  // INTERFACES
  fg_slot_if slot ();
  fg_cmpl_if result ();
  fg_cmpl_if late ();
  fg_cmpl_if overrun_a ();
  fg_cmpl_if overrun_b ();
  fg_dump_if dump ();
  fg_export_if cov_export ();
  fg_cfg_if cfg ();
  fg_axi_wr_if axi ();
  fg_stat_if stat ();

  // PORTS
  assign slot.alloc = slot_alloc_i;
  assign slot_next_seq_o = slot.next_seq;
  assign slot_free_o = slot.free;
  assign slot_free_count_o = slot.free_count;

  assign result.valid = result_valid_i;
  assign result_ready_o = result.ready;
  assign result.kind = result_kind_i;
  assign result.record = result_record_i;

  assign late.valid = late_valid_i;
  assign late_ready_o = late.ready;
  assign late.kind = late_kind_i;
  assign late.record = late_record_i;

  assign overrun_a.valid = overrun_a_valid_i;
  assign overrun_a_ready_o = overrun_a.ready;
  assign overrun_a.kind = overrun_a_kind_i;
  assign overrun_a.record = overrun_a_record_i;

  assign overrun_b.valid = overrun_b_valid_i;
  assign overrun_b_ready_o = overrun_b.ready;
  assign overrun_b.kind = overrun_b_kind_i;
  assign overrun_b.record = overrun_b_record_i;

  assign dump.start = dump_start_i;
  assign dump.request = dump_request_i;
  assign dump.seq = dump_seq_i;
  assign dump.dwell_id = dump_dwell_id_i;
  assign dump.valid = dump_valid_i;
  assign dump.code = dump_code_i;
  assign dump.last = dump_last_i;

  assign cov_export.ahead = cov_export_ahead_i;
  assign cov_export.ahead_seq = cov_export_ahead_seq_i;
  assign cov_export.ahead_request = cov_export_ahead_request_i;
  assign cov_export.take = cov_export_take_i;
  assign cov_export.header_valid = cov_export_header_valid_i;
  assign cov_export.seq = cov_export_seq_i;
  assign cov_export.dwell_id = cov_export_dwell_id_i;
  assign cov_export.flags = cov_export_flags_i;
  assign cov_export.exponent = cov_export_exponent_i;
  assign cov_export.snapshots = cov_export_snapshots_i;
  assign cov_export.start_time = cov_export_start_time_i;
  assign cov_export.end_time = cov_export_end_time_i;
  assign cov_export.entry_valid = cov_export_entry_valid_i;
  assign cov_export.entry = cov_export_entry_i;
  assign cov_export.entry_last = cov_export_entry_last_i;

  assign cfg.next_set = cfg_next_set_i;
  assign cfg.active_set = cfg_active_set_i;
  assign cfg.next_profile_ok = cfg_next_profile_ok_i;
  assign cfg.apply = cfg_apply_i;
  assign cfg.cycle = cfg_cycle_i;
  assign cfg.ring_enable = cfg_ring_enable_i;
  assign cfg.ring_base = cfg_ring_base_i;
  assign cfg.ring_log2_size = cfg_ring_log2_size_i;
  assign cfg.ring_tail = cfg_ring_tail_i;
  assign cfg.dump_base = cfg_dump_base_i;
  assign cfg.dump_stride = cfg_dump_stride_i;
  assign cfg.export_base = cfg_export_base_i;
  assign cfg.export_stride = cfg_export_stride_i;

  assign axi_awvalid_o = axi.awvalid;
  assign axi.awready = axi_awready_i;
  assign axi_awaddr_o = axi.awaddr;
  assign axi_awlen_o = axi.awlen;
  assign axi_awsize_o = axi.awsize;
  assign axi_awburst_o = axi.awburst;
  assign axi_awcache_o = axi.awcache;
  assign axi_awprot_o = axi.awprot;
  assign axi_wvalid_o = axi.wvalid;
  assign axi.wready = axi_wready_i;
  assign axi_wdata_o = axi.wdata;
  assign axi_wstrb_o = axi.wstrb;
  assign axi_wlast_o = axi.wlast;
  assign axi.bvalid = axi_bvalid_i;
  assign axi_bready_o = axi.bready;
  assign axi.bresp = axi_bresp_i;

  assign stat_overrun_event_o = stat.overrun_event;
  assign stat_commit_o = stat.commit;
  assign stat_latency_o = stat.latency;
  assign stat_latency_valid_o = stat.latency_valid;
  assign stat_ring_head_o = stat.ring_head;
  assign stat_ring_issue_o = stat.ring_issue;
  assign stat_slots_free_o = stat.slots_free;
  assign stat_bus_error_o = stat.bus_error;
  assign stat_bus_resp_o = stat.bus_resp;
  assign stat_bus_addr_o = stat.bus_addr;
  assign stat_bus_id_o = stat.bus_id;
  assign stat_export_skip_o = stat.export_skip;

  // UNIT
  fg_dma #(
    .N(N),
    .M_MAX(M_MAX)
  ) u_dma (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .res_strobe_o(res_strobe_o),
    .res_dwell_id_o(res_dwell_id_o),
    .res_error_o(res_error_o),
    .slot(slot),
    .result(result),
    .late(late),
    .overrun_a(overrun_a),
    .overrun_b(overrun_b),
    .dump(dump),
    .cov_export(cov_export),
    .cfg(cfg),
    .axi(axi),
    .stat(stat)
  );

endmodule
