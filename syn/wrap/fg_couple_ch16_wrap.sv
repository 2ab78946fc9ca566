// Layout top of one output channel of the coupling correction at sixteen elements.
module fg_couple_ch16_wrap
  import fg_pkg::*;
#(
    parameter  int unsigned N     = 16,
    localparam int unsigned LANES = (N + 3) / 4
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic [1:0] phase_i,
    input logic [LANES-1:0][1:0][SAMPLE_W-1:0] lane_i,
    input logic [N-1:0][1:0][COEF_W-1:0] row_i,
    output logic [SAMPLE_W-1:0] re_o,
    output logic [SAMPLE_W-1:0] im_o,
    output logic saturated_o
);

  // INPUT REGISTERS
  logic start_q;
  logic [1:0] phase_q;
  logic [LANES-1:0][1:0][SAMPLE_W-1:0] lane_q;
  logic [N-1:0][1:0][COEF_W-1:0] row_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      phase_q <= '0;
    end else begin
      start_q <= start_i;
      phase_q <= phase_i;
    end
  end

  always_ff @(posedge clk_i) begin
    lane_q <= lane_i;
    row_q  <= row_i;
  end

  // CHANNEL
  // The rounded sums and the flag leave the channel from registers, so they
  // go straight to the ports.
  fg_couple_channel #(
      .N(N)
  ) u_channel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .start_i(start_q),
      .phase_i(phase_q),
      .lane_i(lane_q),
      .row_i(row_q),
      .re_o(re_o),
      .im_o(im_o),
      .saturated_o(saturated_o)
  );

endmodule
