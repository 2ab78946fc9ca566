// Valid strobe delayed by DEPTH register stages.
module fg_spec_strobe #(
    parameter int unsigned DEPTH = 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);

  if (DEPTH == 0) begin : g_wire

    logic unused_clock;

    assign unused_clock = clk_i ^ rst_ni;
    assign q_o = d_i;

  end else begin : g_stages

    logic [DEPTH-1:0] stage_q;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        stage_q <= '0;
      end else begin
        stage_q <= DEPTH'({stage_q, d_i});
      end
    end

    assign q_o = stage_q[DEPTH-1];

  end

endmodule
