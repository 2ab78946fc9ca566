// Per-channel complex calibration of every presented beat.
module fg_ingest_cal
  import fg_pkg::*;
#(
  parameter int unsigned N       = 16,
  parameter int unsigned LATENCY = 7
) (
  input logic clk_i,
  input logic rst_ni,
  input logic valid_i,
  input logic [N-1:0][SAMPLE_W-1:0] re_i,
  input logic [N-1:0][SAMPLE_W-1:0] im_i,
  input logic apply_i,
  input logic [N-1:0][COEF_W-1:0] set_real_i,  // real parts of the set a start applies
  input logic [N-1:0][1:0][COEF_W-1:0] coef_i,  // the set of the last start
  output logic valid_o,
  output logic [N-1:0][SAMPLE_W-1:0] re_o,
  output logic [N-1:0][SAMPLE_W-1:0] im_o,
  output logic saturated_o
);

  // Clock after the beat in which each step happens
  localparam int unsigned ISSUE_FIRST = 1;  // I cr, Q ci, I ci, Q cr on four clocks
  localparam int unsigned REAL_LOAD = ISSUE_FIRST + 2;
  localparam int unsigned REAL_SUB = REAL_LOAD + 1;
  localparam int unsigned REAL_ROUND = REAL_SUB + 1;
  localparam int unsigned IMAG_LOAD = REAL_SUB + 1;
  localparam int unsigned IMAG_ADD = IMAG_LOAD + 1;
  localparam int unsigned SCHEDULE = IMAG_ADD + 1;

  if (LATENCY != SCHEDULE) begin : g_latency_match
    $error("fg_ingest_cal: LATENCY does not match the product schedule");
  end

  // BEAT PIPELINE
  // age_q[k] marks a beat that entered k + 1 clocks ago. Beats are at least
  // four clocks apart, so the multiplier steps of two beats never meet.
  logic [LATENCY-1:0] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= {age_q[LATENCY-2:0], valid_i};
    end
  end

  // PRODUCT SCHEDULE
  // A step of clock c is driven by age_q[c-1]. The lanes register the
  // operands of a product, which are therefore selected one clock ahead.
  logic next_coef_imag;
  logic next_sample_imag;

  assign next_coef_imag   = age_q[ISSUE_FIRST-1] | age_q[ISSUE_FIRST];  // Q ci, I ci
  assign next_sample_imag = age_q[ISSUE_FIRST-1] | age_q[ISSUE_FIRST+1];  // Q ci, Q cr

  // LANES
  logic [N-1:0] saturated;

  for (genvar n = 0; n < N; n++) begin : g_lane
    fg_ingest_cal_lane u_lane (
      .clk_i             (clk_i),
      .load_i            (valid_i),
      .re_i              (re_i[n]),
      .im_i              (im_i[n]),
      .coef_i            (coef_i[n]),
      .apply_i           (apply_i),
      .set_real_i        (set_real_i[n]),
      .next_coef_imag_i  (next_coef_imag),
      .next_sample_imag_i(next_sample_imag),
      .real_load_i       (age_q[REAL_LOAD-1]),
      .real_sub_i        (age_q[REAL_SUB-1]),
      .real_round_i      (age_q[REAL_ROUND-1]),
      .imag_load_i       (age_q[IMAG_LOAD-1]),
      .imag_add_i        (age_q[IMAG_ADD-1]),
      .re_o              (re_o[n]),
      .im_o              (im_o[n]),
      .saturated_o       (saturated[n])
    );
  end

  assign valid_o     = age_q[LATENCY-1];
  assign saturated_o = |saturated;

endmodule
