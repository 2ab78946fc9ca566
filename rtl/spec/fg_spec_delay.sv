// Fixed delay of a data word by DEPTH register stages.
module fg_spec_delay #(
    parameter int unsigned W     = 32,
    parameter int unsigned DEPTH = 1
) (
    input  logic         clk_i,
    input  logic [W-1:0] d_i,
    output logic [W-1:0] q_o
);

  if (DEPTH == 0) begin : g_wire

    assign q_o = d_i;

  end else begin : g_stages

    logic [W-1:0] stage_q[DEPTH];

    always_ff @(posedge clk_i) begin
      stage_q[0] <= d_i;
      for (int index = 1; index < DEPTH; index++) begin
        stage_q[index] <= stage_q[index-1];
      end
    end

    assign q_o = stage_q[DEPTH-1];

  end

endmodule
