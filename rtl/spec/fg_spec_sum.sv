// Pipelined adder tree, one level of two-input adds per register stage.
module fg_spec_sum #(
    parameter  int unsigned COUNT  = 8,
    parameter  int unsigned IN_W   = 36,
    localparam int unsigned LEVELS = $clog2(COUNT),
    localparam int unsigned OUT_W  = IN_W + LEVELS
) (
    input  logic                    clk_i,
    input  logic signed [ IN_W-1:0] x_i  [COUNT],
    output logic signed [OUT_W-1:0] sum_o
);

  if (LEVELS == 0) begin : g_pass

    logic unused_clock;

    assign unused_clock = clk_i;
    assign sum_o = x_i[0];

  end else begin : g_tree

    localparam int unsigned SPAN = 2 * COUNT;  // zero padding keeps every pair index in range

    logic signed [OUT_W-1:0] leaf  [  SPAN];
    logic signed [OUT_W-1:0] node_q[LEVELS] [SPAN];

    // LEAVES
    always_comb begin
      for (int index = 0; index < SPAN; index++) begin
        leaf[index] = index < COUNT ? OUT_W'(x_i[index%COUNT]) : '0;
      end
    end

    // LEVELS
    always_ff @(posedge clk_i) begin
      for (int node = 0; node < SPAN; node++) begin
        if (node < COUNT) begin
          node_q[0][node] <= leaf[2*node] + leaf[2*node+1];
        end else begin
          node_q[0][node] <= '0;
        end
      end
      for (int level = 1; level < LEVELS; level++) begin
        for (int node = 0; node < SPAN; node++) begin
          if (node < COUNT) begin
            node_q[level][node] <= node_q[level-1][2*node] + node_q[level-1][2*node+1];
          end else begin
            node_q[level][node] <= '0;
          end
        end
      end
    end

    assign sum_o = node_q[LEVELS-1][0];

  end

endmodule
