// Signed product over two register stages, the second operand cut into 5-bit chunks.
module fg_spec_mul #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 18
) (
    input  logic                      clk_i,
    input  logic signed [    A_W-1:0] a_i,
    input  logic signed [    B_W-1:0] b_i,
    output logic signed [A_W+B_W-1:0] p_o
);

  localparam int unsigned CHUNK_W = 5;
  localparam int unsigned PARTS = (B_W + CHUNK_W - 1) / CHUNK_W;
  localparam int unsigned TOP_W = B_W - (PARTS - 1) * CHUNK_W;
  localparam int unsigned PART_W = A_W + CHUNK_W + 1;
  localparam int unsigned P_W = A_W + B_W;

  logic signed [PART_W-1:0] part_q[PARTS];
  logic signed [   P_W-1:0] sum;

  // PARTIAL PRODUCTS
  for (genvar part = 0; part < PARTS; part++) begin : g_part
    if (part == PARTS - 1) begin : g_top
      logic signed [TOP_W-1:0] chunk;
      assign chunk = b_i[B_W-1:B_W-TOP_W];
      always_ff @(posedge clk_i) begin
        part_q[part] <= PART_W'(a_i) * PART_W'(chunk);
      end
    end else begin : g_low
      logic signed [CHUNK_W:0] chunk;
      assign chunk = {1'b0, b_i[part*CHUNK_W+:CHUNK_W]};
      always_ff @(posedge clk_i) begin
        part_q[part] <= PART_W'(a_i) * PART_W'(chunk);
      end
    end
  end

  // SUM
  always_comb begin
    sum = '0;
    for (int part = 0; part < PARTS; part++) begin
      sum = sum + (P_W'(part_q[part]) <<< (part * CHUNK_W));
    end
  end

  always_ff @(posedge clk_i) begin
    p_o <= sum;
  end

endmodule
