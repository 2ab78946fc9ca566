// Bank of equal products, optionally sharing each multiplier between two products.
module fg_spec_mul_bank
  import fg_pkg::*;
#(
    parameter int unsigned COUNT    = 4,
    parameter int unsigned A_W      = 18,
    parameter int unsigned B_W      = 18,
    parameter int unsigned DROP     = 0,
    parameter bit          SQUARE   = 1'b0,
    parameter bit          SHARE    = 1'b0,
    parameter int unsigned SINGLE_W = SPEC_SINGLE_W  // widest operand left whole
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           valid_i,
    input  logic signed [         A_W-1:0] a_i    [COUNT],
    input  logic signed [         B_W-1:0] b_i    [COUNT],
    output logic                           valid_o,
    output logic signed [A_W+B_W-DROP-1:0] p_o    [COUNT]
);

  localparam int unsigned P_W = A_W + B_W - DROP;
  localparam int unsigned UNITS = SHARE ? (COUNT + 1) / 2 : COUNT;
  localparam int unsigned LATENCY = spec_mul_latency_at(A_W, B_W, SHARE, SINGLE_W);
  localparam int unsigned MUL_LATENCY = LATENCY - int'(SHARE);

  logic [LATENCY-1:0] valid_q;

  // VALID PIPE
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= LATENCY'({valid_q, valid_i});
    end
  end

  assign valid_o = valid_q[LATENCY-1];

  // MULTIPLIERS
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit

    logic signed [A_W-1:0] a;
    logic signed [B_W-1:0] b;
    logic signed [P_W-1:0] p;

    fg_spec_mul_wide #(
        .A_W     (A_W),
        .B_W     (B_W),
        .DROP    (DROP),
        .SQUARE  (SQUARE),
        .SINGLE_W(SINGLE_W)
    ) u_mul (
        .clk_i(clk_i),
        .a_i  (a),
        .b_i  (b),
        .p_o  (p)
    );

    if (!SHARE) begin : g_own

      assign a = a_i[unit];
      assign b = b_i[unit];
      assign p_o[unit] = p;

    end else if (unit + UNITS < COUNT) begin : g_pair

      // Operands must hold for the clock after valid_i, when the second product is issued.
      logic signed [P_W-1:0] first_q;

      assign a = valid_i ? a_i[unit] : a_i[unit+UNITS];
      assign b = valid_i ? b_i[unit] : b_i[unit+UNITS];

      always_ff @(posedge clk_i) begin
        if (valid_q[MUL_LATENCY-1]) begin
          first_q <= p;
        end
      end

      assign p_o[unit] = first_q;
      assign p_o[unit+UNITS] = p;

    end else begin : g_alone

      logic signed [P_W-1:0] first_q;

      assign a = a_i[unit];
      assign b = b_i[unit];

      always_ff @(posedge clk_i) begin
        if (valid_q[MUL_LATENCY-1]) begin
          first_q <= p;
        end
      end

      assign p_o[unit] = first_q;

    end
  end

endmodule
