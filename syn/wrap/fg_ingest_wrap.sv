// Synthesis top of the ingest with its interfaces as plain ports.
module fg_ingest_wrap
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic clk_i,
  input logic rst_ni,
  input logic s_axis_tvalid_i,
  input logic [N*32-1:0] s_axis_tdata_i,
  input logic [1:0] s_axis_tuser_i,
  input logic pps_i,
  // time_port
  input logic time_port_arm_i,
  input logic time_port_disarm_i,
  input logic [TIME_W-1:0] time_port_pending_i,
  output logic time_port_armed_o,
  output logic [TIME_W-1:0] time_port_now_o,
  // cfg
  input dwell_cfg_t cfg_next_set_i,
  input dwell_cfg_t cfg_active_set_i,
  input logic [PROFILES-1:0] cfg_next_profile_ok_i,
  input logic cfg_apply_i,
  input logic cfg_set_armed_i,
  input logic [31:0] cfg_cycle_i,
  input logic cfg_ring_enable_i,
  input logic [AXI_ADDR_W-1:0] cfg_ring_base_i,
  input logic [4:0] cfg_ring_log2_size_i,
  input logic [SEQ_W-1:0] cfg_ring_tail_i,
  input logic [AXI_ADDR_W-1:0] cfg_dump_base_i,
  input logic [31:0] cfg_dump_stride_i,
  // snap
  output logic snap_valid_o,
  output logic [N-1:0][SAMPLE_W-1:0] snap_re_o,
  output logic [N-1:0][SAMPLE_W-1:0] snap_im_o,
  output logic [TIME_W-1:0] snap_time_stamp_o,
  output logic snap_gap_o,
  output logic snap_overrange_o,
  output logic [TIME_W-1:0] snap_next_time_o,
  output logic snap_rate_drop_o,
  output logic snap_time_load_o,
  // cal
  input logic cal_start_ready_i,
  input logic [TIME_W-1:0] cal_start_time_i,
  // beat
  output logic beat_valid_o,
  output logic beat_load_o,
  output logic [N-1:0][SAMPLE_W-1:0] beat_re_o,
  output logic [N-1:0][SAMPLE_W-1:0] beat_im_o,
  output logic beat_saturated_o,
  // stat
  output logic stat_rate_drop_o
);

  // INTERFACES
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_snap_if #(.N(N)) snap ();
  fg_cal_if #(.N(N)) cal ();
  fg_beat_if #(.N(N)) beat ();
  fg_stat_if stat ();

  // PORTS
  assign time_port.arm = time_port_arm_i;
  assign time_port.disarm = time_port_disarm_i;
  assign time_port.pending = time_port_pending_i;
  assign time_port_armed_o = time_port.armed;
  assign time_port_now_o = time_port.now;

  assign cfg.next_set = cfg_next_set_i;
  assign cfg.active_set = cfg_active_set_i;
  assign cfg.next_profile_ok = cfg_next_profile_ok_i;
  assign cfg.apply = cfg_apply_i;
  assign cfg.set_armed = cfg_set_armed_i;
  assign cfg.cycle = cfg_cycle_i;
  assign cfg.ring_enable = cfg_ring_enable_i;
  assign cfg.ring_base = cfg_ring_base_i;
  assign cfg.ring_log2_size = cfg_ring_log2_size_i;
  assign cfg.ring_tail = cfg_ring_tail_i;
  assign cfg.dump_base = cfg_dump_base_i;
  assign cfg.dump_stride = cfg_dump_stride_i;

  assign snap_valid_o = snap.valid;
  assign snap_re_o = snap.re;
  assign snap_im_o = snap.im;
  assign snap_time_stamp_o = snap.time_stamp;
  assign snap_gap_o = snap.gap;
  assign snap_overrange_o = snap.overrange;
  assign snap_next_time_o = snap.next_time;
  assign snap_rate_drop_o = snap.rate_drop;
  assign snap_time_load_o = snap.time_load;

  assign cal.start_ready = cal_start_ready_i;
  assign cal.start_time = cal_start_time_i;

  assign beat_valid_o = beat.valid;
  assign beat_load_o = beat.load;
  assign beat_re_o = beat.re;
  assign beat_im_o = beat.im;
  assign beat_saturated_o = beat.saturated;

  assign stat_rate_drop_o = stat.rate_drop;

  // UNIT
  fg_ingest #(
    .N(N)
  ) u_ingest (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tdata_i(s_axis_tdata_i),
    .s_axis_tuser_i(s_axis_tuser_i),
    .pps_i(pps_i),
    .time_port(time_port),
    .cfg(cfg),
    .snap(snap),
    .cal(cal),
    .beat(beat),
    .stat(stat)
  );

endmodule
