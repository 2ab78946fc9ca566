// Assertions on the calibration pipeline and its arithmetic.
module fg_ingest_cal_chk
  import fg_pkg::*;
#(
  parameter int unsigned N       = 16,
  parameter int unsigned LATENCY = 7
) (
  input logic                                       clk_i,
  input logic                                       rst_ni,
  input logic                                       valid_i,
  input logic [    N-1:0][SAMPLE_W-1:0]             re_i,
  input logic [    N-1:0][SAMPLE_W-1:0]             im_i,
  input logic                                       apply_i,
  input logic [    N-1:0][  COEF_W-1:0]             set_real_i,
  input logic [    N-1:0][         1:0][COEF_W-1:0] coef,
  input logic                                       valid_o,
  input logic [    N-1:0][SAMPLE_W-1:0]             re_o,
  input logic [    N-1:0][SAMPLE_W-1:0]             im_o,
  input logic                                       saturated_o
);

  localparam int unsigned SPACING = 4;
  localparam longint SAMPLE_MAX = 32767;
  localparam longint SAMPLE_MIN = -32768;

  typedef struct packed {
    logic [N-1:0][SAMPLE_W-1:0] re;
    logic [N-1:0][SAMPLE_W-1:0] im;
    logic                       saturated;
  } result_t;

  function automatic longint rounded(input longint value);
    return (value + (longint'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;
  endfunction

  function automatic logic [SAMPLE_W-1:0] limit(input longint value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end
    if (value < SAMPLE_MIN) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic logic [N-1:0][COEF_W-1:0] real_parts(input logic [N-1:0][1:0][COEF_W-1:0] set);
    logic [N-1:0][COEF_W-1:0] parts;
    for (int n = 0; n < N; n++) begin
      parts[n] = set[n][0];
    end
    return parts;
  endfunction

  // Reference arithmetic on whole 64-bit values.
  function automatic result_t reference(input logic [N-1:0][SAMPLE_W-1:0] re,
                                        input logic [N-1:0][SAMPLE_W-1:0] im,
                                        input logic [N-1:0][1:0][COEF_W-1:0] set);
    result_t result;
    longint  i;
    longint  q;
    longint  cr;
    longint  ci;
    longint  real_part;
    longint  imag_part;
    result.saturated = 1'b0;
    for (int n = 0; n < N; n++) begin
      i            = longint'($signed(re[n]));
      q            = longint'($signed(im[n]));
      cr           = longint'($signed(set[n][0]));
      ci           = longint'($signed(set[n][1]));
      real_part    = rounded(i * cr - q * ci);
      imag_part    = rounded(i * ci + q * cr);
      result.re[n] = limit(real_part);
      result.im[n] = limit(imag_part);
      if (real_part > SAMPLE_MAX || real_part < SAMPLE_MIN || imag_part > SAMPLE_MAX
          || imag_part < SAMPLE_MIN) begin
        result.saturated = 1'b1;
      end
    end
    return result;
  endfunction

  // INPUT SPACING
  logic [2:0] quiet_q;  // clocks since the last beat, saturating

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= 3'(SPACING);
    end else if (valid_i) begin
      quiet_q <= 3'd1;
    end else if (quiet_q < 3'(SPACING)) begin
      quiet_q <= quiet_q + 3'd1;
    end
  end

  a_beat_spacing :
  assert property (@(posedge clk_i) !rst_ni || !valid_i || quiet_q >= 3'(SPACING));

  // COEFFICIENTS OVER THE FOUR PRODUCTS
  // The set may change only between beats, so the four products of one beat
  // always use the coefficients of the clock of the first.
  logic    [LATENCY-1:0]                           age_q;
  logic    [      N-1:0][SAMPLE_W-1:0]             re_q;
  logic    [      N-1:0][SAMPLE_W-1:0]             im_q;
  logic    [      N-1:0][         1:0][COEF_W-1:0] coef_q;
  result_t [LATENCY-1:0]                           expect_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= {age_q[LATENCY-2:0], valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      re_q <= re_i;
      im_q <= im_i;
    end
    if (age_q[0]) begin
      coef_q <= coef;
    end
    expect_q[0] <= reference(re_q, im_q, coef);
    for (int s = 1; s < LATENCY; s++) begin
      expect_q[s] <= expect_q[s-1];
    end
  end

  a_coef_stable :
  assert property (@(posedge clk_i) !rst_ni || !(|age_q[3:1]) || coef == coef_q);

  // The active set changes only in the clock after a start, to the set that
  // start applied.
  logic                                 running_q;  // out of reset in the previous clock
  logic                                 apply_q;
  logic [N-1:0][COEF_W-1:0]             set_q;
  logic [N-1:0][       1:0][COEF_W-1:0] held_q;

  always_ff @(posedge clk_i) begin
    running_q <= rst_ni;
    apply_q <= rst_ni & apply_i;
    set_q <= set_real_i;
    held_q <= coef;
  end

  a_coef_change :
  assert property (@(posedge clk_i) !rst_ni || !running_q || (apply_q ? real_parts(
    coef
  ) == set_q : coef == held_q));

  // OUTPUT
  a_latency :
  assert property (@(posedge clk_i) !rst_ni || valid_o == age_q[LATENCY-1]);

  // expect_q[s] was formed in the clock of the first product, one after the beat.
  a_result :
  assert property (@(posedge clk_i)
    !rst_ni || !valid_o
    || (re_o == expect_q[LATENCY-2].re && im_o == expect_q[LATENCY-2].im
        && saturated_o == expect_q[LATENCY-2].saturated));

endmodule

bind fg_ingest_cal fg_ingest_cal_chk #(
  .N      (N),
  .LATENCY(LATENCY)
) u_cal_chk (
  .clk_i      (clk_i),
  .rst_ni     (rst_ni),
  .valid_i    (valid_i),
  .re_i       (re_i),
  .im_i       (im_i),
  .apply_i    (apply_i),
  .set_real_i (set_real_i),
  .coef       (coef_i),
  .valid_o    (valid_o),
  .re_o       (re_o),
  .im_o       (im_o),
  .saturated_o(saturated_o)
);
