// Disable term that the bound checkers share across a reset.
module fg_reset_chk #(
  parameter int unsigned DEPTH = 1  // deepest sampled history a property reads
) (
  input  logic clk_i,
  input  logic rst_ni,
  output logic off_o
);

  // A register reset at edge k is sampled at its reset value at edge k + 1,
  // while $past, $rose, $fell and $stable there still return what was sampled
  // at k, from before the reset. Attempts are therefore cut from the first
  // reset edge through DEPTH clocks after the last one. The chain reads rst_ni
  // at the edge, as the design does, so the cut holds whether a testbench
  // releases the reset at the edge or between edges, and attempts in flight
  // across a reset of one clock are cut as well.
  logic [DEPTH:0] seen_q;

  always_ff @(posedge clk_i) begin
    seen_q <= {seen_q[DEPTH-1:0], rst_ni};
  end

  assign off_o = !rst_ni || !(&seen_q);

endmodule
