// Signed product of up to 44-bit operands from 17-bit digits, truncated by DROP bits.
module fg_spec_mul_wide
  import fg_pkg::*;
#(
    parameter int unsigned A_W      = 35,
    parameter int unsigned B_W      = 35,
    parameter int unsigned DROP     = 0,
    parameter bit          SQUARE   = 1'b0,
    parameter int unsigned SINGLE_W = SPEC_SINGLE_W  // widest operand left whole
) (
    input  logic                           clk_i,
    input  logic signed [         A_W-1:0] a_i,
    input  logic signed [         B_W-1:0] b_i,
    output logic signed [A_W+B_W-DROP-1:0] p_o
);

  localparam int unsigned DIGIT_W = 17;
  localparam bit A_SPLIT = A_W > SINGLE_W;
  localparam bit B_SPLIT = B_W > SINGLE_W || (SQUARE && A_SPLIT);
  localparam int unsigned P_W = A_W + B_W - DROP;

  if (!A_SPLIT && !B_SPLIT) begin : g_single

    logic signed [A_W+B_W-1:0] full;

    fg_spec_mul #(
        .A_W(A_W),
        .B_W(B_W)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (a_i),
        .b_i  (SQUARE ? B_W'(a_i) : b_i),
        .p_o  (full)
    );

    assign p_o = full[A_W+B_W-1:DROP];

    if (DROP > 0) begin : g_dropped
      logic unused_low;
      assign unused_low = ^full[DROP-1:0];
    end

  end else begin : g_split

    localparam int unsigned A_TOP_W = A_SPLIT ? A_W - DIGIT_W : A_W;
    localparam int unsigned B_TOP_W = B_SPLIT ? B_W - DIGIT_W : B_W;
    localparam int unsigned TOP_SHIFT = DIGIT_W * (int'(A_SPLIT) + int'(B_SPLIT));
    localparam int unsigned FULL_W = A_W + B_W + 2;
    localparam int unsigned TT_W = A_TOP_W + B_TOP_W;
    localparam int unsigned LT_W = DIGIT_W + 1 + B_TOP_W;
    localparam int unsigned TL_W = A_TOP_W + DIGIT_W + 1;
    localparam int unsigned LL_W = 2 * DIGIT_W + 2;

    logic signed [A_TOP_W-1:0] a_top;
    logic signed [B_TOP_W-1:0] b_top;
    logic signed [  DIGIT_W:0] a_low;
    logic signed [  DIGIT_W:0] b_low;
    logic signed [   TT_W-1:0] top_top;
    logic signed [ FULL_W-1:0] first_d;  // low-by-top digit product, or the only low product
    logic signed [ FULL_W-1:0] second_d;  // top-by-low digit product of a cross product
    logic signed [ FULL_W-1:0] bottom_d;
    logic signed [ FULL_W-1:0] top_full;
    logic signed [ FULL_W-1:0] first_full;
    logic signed [ FULL_W-1:0] second_full;
    logic signed [ FULL_W-1:0] bottom_full;
    logic        [ FULL_W-1:0] save_sum;
    logic        [ FULL_W-1:0] save_carry;
    logic signed [    P_W-1:0] sum_q;
    logic signed [    P_W-1:0] carry_q;

    assign a_top = a_i[A_W-1:A_W-A_TOP_W];
    assign b_top = SQUARE ? a_i[A_W-1:A_W-B_TOP_W] : b_i[B_W-1:B_W-B_TOP_W];
    assign a_low = A_SPLIT ? {1'b0, a_i[DIGIT_W-1:0]} : '0;
    assign b_low = SQUARE ? a_low : (B_SPLIT ? {1'b0, b_i[DIGIT_W-1:0]} : '0);

    // DIGIT PRODUCTS
    fg_spec_mul #(
        .A_W(A_TOP_W),
        .B_W(B_TOP_W)
    ) u_top_top (
        .clk_i(clk_i),
        .a_i  (a_top),
        .b_i  (b_top),
        .p_o  (top_top)
    );

    if (A_SPLIT && B_SPLIT) begin : g_both

      logic signed [LT_W-1:0] low_top;
      logic signed [LL_W-1:0] low_low;

      fg_spec_mul #(
          .A_W(DIGIT_W + 1),
          .B_W(B_TOP_W)
      ) u_low_top (
          .clk_i(clk_i),
          .a_i  (a_low),
          .b_i  (b_top),
          .p_o  (low_top)
      );

      fg_spec_mul #(
          .A_W(DIGIT_W + 1),
          .B_W(DIGIT_W + 1)
      ) u_low_low (
          .clk_i(clk_i),
          .a_i  (a_low),
          .b_i  (b_low),
          .p_o  (low_low)
      );

      if (SQUARE) begin : g_square
        assign first_d  = FULL_W'(low_top) <<< 1;
        assign second_d = '0;
      end else begin : g_cross
        logic signed [TL_W-1:0] top_low;

        fg_spec_mul #(
            .A_W(A_TOP_W),
            .B_W(DIGIT_W + 1)
        ) u_top_low (
            .clk_i(clk_i),
            .a_i  (a_top),
            .b_i  (b_low),
            .p_o  (top_low)
        );

        assign first_d  = FULL_W'(low_top);
        assign second_d = FULL_W'(top_low);
      end

      assign bottom_d = FULL_W'(low_low);

    end else if (A_SPLIT) begin : g_a_only

      logic signed [LT_W-1:0] low_top;

      fg_spec_mul #(
          .A_W(DIGIT_W + 1),
          .B_W(B_TOP_W)
      ) u_low_top (
          .clk_i(clk_i),
          .a_i  (a_low),
          .b_i  (b_top),
          .p_o  (low_top)
      );

      assign first_d  = '0;
      assign second_d = '0;
      assign bottom_d = FULL_W'(low_top);

      logic unused_b_low;
      assign unused_b_low = ^b_low;

    end else begin : g_b_only

      logic signed [TL_W-1:0] top_low;

      fg_spec_mul #(
          .A_W(A_TOP_W),
          .B_W(DIGIT_W + 1)
      ) u_top_low (
          .clk_i(clk_i),
          .a_i  (a_top),
          .b_i  (b_low),
          .p_o  (top_low)
      );

      assign first_d  = '0;
      assign second_d = '0;
      assign bottom_d = FULL_W'(top_low);

      logic unused_a_low;
      assign unused_a_low = ^a_low;

    end

    // CARRY-SAVE COMPRESSION
    // The digit products are reduced to a sum and a carry word by full adders, so the
    // register stage holds no carry chain. Each word is truncated before the final add,
    // which keeps that adder to the kept bits at a cost of less than 2 LSB.
    assign top_full    = FULL_W'(top_top) <<< TOP_SHIFT;
    assign first_full  = first_d <<< DIGIT_W;
    assign second_full = second_d <<< DIGIT_W;
    assign bottom_full = bottom_d;

    always_comb begin
      logic [FULL_W-1:0] partial_sum;
      logic [FULL_W-1:0] partial_carry;
      partial_sum = top_full ^ first_full ^ bottom_full;
      partial_carry = ((top_full & first_full) | (top_full & bottom_full) |
                       (first_full & bottom_full)) << 1;
      save_sum = partial_sum ^ partial_carry ^ second_full;
      save_carry = ((partial_sum & partial_carry) | (partial_sum & second_full) |
                    (partial_carry & second_full)) << 1;
    end

    always_ff @(posedge clk_i) begin
      sum_q   <= P_W'($signed(save_sum) >>> DROP);
      carry_q <= P_W'($signed(save_carry) >>> DROP);
    end

    // FINAL SUM
    always_ff @(posedge clk_i) begin
      p_o <= sum_q + carry_q;
    end

  end

  if (SQUARE) begin : g_unused
    logic unused_b;
    assign unused_b = ^b_i;
  end

endmodule
