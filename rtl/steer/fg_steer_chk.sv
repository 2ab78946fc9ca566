// Latency, tag and known-value properties of the steering unit.
module fg_steer_chk
  import fg_pkg::*;
#(
    parameter int unsigned N       = 16,
    parameter int unsigned LATENCY = 32
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          point_valid,
    input logic [ANGLE_W-1:0]            point_az,
    input logic [ANGLE_W-1:0]            point_el,
    input logic [ META_W-1:0]            point_meta,
    input logic                          steer_valid,
    input logic [    N/2-1:0][VEC_W-1:0] steer_c,
    input logic [    N/2-1:0][VEC_W-1:0] steer_s,
    input logic [ANGLE_W-1:0]            steer_az,
    input logic [ANGLE_W-1:0]            steer_el,
    input logic [ META_W-1:0]            steer_meta
);

  localparam int unsigned TAG_W = 2 * ANGLE_W + META_W;
  localparam logic [VEC_W-1:0] MOST_NEGATIVE = {1'b1, {(VEC_W - 1) {1'b0}}};

  logic [LATENCY-1:0] valid_history_q;
  logic [TAG_W-1:0] tag_history_q[LATENCY];

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  // POINT HISTORY
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_history_q <= '0;
    end else begin
      valid_history_q <= LATENCY'({valid_history_q, point_valid});
    end
  end

  always_ff @(posedge clk_i) begin
    tag_history_q[0] <= {point_az, point_el, point_meta};
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_history_q[stage] <= tag_history_q[stage-1];
    end
  end

  // INPUT RANGE
  assert property (@(posedge clk_i) disable iff (off) point_valid |->
                   point_az < ANGLE_W'(FULL_CIRCLE) && point_el <= ANGLE_W'(9000))
  else $error("grid point outside the angle range");

  // FIXED LATENCY
  assert property (@(posedge clk_i) disable iff (off) steer_valid == valid_history_q[LATENCY-1])
  else $error("steering output not exactly %0d clocks after its point", LATENCY);

  // TAG PASSED ALONG
  assert property (@(posedge clk_i) disable iff (off)
                   steer_valid |-> {steer_az, steer_el, steer_meta} == tag_history_q[LATENCY-1])
  else $error("steering output tag differs from its point");

  // KNOWN VALUES
  assert property (@(posedge clk_i) disable iff (off) !$isunknown(steer_valid))
  else $error("steering valid unknown");

  assert property (@(posedge clk_i) disable iff (off) steer_valid |-> !$isunknown(
      {steer_c, steer_s, steer_az, steer_el, steer_meta}
  ))
  else $error("steering output unknown while valid");

  // SATURATION LIMIT
  for (genvar element = 0; element < N / 2; element++) begin : g_element
    assert property (@(posedge clk_i) disable iff (off) steer_valid |->
                     steer_c[element] != MOST_NEGATIVE && steer_s[element] != MOST_NEGATIVE)
    else $error("steering value outside the saturation limit");
  end

endmodule

bind fg_steer fg_steer_chk #(
    .N      (N),
    .LATENCY(LATENCY)
) u_steer_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .point_valid(point.valid),
    .point_az   (point.az),
    .point_el   (point.el),
    .point_meta (point.meta),
    .steer_valid(steer.valid),
    .steer_c    (steer.c),
    .steer_s    (steer.s),
    .steer_az   (steer.az),
    .steer_el   (steer.el),
    .steer_meta (steer.meta)
);
