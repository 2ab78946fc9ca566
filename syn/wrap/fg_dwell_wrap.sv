// Synthesis top of the dwell sequencer with its interfaces as plain ports.
module fg_dwell_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned M_MAX = 6
) (
  input logic clk_i,
  input logic rst_ni,
  // snap
  input logic snap_valid_i,
  input logic [N-1:0][SAMPLE_W-1:0] snap_re_i,
  input logic [N-1:0][SAMPLE_W-1:0] snap_im_i,
  input logic [TIME_W-1:0] snap_time_stamp_i,
  input logic snap_gap_i,
  input logic snap_overrange_i,
  input logic [TIME_W-1:0] snap_next_time_i,
  input logic snap_rate_drop_i,
  input logic snap_time_load_i,
  // push
  input logic push_valid_i,
  input desc_t push_desc_i,
  output logic push_resp_valid_o,
  output push_resp_e push_resp_o,
  output logic [SEQ_W-1:0] push_resp_seq_o,
  output logic [4:0] push_level_o,
  // slot
  output logic slot_alloc_o,
  input logic [SEQ_W-1:0] slot_next_seq_i,
  input logic slot_free_i,
  input logic [SLOT_W:0] slot_free_count_i,
  // cfg
  input dwell_cfg_t cfg_next_set_i,
  input dwell_cfg_t cfg_active_set_i,
  input logic [PROFILES-1:0] cfg_next_profile_ok_i,
  output logic cfg_apply_o,
  output logic [SEQ_W-1:0] cfg_start_seq_o,
  input logic cfg_set_armed_i,
  input logic [31:0] cfg_cycle_i,
  input logic cfg_ring_enable_i,
  input logic [AXI_ADDR_W-1:0] cfg_ring_base_i,
  input logic [4:0] cfg_ring_log2_size_i,
  input logic [SEQ_W-1:0] cfg_ring_tail_i,
  input logic [AXI_ADDR_W-1:0] cfg_dump_base_i,
  input logic [31:0] cfg_dump_stride_i,
  // cal
  output logic cal_start_ready_o,
  output logic [TIME_W-1:0] cal_start_time_o,
  input logic cal_valid_i,
  input logic [N-1:0][SAMPLE_W-1:0] cal_re_i,
  input logic [N-1:0][SAMPLE_W-1:0] cal_im_i,
  input logic cal_saturated_i,
  // take
  output logic take_valid_o,
  output logic [N-1:0][SAMPLE_W-1:0] take_re_o,
  output logic [N-1:0][SAMPLE_W-1:0] take_im_o,
  output logic take_first_o,
  output logic take_last_o,
  output logic take_bank_o,
  // closed
  output logic closed_valid_o,
  output ctx_t closed_ctx_o,
  // late
  output logic late_valid_o,
  input logic late_ready_i,
  output cmpl_kind_e late_kind_o,
  output record_t late_record_o,
  // stat
  output logic stat_dwell_active_o,
  output logic stat_late_event_o,
  output logic [4:0] stat_late_count_o,
  output logic stat_profile_event_o
);

  // INTERFACES
  fg_snap_if #(.N(N)) snap ();
  fg_push_if push ();
  fg_slot_if slot ();
  fg_cfg_if cfg ();
  fg_cal_if #(.N(N)) cal ();
  fg_take_if #(.N(N)) take ();
  fg_ctx_if closed ();
  fg_cmpl_if late ();
  fg_stat_if stat ();

  // PORTS
  assign snap.valid = snap_valid_i;
  assign snap.re = snap_re_i;
  assign snap.im = snap_im_i;
  assign snap.time_stamp = snap_time_stamp_i;
  assign snap.gap = snap_gap_i;
  assign snap.overrange = snap_overrange_i;
  assign snap.next_time = snap_next_time_i;
  assign snap.rate_drop = snap_rate_drop_i;
  assign snap.time_load = snap_time_load_i;

  assign push.valid = push_valid_i;
  assign push.desc = push_desc_i;
  assign push_resp_valid_o = push.resp_valid;
  assign push_resp_o = push.resp;
  assign push_resp_seq_o = push.resp_seq;
  assign push_level_o = push.level;

  assign slot_alloc_o = slot.alloc;
  assign slot.next_seq = slot_next_seq_i;
  assign slot.free = slot_free_i;
  assign slot.free_count = slot_free_count_i;

  assign cfg.next_set = cfg_next_set_i;
  assign cfg.active_set = cfg_active_set_i;
  assign cfg.next_profile_ok = cfg_next_profile_ok_i;
  assign cfg_apply_o = cfg.apply;
  assign cfg_start_seq_o = cfg.start_seq;
  assign cfg.set_armed = cfg_set_armed_i;
  assign cfg.cycle = cfg_cycle_i;
  assign cfg.ring_enable = cfg_ring_enable_i;
  assign cfg.ring_base = cfg_ring_base_i;
  assign cfg.ring_log2_size = cfg_ring_log2_size_i;
  assign cfg.ring_tail = cfg_ring_tail_i;
  assign cfg.dump_base = cfg_dump_base_i;
  assign cfg.dump_stride = cfg_dump_stride_i;

  assign cal_start_ready_o = cal.start_ready;
  assign cal_start_time_o = cal.start_time;
  assign cal.valid = cal_valid_i;
  assign cal.re = cal_re_i;
  assign cal.im = cal_im_i;
  assign cal.saturated = cal_saturated_i;

  assign take_valid_o = take.valid;
  assign take_re_o = take.re;
  assign take_im_o = take.im;
  assign take_first_o = take.first;
  assign take_last_o = take.last;
  assign take_bank_o = take.bank;

  assign closed_valid_o = closed.valid;
  assign closed_ctx_o = closed.ctx;

  assign late_valid_o = late.valid;
  assign late.ready = late_ready_i;
  assign late_kind_o = late.kind;
  assign late_record_o = late.record;

  assign stat_dwell_active_o = stat.dwell_active;
  assign stat_late_event_o = stat.late_event;
  assign stat_late_count_o = stat.late_count;
  assign stat_profile_event_o = stat.profile_event;

  // UNIT
  fg_dwell #(
    .N(N),
    .M_MAX(M_MAX)
  ) u_dwell (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .snap(snap),
    .push(push),
    .slot(slot),
    .cfg(cfg),
    .cal(cal),
    .take(take),
    .closed(closed),
    .late(late),
    .stat(stat)
  );

endmodule
