// Snapshot port, time counter and calibration.
module fg_ingest
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        s_axis_tvalid_i,
  input logic             [N*32-1:0] s_axis_tdata_i,
  input logic             [     1:0] s_axis_tuser_i,
  input logic                        pps_i,
        fg_time_if.dst               time_port,
        fg_cfg_if.reader             cfg,
        fg_snap_if.src               snap,
        fg_cal_if.src                cal,
        fg_beat_if.src               beat,
        fg_stat_if.ingest            stat
);

  // PIPELINE SHAPE
  localparam int unsigned PORT_STAGES = 1;
  localparam int unsigned HOLD_STAGES = 2;
  localparam int unsigned INNER_STAGES = PORT_STAGES + HOLD_STAGES;
  localparam int unsigned BEAT_SPACING = 4;
  localparam int unsigned HOLD_W = $clog2(BEAT_SPACING);

  localparam int unsigned LATE_CHECK_DEPTH = 3;

  // The dwell sequencer retires late descriptors three clocks after
  // snap.next_time moves, so a beat must stay inside at least that long.
  if (INGEST_LATENCY < LATE_CHECK_DEPTH + 1) begin : g_latency_check
    $error("fg_ingest: the pipeline is too short for the late check");
  end
  if (INGEST_LATENCY != INNER_STAGES + 1) begin : g_latency_match
    $error("fg_ingest: INGEST_LATENCY does not match the pipeline");
  end

  typedef struct packed {
    logic              valid;
    logic              gap;
    logic              overrange;
    logic              rate_drop;
    logic              time_load;
    logic [TIME_W-1:0] stamp;
  } tag_t;

  typedef logic [N-1:0][SAMPLE_W-1:0] lane_t;

  // BEAT SPACING
  logic [HOLD_W-1:0] hold_q;  // clocks until the next beat may be accepted
  logic              accept;
  logic              drop;

  assign accept = s_axis_tvalid_i & (hold_q == '0);
  assign drop   = s_axis_tvalid_i & (hold_q != '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (accept) begin
      hold_q <= HOLD_W'(BEAT_SPACING - 1);
    end else if (hold_q != '0) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // TIME COUNTER AND PPS LOAD
  logic              armed_q;
  logic              load;
  logic [TIME_W-1:0] counter_q;
  logic [TIME_W-1:0] counter_step;
  logic [TIME_W-1:0] pending_step;
  logic [TIME_W-1:0] stamp;
  logic [TIME_W-1:0] counter_d;

  // Both increments are formed ahead of the selection, so pps_i and the
  // beat valid only steer the final multiplexer.
  assign counter_step = counter_q + 1'b1;
  assign pending_step = time_port.pending + 1'b1;

  assign load = pps_i & armed_q;
  assign stamp = load ? time_port.pending : counter_q;

  always_comb begin
    if (load) begin
      counter_d = accept ? pending_step : time_port.pending;
    end else begin
      counter_d = accept ? counter_step : counter_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      armed_q   <= 1'b0;
      counter_q <= '0;
    end else begin
      armed_q   <= time_port.arm | (armed_q & ~pps_i & ~time_port.disarm);
      counter_q <= counter_d;
    end
  end

  // PORT STAGE
  tag_t  [INNER_STAGES-1:0] tag_q;
  lane_t [INNER_STAGES-1:0] re_q;
  lane_t [INNER_STAGES-1:0] im_q;
  tag_t                     port_tag;
  lane_t                    port_re;
  lane_t                    port_im;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      port_re[n] = s_axis_tdata_i[32*n+:SAMPLE_W];
      port_im[n] = s_axis_tdata_i[32*n+16+:SAMPLE_W];
    end
    port_tag.valid     = accept;
    port_tag.gap       = accept & s_axis_tuser_i[0];
    port_tag.overrange = accept & s_axis_tuser_i[1];
    port_tag.rate_drop = drop;
    port_tag.time_load = load;
    port_tag.stamp     = stamp;
  end

  // HOLD STAGES
  // These stages only keep each beat inside for the clocks the late check
  // needs. Calibration follows the output stage.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else begin
      tag_q[0] <= port_tag;
      for (int s = 1; s < INNER_STAGES; s++) begin
        tag_q[s] <= tag_q[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      re_q[0] <= port_re;
      im_q[0] <= port_im;
    end
    for (int s = 1; s < INNER_STAGES; s++) begin
      if (tag_q[s-1].valid) begin
        re_q[s] <= re_q[s-1];
        im_q[s] <= im_q[s-1];
      end
    end
  end

  // NEXT STAMP SEEN BY THE DWELL SEQUENCER
  // The oldest beat still inside the pipeline, or the counter when none is.
  logic [TIME_W-1:0] next_time_q;
  logic [TIME_W-1:0] next_time_d;

  always_comb begin
    next_time_d = counter_d;
    if (accept) begin
      next_time_d = stamp;
    end
    for (int s = 0; s + 1 < INNER_STAGES; s++) begin
      if (tag_q[s].valid) begin
        next_time_d = tag_q[s].stamp;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_time_q <= '0;
    end else begin
      next_time_q <= next_time_d;
    end
  end

  // OUTPUT STAGE
  tag_t  out_tag_q;
  lane_t out_re_q;
  lane_t out_im_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_tag_q <= '0;
    end else begin
      out_tag_q <= tag_q[INNER_STAGES-1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_q[INNER_STAGES-1].valid) begin
      out_re_q <= re_q[INNER_STAGES-1];
      out_im_q <= im_q[INNER_STAGES-1];
    end
  end

  assign snap.valid      = out_tag_q.valid;
  assign snap.re         = out_re_q;
  assign snap.im         = out_im_q;
  assign snap.time_stamp = out_tag_q.stamp;
  assign snap.gap        = out_tag_q.gap;
  assign snap.overrange  = out_tag_q.overrange;
  assign snap.next_time  = next_time_q;
  assign snap.rate_drop  = out_tag_q.rate_drop;
  assign snap.time_load  = out_tag_q.time_load;

  // CALIBRATION
  // A beat is calibrated from the clock it is presented, because only then is
  // it known whether a dwell starts on it. The sequencer announces the head's
  // start time and whether it can start, and the coefficients switch on the
  // presented beat whose stamp matches. Its first product takes the real parts
  // of cfg.next_set, and later products the set that cfg.active_set holds
  // from the next clock on.
  logic                     switch_now;
  logic                     claim_now;  // the start applies an armed commit
  logic [N-1:0][COEF_W-1:0] switch_real;

  assign switch_now = out_tag_q.valid & cal.start_ready & (out_tag_q.stamp == cal.start_time);
  assign claim_now  = switch_now & cfg.set_armed;

  always_comb begin
    for (int n = 0; n < N; n++) begin
      switch_real[n] = cfg.next_set.cal[n][0];
    end
  end

  fg_ingest_cal #(
    .N      (N),
    .LATENCY(CAL_LATENCY)
  ) u_cal (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .valid_i    (out_tag_q.valid),
    .re_i       (out_re_q),
    .im_i       (out_im_q),
    .apply_i    (switch_now),
    .set_real_i (switch_real),
    .coef_i     (cfg.active_set.cal[N-1:0]),
    .valid_o    (beat.valid),
    .re_o       (beat.re),
    .im_o       (beat.im),
    .saturated_o(beat.saturated)
  );

  // COUPLING LOAD MARK
  logic [CAL_LATENCY-1:0] claim_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[CAL_LATENCY-2:0], claim_now};
    end
  end

  assign beat.load = claim_q[CAL_LATENCY-1];

  assign time_port.armed = armed_q;
  assign time_port.now   = counter_q;
  assign stat.rate_drop  = out_tag_q.rate_drop;

endmodule
