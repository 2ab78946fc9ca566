// Assertions on the snapshot port, the time counter and the beat stream.
module fg_ingest_chk
  import fg_pkg::*;
#(
  parameter int unsigned LATENCY = 4
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              tvalid,
  input logic [       1:0] tuser,
  input logic              pps,
  input logic              arm,
  input logic              disarm,
  input logic [TIME_W-1:0] pending,
  input logic              armed,
  input logic [TIME_W-1:0] now,
  input logic              snap_valid,
  input logic [TIME_W-1:0] snap_stamp,
  input logic              snap_gap,
  input logic              snap_overrange,
  input logic [TIME_W-1:0] snap_next_time,
  input logic              snap_rate_drop,
  input logic              snap_time_load,
  input logic              cal_switch,
  input logic              cfg_apply,
  input logic              set_armed,
  input logic              beat_valid,
  input logic              beat_load
);

  localparam int unsigned SPACING = 4;

  // PORT RULES, MODELLED FROM THE INTERFACE
  logic [       2:0] quiet_q;  // clocks since the last accepted beat, saturating
  logic              model_armed_q;
  logic [TIME_W-1:0] model_counter_q;
  logic              model_accept;
  logic              model_load;
  logic [TIME_W-1:0] model_stamp;

  assign model_accept = tvalid && quiet_q >= 3'(SPACING);
  assign model_load   = pps && model_armed_q;
  assign model_stamp  = model_load ? pending : model_counter_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q         <= 3'(SPACING);
      model_armed_q   <= 1'b0;
      model_counter_q <= '0;
    end else begin
      if (model_accept) begin
        quiet_q <= 3'd1;
      end else if (quiet_q < 3'(SPACING)) begin
        quiet_q <= quiet_q + 3'd1;
      end
      model_armed_q   <= arm | (model_armed_q & ~pps & ~disarm);
      model_counter_q <= model_stamp + TIME_W'(model_accept);
    end
  end

  // EXPECTED OUTPUT, DELAYED BY THE INGEST LATENCY
  typedef struct packed {
    logic              valid;
    logic              gap;
    logic              overrange;
    logic              rate_drop;
    logic              time_load;
    logic [TIME_W-1:0] stamp;
  } expect_t;

  expect_t [LATENCY-1:0] expect_q;
  expect_t               expect_in;

  always_comb begin
    expect_in.valid     = model_accept;
    expect_in.gap       = model_accept & tuser[0];
    expect_in.overrange = model_accept & tuser[1];
    expect_in.rate_drop = tvalid & ~model_accept;
    expect_in.time_load = model_load;
    expect_in.stamp     = model_accept ? model_stamp : '0;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      expect_q <= '0;
    end else begin
      expect_q[0] <= expect_in;
      for (int s = 1; s < LATENCY; s++) begin
        expect_q[s] <= expect_q[s-1];
      end
    end
  end

  // STAMP SEQUENCE OF PRESENTED BEATS
  logic              seen_q;
  logic              load_since_q;
  logic [TIME_W-1:0] last_stamp_q;
  logic [       2:0] gap_q;  // clocks since the last presented beat, saturating

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seen_q       <= 1'b0;
      load_since_q <= 1'b0;
      last_stamp_q <= '0;
      gap_q        <= 3'(SPACING);
    end else begin
      if (snap_valid) begin
        seen_q       <= 1'b1;
        last_stamp_q <= snap_stamp;
        load_since_q <= 1'b0;
        gap_q        <= 3'd1;
      end else begin
        load_since_q <= load_since_q | snap_time_load;
        if (gap_q < 3'(SPACING)) begin
          gap_q <= gap_q + 3'd1;
        end
      end
    end
  end

  // PROOF PROPERTIES
  // Every accepted beat is presented once, after the latency, with its stamp.
  a_no_skip_no_double :
  assert property (@(posedge clk_i) !rst_ni || snap_valid == expect_q[LATENCY-1].valid);

  a_stamp_model :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid || snap_stamp == expect_q[LATENCY-1].stamp);

  a_stamp_step :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid || !seen_q || load_since_q || snap_time_load
    || snap_stamp == last_stamp_q + 1'b1);

  a_beat_spacing :
  assert property (@(posedge clk_i) !rst_ni || !snap_valid || gap_q >= 3'(SPACING));

  a_counter_model :
  assert property (@(posedge clk_i) !rst_ni || now == model_counter_q);

  a_armed_model :
  assert property (@(posedge clk_i) !rst_ni || armed == model_armed_q);

  // FLAGS AND EVENTS
  a_flags :
  assert property (@(posedge clk_i)
    !rst_ni || !snap_valid
    || (snap_gap == expect_q[LATENCY-1].gap && snap_overrange == expect_q[LATENCY-1].overrange));

  a_events :
  assert property (@(posedge clk_i)
    !rst_ni || (snap_rate_drop == expect_q[LATENCY-1].rate_drop
                && snap_time_load == expect_q[LATENCY-1].time_load));

  // A presented beat carries the stamp that snap.next_time showed one clock
  // earlier, so the late check always compares against the coming beat.
  logic [TIME_W-1:0] next_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_seen_q <= '0;
    end else begin
      next_seen_q <= snap_next_time;
    end
  end

  a_next_time :
  assert property (@(posedge clk_i) !rst_ni || !snap_valid || snap_stamp == next_seen_q);

  // COUPLING LOAD
  // The load mark rides on a calibrated beat and on nothing else.
  a_load_on_beat :
  assert property (@(posedge clk_i) !rst_ni || !beat_load || beat_valid);

`ifndef FORMAL
  // The calibration switches on the beat on which the sequencer starts a
  // dwell, and on no other. The ingest proof leaves the start free.
  a_switch_on_start :
  assert property (@(posedge clk_i) !rst_ni || cal_switch == cfg_apply);

  // A start that applies an armed commit marks its beat for the coupling
  // load when that beat leaves the calibration, and no other start does.
  logic [CAL_LATENCY-1:0] claim_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[CAL_LATENCY-2:0], cfg_apply & set_armed};
    end
  end

  a_load_after_claim :
  assert property (@(posedge clk_i) !rst_ni || beat_load == claim_q[CAL_LATENCY-1]);
`endif

endmodule

bind fg_ingest fg_ingest_chk #(
  .LATENCY(INGEST_LATENCY)
) u_ingest_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .tvalid        (s_axis_tvalid_i),
  .tuser         (s_axis_tuser_i),
  .pps           (pps_i),
  .arm           (time_port.arm),
  .disarm        (time_port.disarm),
  .pending       (time_port.pending),
  .armed         (time_port.armed),
  .now           (time_port.now),
  .snap_valid    (snap.valid),
  .snap_stamp    (snap.time_stamp),
  .snap_gap      (snap.gap),
  .snap_overrange(snap.overrange),
  .snap_next_time(snap.next_time),
  .snap_rate_drop(snap.rate_drop),
  .snap_time_load(snap.time_load),
  .cal_switch    (switch_now),
  .cfg_apply     (cfg.apply),
  .set_armed     (cfg.set_armed),
  .beat_valid    (beat.valid),
  .beat_load     (beat.load)
);
