// Reciprocal of a normalized divisor by restoring division, one quotient bit a clock.
module fg_polar_recip #(
    parameter int unsigned DIV_W = 33
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             start_i,
    input  logic [DIV_W-1:0] divisor_i,   // top bit set
    output logic [DIV_W-1:0] quotient_o,  // floor((2^(2 DIV_W - 1) - 1) / divisor)
    output logic             busy_o
);

  localparam int unsigned REM_W = DIV_W + 1;
  localparam int unsigned COUNT_W = $clog2(DIV_W + 1);

  logic [  DIV_W-1:0] divisor_q;
  logic [  REM_W-1:0] remainder_q;
  logic [  DIV_W-1:0] quotient_q;
  logic [COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(DIV_W);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // QUOTIENT STEP
  // The dividend is all ones, so its leading DIV_W - 1 bits seed the remainder and each step
  // shifts in a one.
  always_ff @(posedge clk_i) begin
    logic [REM_W-1:0] partial;
    if (start_i) begin
      divisor_q   <= divisor_i;
      remainder_q <= REM_W'({(DIV_W - 1) {1'b1}});
      quotient_q  <= '0;
    end else if (count_q != '0) begin
      partial = {remainder_q[REM_W-2:0], 1'b1};
      if (partial >= REM_W'(divisor_q)) begin
        remainder_q <= partial - REM_W'(divisor_q);
        quotient_q  <= {quotient_q[DIV_W-2:0], 1'b1};
      end else begin
        remainder_q <= partial;
        quotient_q  <= {quotient_q[DIV_W-2:0], 1'b0};
      end
    end
  end

  assign quotient_o = quotient_q;
  assign busy_o = count_q != '0;

  // The remainder stays below the divisor, so its top bit is never shifted out.
  logic unused_remainder;
  assign unused_remainder = remainder_q[REM_W-1];

endmodule
