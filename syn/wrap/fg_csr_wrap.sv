// Synthesis top of the register block with its interfaces as plain ports.
module fg_csr_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned M_MAX = 6,
  parameter int unsigned RECENTRE_ALONG_RESET = 63,  // the large build's reset sizes
  parameter int unsigned RECENTRE_ACROSS_RESET = 7
) (
  input logic clk_i,
  input logic rst_ni,
  output logic irq_o,
  // axil
  input logic axil_awvalid_i,
  output logic axil_awready_o,
  input logic [AXIL_ADDR_W-1:0] axil_awaddr_i,
  input logic axil_wvalid_i,
  output logic axil_wready_o,
  input logic [AXIL_DATA_W-1:0] axil_wdata_i,
  input logic [3:0] axil_wstrb_i,
  output logic axil_bvalid_o,
  input logic axil_bready_i,
  output logic [1:0] axil_bresp_o,
  input logic axil_arvalid_i,
  output logic axil_arready_o,
  input logic [AXIL_ADDR_W-1:0] axil_araddr_i,
  output logic axil_rvalid_o,
  input logic axil_rready_i,
  output logic [AXIL_DATA_W-1:0] axil_rdata_o,
  output logic [1:0] axil_rresp_o,
  // push
  output logic push_valid_o,
  output desc_t push_desc_o,
  input logic push_resp_valid_i,
  input push_resp_e push_resp_i,
  input logic [SEQ_W-1:0] push_resp_seq_i,
  input logic [4:0] push_level_i,
  // time_port
  output logic time_port_arm_o,
  output logic time_port_disarm_o,
  output logic [TIME_W-1:0] time_port_pending_o,
  input logic time_port_armed_i,
  input logic [TIME_W-1:0] time_port_now_i,
  // cfg
  output dwell_cfg_t cfg_next_set_o,
  output dwell_cfg_t cfg_active_set_o,
  output logic [PROFILES-1:0] cfg_next_profile_ok_o,
  input logic cfg_apply_i,
  input logic [SEQ_W-1:0] cfg_start_seq_i,
  output logic cfg_set_armed_o,
  output logic [31:0] cfg_cycle_o,
  output logic cfg_ring_enable_o,
  output logic [AXI_ADDR_W-1:0] cfg_ring_base_o,
  output logic [4:0] cfg_ring_log2_size_o,
  output logic [SEQ_W-1:0] cfg_ring_tail_o,
  output logic [AXI_ADDR_W-1:0] cfg_dump_base_o,
  output logic [31:0] cfg_dump_stride_o,
  output logic [AXI_ADDR_W-1:0] cfg_export_base_o,
  output logic [31:0] cfg_export_stride_o,
  // couple
  output logic couple_write_o,
  output logic [COUPLE_INDEX_W-1:0] couple_write_index_o,
  output logic couple_write_imag_o,
  output logic [COEF_W-1:0] couple_write_data_o,
  output logic [2:0] couple_write_strb_o,
  output logic couple_read_o,
  output logic [COUPLE_INDEX_W-1:0] couple_read_index_o,
  output logic couple_read_imag_o,
  input logic [COEF_W-1:0] couple_read_data_i,
  input logic couple_loaded_i,
  // stat
  input logic stat_dwell_active_i,
  input logic stat_late_event_i,
  input logic [4:0] stat_late_count_i,
  input logic stat_profile_event_i,
  input logic stat_rate_drop_i,
  input logic stat_stage_a_busy_i,
  input logic stat_stage_b_busy_i,
  input logic stat_overrun_event_i,
  input logic stat_commit_i,
  input logic [31:0] stat_latency_i,
  input logic stat_latency_valid_i,
  input logic [SEQ_W-1:0] stat_ring_head_i,
  input logic [SEQ_W-1:0] stat_ring_issue_i,
  input logic [SLOT_W:0] stat_slots_free_i,
  input logic stat_bus_error_i,
  input logic [1:0] stat_bus_resp_i,
  input logic [AXI_ADDR_W-1:0] stat_bus_addr_i,
  input logic [ID_W-1:0] stat_bus_id_i,
  input logic stat_export_skip_i
);

  // INTERFACES
  fg_axil_if axil ();
  fg_push_if push ();
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_couple_if couple ();
  fg_stat_if stat ();

  // PORTS
  assign axil.awvalid = axil_awvalid_i;
  assign axil_awready_o = axil.awready;
  assign axil.awaddr = axil_awaddr_i;
  assign axil.wvalid = axil_wvalid_i;
  assign axil_wready_o = axil.wready;
  assign axil.wdata = axil_wdata_i;
  assign axil.wstrb = axil_wstrb_i;
  assign axil_bvalid_o = axil.bvalid;
  assign axil.bready = axil_bready_i;
  assign axil_bresp_o = axil.bresp;
  assign axil.arvalid = axil_arvalid_i;
  assign axil_arready_o = axil.arready;
  assign axil.araddr = axil_araddr_i;
  assign axil_rvalid_o = axil.rvalid;
  assign axil.rready = axil_rready_i;
  assign axil_rdata_o = axil.rdata;
  assign axil_rresp_o = axil.rresp;

  assign push_valid_o = push.valid;
  assign push_desc_o = push.desc;
  assign push.resp_valid = push_resp_valid_i;
  assign push.resp = push_resp_i;
  assign push.resp_seq = push_resp_seq_i;
  assign push.level = push_level_i;

  assign time_port_arm_o = time_port.arm;
  assign time_port_disarm_o = time_port.disarm;
  assign time_port_pending_o = time_port.pending;
  assign time_port.armed = time_port_armed_i;
  assign time_port.now = time_port_now_i;

  assign cfg_next_set_o = cfg.next_set;
  assign cfg_active_set_o = cfg.active_set;
  assign cfg_next_profile_ok_o = cfg.next_profile_ok;
  assign cfg.apply = cfg_apply_i;
  assign cfg.start_seq = cfg_start_seq_i;
  assign cfg_set_armed_o = cfg.set_armed;
  assign cfg_cycle_o = cfg.cycle;
  assign cfg_ring_enable_o = cfg.ring_enable;
  assign cfg_ring_base_o = cfg.ring_base;
  assign cfg_ring_log2_size_o = cfg.ring_log2_size;
  assign cfg_ring_tail_o = cfg.ring_tail;
  assign cfg_dump_base_o = cfg.dump_base;
  assign cfg_dump_stride_o = cfg.dump_stride;
  assign cfg_export_base_o = cfg.export_base;
  assign cfg_export_stride_o = cfg.export_stride;

  assign couple_write_o = couple.write;
  assign couple_write_index_o = couple.write_index;
  assign couple_write_imag_o = couple.write_imag;
  assign couple_write_data_o = couple.write_data;
  assign couple_write_strb_o = couple.write_strb;
  assign couple_read_o = couple.read;
  assign couple_read_index_o = couple.read_index;
  assign couple_read_imag_o = couple.read_imag;
  assign couple.read_data = couple_read_data_i;
  assign couple.loaded = couple_loaded_i;

  assign stat.dwell_active = stat_dwell_active_i;
  assign stat.late_event = stat_late_event_i;
  assign stat.late_count = stat_late_count_i;
  assign stat.profile_event = stat_profile_event_i;
  assign stat.rate_drop = stat_rate_drop_i;
  assign stat.stage_a_busy = stat_stage_a_busy_i;
  assign stat.stage_b_busy = stat_stage_b_busy_i;
  assign stat.overrun_event = stat_overrun_event_i;
  assign stat.commit = stat_commit_i;
  assign stat.latency = stat_latency_i;
  assign stat.latency_valid = stat_latency_valid_i;
  assign stat.ring_head = stat_ring_head_i;
  assign stat.ring_issue = stat_ring_issue_i;
  assign stat.slots_free = stat_slots_free_i;
  assign stat.bus_error = stat_bus_error_i;
  assign stat.bus_resp = stat_bus_resp_i;
  assign stat.bus_addr = stat_bus_addr_i;
  assign stat.bus_id = stat_bus_id_i;
  assign stat.export_skip = stat_export_skip_i;

  // UNIT
  fg_csr #(
    .N(N),
    .M_MAX(M_MAX),
    .RECENTRE_ALONG_RESET(RECENTRE_ALONG_RESET),
    .RECENTRE_ACROSS_RESET(RECENTRE_ACROSS_RESET)
  ) u_csr (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .irq_o(irq_o),
    .axil(axil),
    .push(push),
    .time_port(time_port),
    .cfg(cfg),
    .couple(couple),
    .stat(stat)
  );

endmodule
