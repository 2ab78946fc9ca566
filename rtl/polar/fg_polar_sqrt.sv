// Square root by restoring steps, one result bit a clock.
module fg_polar_sqrt #(
    parameter int unsigned ROOT_W = 28
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                start_i,
    input  logic [2*ROOT_W-1:0] value_i,
    output logic [  ROOT_W-1:0] root_o,   // floor(sqrt(value)), ROOT_W clocks after start
    output logic                busy_o
);

  localparam int unsigned REM_W = ROOT_W + 2;
  localparam int unsigned COUNT_W = $clog2(ROOT_W + 1);

  logic [2*ROOT_W-1:0] radicand_q;
  logic [   REM_W-1:0] remainder_q;
  logic [  ROOT_W-1:0] root_q;
  logic [ COUNT_W-1:0] count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (start_i) begin
      count_q <= COUNT_W'(ROOT_W);
    end else if (count_q != '0) begin
      count_q <= count_q - 1'b1;
    end
  end

  // ROOT STEP
  always_ff @(posedge clk_i) begin
    logic [REM_W-1:0] partial;
    logic [REM_W-1:0] trial;
    if (start_i) begin
      radicand_q  <= value_i;
      remainder_q <= '0;
      root_q      <= '0;
    end else if (count_q != '0) begin
      partial = {remainder_q[REM_W-3:0], radicand_q[2*ROOT_W-1-:2]};
      trial   = {root_q, 2'b01};
      radicand_q <= radicand_q << 2;
      if (partial >= trial) begin
        remainder_q <= partial - trial;
        root_q      <= {root_q[ROOT_W-2:0], 1'b1};
      end else begin
        remainder_q <= partial;
        root_q      <= {root_q[ROOT_W-2:0], 1'b0};
      end
    end
  end

  assign root_o = root_q;
  assign busy_o = count_q != '0;

  // The remainder never exceeds twice the root, so its top bits are never shifted out.
  logic unused_remainder;
  assign unused_remainder = ^remainder_q[REM_W-1:REM_W-2];

endmodule
