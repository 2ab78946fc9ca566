// Latency, spacing, tag and known-value properties of the spectrum unit.
module fg_spec_chk
  import fg_pkg::*;
#(
    parameter int unsigned N       = 16,
    parameter int unsigned SPEC_II = 1,
    parameter int unsigned LATENCY = 31
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          steer_valid,
    input logic [    N/2-1:0][VEC_W-1:0] steer_c,
    input logic [    N/2-1:0][VEC_W-1:0] steer_s,
    input logic [ANGLE_W-1:0]            steer_az,
    input logic [ANGLE_W-1:0]            steer_el,
    input logic [ META_W-1:0]            steer_meta,
    input logic                          pval_valid,
    input logic [PCODE_W-1:0]            pval_pcode,
    input logic [ANGLE_W-1:0]            pval_az,
    input logic [ANGLE_W-1:0]            pval_el,
    input logic [ META_W-1:0]            pval_meta
);

  localparam int unsigned K = N / 2;
  localparam int unsigned TAG_W = 2 * ANGLE_W + META_W;
  localparam longint UNIT = longint'(1) << (2 * VEC_FRAC);
  localparam longint CIRCLE_LIMIT = longint'(1) << 19;  // c^2 + s^2 - 1 in 20 bits, 34 fraction bits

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
      valid_history_q <= LATENCY'({valid_history_q, steer_valid});
    end
  end

  always_ff @(posedge clk_i) begin
    tag_history_q[0] <= {steer_az, steer_el, steer_meta};
    for (int stage = 1; stage < LATENCY; stage++) begin
      tag_history_q[stage] <= tag_history_q[stage-1];
    end
  end

  // POINT SPACING
  if (SPEC_II > 1) begin : g_spacing
    assert property (@(posedge clk_i) disable iff (off)
                     steer_valid |=> !steer_valid [* (SPEC_II - 1)])
    else $error("grid points closer than %0d clocks", SPEC_II);

    assert property (@(posedge clk_i) disable iff (off)
                     pval_valid |=> !pval_valid [* (SPEC_II - 1)])
    else $error("spectrum values closer than %0d clocks", SPEC_II);
  end

  // FIXED LATENCY
  assert property (@(posedge clk_i) disable iff (off) pval_valid == valid_history_q[LATENCY-1])
  else $error("spectrum value not exactly %0d clocks after its point", LATENCY);

  // TAG PASSED ALONG
  assert property (@(posedge clk_i) disable iff (off)
                   pval_valid |-> {pval_az, pval_el, pval_meta} == tag_history_q[LATENCY-1])
  else $error("spectrum value tag differs from its point");

  // UNIT CIRCLE
  for (genvar element = 0; element < K; element++) begin : g_circle
    logic signed [VEC_W-1:0] c_value;
    logic signed [VEC_W-1:0] s_value;
    longint circle_error;

    assign c_value = steer_c[element];
    assign s_value = steer_s[element];
    assign circle_error = longint'(c_value) * longint'(c_value) + longint'(s_value) * longint'(s_value) - UNIT;

    assert property (@(posedge clk_i) disable iff (off)
                     steer_valid |-> circle_error >= -CIRCLE_LIMIT && circle_error < CIRCLE_LIMIT)
    else $error("c^2 + s^2 - 1 of element %0d outside 20 bits", element);
  end

  // KNOWN VALUES
  assert property (@(posedge clk_i) disable iff (off) !$isunknown(pval_valid))
  else $error("spectrum valid unknown");

  assert property (@(posedge clk_i) disable iff (off) pval_valid |-> !$isunknown(
      {pval_pcode, pval_az, pval_el, pval_meta}
  ))
  else $error("spectrum value unknown while valid");

endmodule

bind fg_spec fg_spec_chk #(
    .N      (N),
    .SPEC_II(SPEC_II),
    .LATENCY(LATENCY)
) u_spec_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .steer_valid(steer.valid),
    .steer_c    (steer.c),
    .steer_s    (steer.s),
    .steer_az   (steer.az),
    .steer_el   (steer.el),
    .steer_meta (steer.meta),
    .pval_valid (pval.valid),
    .pval_pcode (pval.pcode),
    .pval_az    (pval.az),
    .pval_el    (pval.el),
    .pval_meta  (pval.meta)
);
