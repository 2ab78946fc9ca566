// Reciprocal of a normalized divisor by restoring division, one quotient bit a step.
module fg_recip #(
    parameter int unsigned DIV_W      = 33,
    parameter int unsigned QUOTIENT_W = DIV_W,
    parameter bit          ONES       = 1'b1,   // dividend of all ones, else a power of two
    parameter bit          HALVES     = 1'b0    // subtraction split in two, a step takes two clocks
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [     DIV_W-1:0] divisor_i,   // top bit set
    output logic [QUOTIENT_W-1:0] quotient_o,  // floor(dividend / divisor) mod 2^QUOTIENT_W
    output logic                  busy_o
);

  // The dividend has DIV_W - 1 + QUOTIENT_W bits: 2^that - 1 with ONES, 2^that without.
  localparam int unsigned REM_W = DIV_W + 1;
  localparam int unsigned LOW_W = REM_W / 2;
  localparam int unsigned HIGH_W = REM_W - LOW_W;
  localparam int unsigned CLOCKS = HALVES ? 2 * QUOTIENT_W : QUOTIENT_W;
  localparam int unsigned COUNT_W = $clog2(CLOCKS + 1);
  localparam logic [REM_W-1:0] SEED = ONES ? REM_W'({(DIV_W - 1) {1'b1}}) :
      REM_W'(1) << (DIV_W - 1);

  logic [     DIV_W-1:0] divisor_q;
  logic [     REM_W-1:0] remainder_q;
  logic [QUOTIENT_W-1:0] quotient_q;
  logic [   COUNT_W-1:0] count_q;
  logic [     REM_W-1:0] partial;
  logic                  step;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(CLOCKS);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // The remainder stays below the divisor, so its top bit is never shifted out.
  assign partial = {remainder_q[REM_W-2:0], ONES};
  assign step = count_q != '0;

  // QUOTIENT STEP
  if (HALVES) begin : g_halves
    // The low half of the difference is taken in the first clock and its borrow
    // ends the subtraction in the second.
    logic             half_q;
    logic [LOW_W-1:0] low_q;
    logic             borrow_low_q;
    logic [  LOW_W:0] low_difference;
    logic [ HIGH_W:0] high_difference;

    assign low_difference = {1'b0, partial[LOW_W-1:0]} - {1'b0, divisor_q[LOW_W-1:0]};
    assign high_difference = {1'b0, partial[REM_W-1:LOW_W]}
        - {2'b0, divisor_q[DIV_W-1:LOW_W]} - (HIGH_W + 1)'(borrow_low_q);

    always_ff @(posedge clk_i) begin
      if (start_i) begin
        divisor_q   <= divisor_i;
        remainder_q <= SEED;
        quotient_q  <= '0;
        half_q      <= 1'b0;
      end else if (step) begin
        half_q <= !half_q;
        if (!half_q) begin
          low_q        <= low_difference[LOW_W-1:0];
          borrow_low_q <= low_difference[LOW_W];
        end else if (!high_difference[HIGH_W]) begin
          remainder_q <= {high_difference[HIGH_W-1:0], low_q};
          quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b1};
        end else begin
          remainder_q <= partial;
          quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b0};
        end
      end
    end
  end else begin : g_whole
    always_ff @(posedge clk_i) begin
      if (start_i) begin
        divisor_q   <= divisor_i;
        remainder_q <= SEED;
        quotient_q  <= '0;
      end else if (step) begin
        if (partial >= REM_W'(divisor_q)) begin
          remainder_q <= partial - REM_W'(divisor_q);
          quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b1};
        end else begin
          remainder_q <= partial;
          quotient_q  <= {quotient_q[QUOTIENT_W-2:0], 1'b0};
        end
      end
    end
  end

  assign quotient_o = quotient_q;
  assign busy_o = step;

  logic unused_remainder;
  assign unused_remainder = remainder_q[REM_W-1];

endmodule
