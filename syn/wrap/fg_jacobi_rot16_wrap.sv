// Layout top of one rotation unit of the Jacobi unit at sixteen elements.
module fg_jacobi_rot16_wrap
  import fg_pkg::*;
#(
    parameter int unsigned N = 16,
    parameter int unsigned INDEX = 3,  // blocks on both sides of the unit's own
    localparam int unsigned K = N / 2,
    localparam int unsigned IDX_W = $clog2(N),
    localparam int unsigned SLOTS_W = $clog2(3 * N),
    localparam int unsigned ITER_R = JAC_ITER_R
) (
    input logic clk_i,
    input logic rst_ni,
    // control
    input logic init_i,
    input logic load_i,
    input logic begin_i,
    input logic angle_i,
    input logic issue_i,
    input logic [SLOTS_W-1:0] slot_i,
    input logic permute_i,
    // entry
    input logic entry_valid_i,
    input logic [IDX_W-1:0] entry_row_i,
    input logic [IDX_W-1:0] entry_col_i,
    input logic signed [MANT_W-1:0] entry_value_i,
    // exchange
    input logic [1:0][N-1:0][JAC_W-1:0] permute_a_i,
    input logic [1:0][N-1:0][JAC_W-1:0] permute_v_i,
    output logic [1:0][N-1:0][JAC_W-1:0] a_o,
    output logic [1:0][N-1:0][JAC_W-1:0] v_o,
    // angles
    input logic [K-2:0][ITER_R-1:0] other_sigma_i,
    input logic [K-2:0] other_bypass_i,
    output logic [ITER_R-1:0] sigma_o,
    output logic bypass_o
);

  // INPUT REGISTERS
  logic init_q;
  logic load_q;
  logic begin_q;
  logic angle_q;
  logic issue_q;
  logic [SLOTS_W-1:0] slot_q;
  logic permute_q;
  logic entry_valid_q;
  logic [IDX_W-1:0] entry_row_q;
  logic [IDX_W-1:0] entry_col_q;
  logic signed [MANT_W-1:0] entry_value_q;
  logic [1:0][N-1:0][JAC_W-1:0] permute_a_q;
  logic [1:0][N-1:0][JAC_W-1:0] permute_v_q;
  logic [K-2:0][ITER_R-1:0] other_sigma_q;
  logic [K-2:0] other_bypass_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      init_q         <= 1'b0;
      load_q         <= 1'b0;
      begin_q        <= 1'b0;
      angle_q        <= 1'b0;
      issue_q        <= 1'b0;
      permute_q      <= 1'b0;
      entry_valid_q  <= 1'b0;
      other_bypass_q <= '1;
    end else begin
      init_q         <= init_i;
      load_q         <= load_i;
      begin_q        <= begin_i;
      angle_q        <= angle_i;
      issue_q        <= issue_i;
      permute_q      <= permute_i;
      entry_valid_q  <= entry_valid_i;
      other_bypass_q <= other_bypass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    slot_q        <= slot_i;
    entry_row_q   <= entry_row_i;
    entry_col_q   <= entry_col_i;
    entry_value_q <= entry_value_i;
    permute_a_q   <= permute_a_i;
    permute_v_q   <= permute_v_i;
    other_sigma_q <= other_sigma_i;
  end

  // ANGLE BROADCAST
  // The unit's own angle reaches its rotator as in the full unit. The
  // other units' angles come from the input registers.
  logic [K-1:0][ITER_R-1:0] sigma;
  logic [K-1:0] bypass;
  logic [ITER_R-1:0] own_sigma;
  logic own_bypass;

  for (genvar unit = 0; unit < K; unit++) begin : g_angle
    if (unit < INDEX) begin : g_below
      assign sigma[unit]  = other_sigma_q[unit];
      assign bypass[unit] = other_bypass_q[unit];
    end else if (unit == INDEX) begin : g_own
      assign sigma[unit]  = own_sigma;
      assign bypass[unit] = own_bypass;
    end else begin : g_above
      assign sigma[unit]  = other_sigma_q[unit-1];
      assign bypass[unit] = other_bypass_q[unit-1];
    end
  end

  // UNIT
  fg_jacobi_unit #(
      .N(N),
      .INDEX(INDEX),
      .ITER_V(JAC_ITER_V),
      .ITER_R(ITER_R),
      .V_FRAC(JAC_V_FRAC)
  ) u_unit (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .init_i(init_q),
      .load_i(load_q),
      .entry_valid_i(entry_valid_q),
      .entry_row_i(entry_row_q),
      .entry_col_i(entry_col_q),
      .entry_value_i(entry_value_q),
      .begin_i(begin_q),
      .angle_i(angle_q),
      .issue_i(issue_q),
      .slot_i(slot_q),
      .permute_i(permute_q),
      .permute_a_i(permute_a_q),
      .permute_v_i(permute_v_q),
      .sigma_i(sigma),
      .bypass_i(bypass),
      .sigma_o(own_sigma),
      .bypass_o(own_bypass),
      .a_o(a_o),
      .v_o(v_o)
  );

  // OUTPUT REGISTER
  // The storage rows and the bypass flag leave the unit from registers. The
  // direction bits pass a select on the turn count first.
  always_ff @(posedge clk_i) begin
    sigma_o <= own_sigma;
  end

  assign bypass_o = own_bypass;

endmodule
