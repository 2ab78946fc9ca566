// Proof harness for the snapshot ingest and its bound checker.
module fg_ingest_formal
  import fg_pkg::*;
#(
  parameter int unsigned N = 10
) (
  input logic                    clk_i,
  input logic                    rst_ni,
  input logic                    s_axis_tvalid_i,
  input logic       [  N*32-1:0] s_axis_tdata_i,
  input logic       [       1:0] s_axis_tuser_i,
  input logic                    pps_i,
  input logic                    arm_i,
  input logic                    disarm_i,
  input logic       [TIME_W-1:0] pending_i,
  input dwell_cfg_t              next_set_i,
  input dwell_cfg_t              active_set_i,
  input logic       [      31:0] cycle_i,
  input logic                    start_ready_i,
  input logic       [TIME_W-1:0] start_time_i,
  input logic                    set_armed_i
);

  // UNIT UNDER PROOF
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_snap_if #(.N(N)) snap ();
  fg_cal_if #(.N(N)) cal ();
  fg_beat_if #(.N(N)) beat ();
  fg_stat_if stat ();

  assign time_port.arm       = arm_i;
  assign time_port.disarm    = disarm_i;
  assign time_port.pending   = pending_i;

  assign cal.start_ready     = start_ready_i;
  assign cal.start_time      = start_time_i;

  assign cfg.next_set        = next_set_i;
  assign cfg.active_set      = active_set_i;
  assign cfg.next_profile_ok = '0;
  assign cfg.apply           = 1'b0;
  assign cfg.set_armed       = set_armed_i;
  assign cfg.cycle           = cycle_i;
  assign cfg.ring_enable     = 1'b0;
  assign cfg.ring_base       = '0;
  assign cfg.ring_log2_size  = '0;
  assign cfg.ring_tail       = '0;
  assign cfg.dump_base       = '0;
  assign cfg.dump_stride     = '0;

  fg_ingest #(
    .N(N)
  ) u_ingest (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .pps_i          (pps_i),
    .time_port      (time_port),
    .cfg            (cfg),
    .snap           (snap),
    .cal            (cal),
    .beat           (beat),
    .stat           (stat)
  );

  // RESET AT THE FIRST CLOCK
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // STRENGTHENING FOR INDUCTION
  // The checker's stamp-step rule looks back to the last presented beat
  // across any number of idle clocks. Induction closes once that beat's
  // stamp is tied to the next stamp the checker's own model will present.
  localparam int unsigned LATENCY = INGEST_LATENCY;

  logic              load_in_flight;
  logic [TIME_W-1:0] coming_stamp;

  always_comb begin
    load_in_flight = 1'b0;
    coming_stamp   = u_ingest.u_ingest_chk.model_counter_q;
    for (int s = 0; s < LATENCY; s++) begin
      load_in_flight = load_in_flight | u_ingest.u_ingest_chk.expect_q[s].time_load;
      if (u_ingest.u_ingest_chk.expect_q[s].valid) begin
        coming_stamp = u_ingest.u_ingest_chk.expect_q[s].stamp;
      end
    end
  end

  always_comb begin
    if (!first_q && rst_ni && u_ingest.u_ingest_chk.seen_q
        && !u_ingest.u_ingest_chk.load_since_q && !load_in_flight) begin
      a_coming_stamp : assert (coming_stamp == u_ingest.u_ingest_chk.last_stamp_q + 1'b1);
    end
  end

  // REACHABILITY
  logic [2:0] beats_q;  // accepted beats since reset, saturating
  logic       load_beat_q;  // a load met an accepted beat

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beats_q     <= '0;
      load_beat_q <= 1'b0;
    end else begin
      if (snap.valid && beats_q != '1) begin
        beats_q <= beats_q + 1'b1;
      end
      if (snap.valid && snap.time_load) begin
        load_beat_q <= 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      c_three_beats : cover (beats_q == 3'd3);
      c_load_with_beat : cover (load_beat_q && snap.valid);
      c_rate_drop : cover (snap.rate_drop && beats_q != '0);
    end
  end

endmodule
