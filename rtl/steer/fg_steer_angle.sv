// Cosine and sine of an angle in hundredths of a degree, with 30 fraction bits.
module fg_steer_angle
  import fg_pkg::*;
  import fg_steer_table_pkg::*;
(
    input  logic                      clk_i,
    input  logic        [ANGLE_W-1:0] angle_i,
    output logic signed [       31:0] cos_o,
    output logic signed [       31:0] sin_o
);

  localparam int unsigned QUARTER = 9000;
  localparam int unsigned OFFSET_W = 14;
  localparam int unsigned TABLE_W = 31;
  localparam int unsigned TRIG_W = 32;
  localparam int unsigned VERS_P_W = 19;  // 30 fraction bits
  localparam int unsigned FINE_P_W = 27;  // 30 fraction bits

  logic        [         1:0] quadrant_d;
  logic        [OFFSET_W-1:0] offset_d;
  logic        [         1:0] quadrant_q;
  logic        [OFFSET_W-1:0] offset_q;
  logic        [ TABLE_W-1:0] coarse_cos_q;
  logic        [ TABLE_W-1:0] coarse_sin_q;
  logic        [        15:0] vers_q;
  logic        [        23:0] fine_q;
  logic        [         1:0] table_quadrant_q;
  logic signed [VERS_P_W-1:0] cos_vers;
  logic signed [VERS_P_W-1:0] sin_vers;
  logic signed [FINE_P_W-1:0] cos_fine;
  logic signed [FINE_P_W-1:0] sin_fine;
  logic signed [VERS_P_W-1:0] cos_vers_late;
  logic signed [VERS_P_W-1:0] sin_vers_late;
  logic        [ TABLE_W-1:0] coarse_cos_late;
  logic        [ TABLE_W-1:0] coarse_sin_late;
  logic        [         1:0] product_quadrant;
  logic signed [  TRIG_W-1:0] cos_sum_q;
  logic signed [  TRIG_W-1:0] sin_sum_q;
  logic        [         1:0] sum_quadrant_q;

  // QUADRANT FOLD
  always_comb begin
    if (angle_i >= ANGLE_W'(3 * QUARTER)) begin
      quadrant_d = 2'd3;
      offset_d   = OFFSET_W'(angle_i - ANGLE_W'(3 * QUARTER));
    end else if (angle_i >= ANGLE_W'(2 * QUARTER)) begin
      quadrant_d = 2'd2;
      offset_d   = OFFSET_W'(angle_i - ANGLE_W'(2 * QUARTER));
    end else if (angle_i >= ANGLE_W'(QUARTER)) begin
      quadrant_d = 2'd1;
      offset_d   = OFFSET_W'(angle_i - ANGLE_W'(QUARTER));
    end else begin
      quadrant_d = 2'd0;
      offset_d   = OFFSET_W'(angle_i);
    end
  end

  always_ff @(posedge clk_i) begin
    quadrant_q <= quadrant_d;
    offset_q   <= offset_d;
  end

  // TABLE READ
  always_ff @(posedge clk_i) begin
    coarse_cos_q     <= ANGLE_COS[offset_q[OFFSET_W-1:6]];
    coarse_sin_q     <= ANGLE_SIN[offset_q[OFFSET_W-1:6]];
    vers_q           <= ANGLE_VERS[offset_q[5:0]];
    fine_q           <= ANGLE_FINE[offset_q[5:0]];
    table_quadrant_q <= quadrant_q;
  end

  // OFFSET PRODUCTS
  fg_spec_mul_wide #(
      .A_W (18),
      .B_W (17),
      .DROP(16)
  ) u_cos_vers (
      .clk_i(clk_i),
      .a_i  ({1'b0, coarse_cos_q[TABLE_W-1:14]}),
      .b_i  ({1'b0, vers_q}),
      .p_o  (cos_vers)
  );

  fg_spec_mul_wide #(
      .A_W (18),
      .B_W (17),
      .DROP(16)
  ) u_sin_vers (
      .clk_i(clk_i),
      .a_i  ({1'b0, coarse_sin_q[TABLE_W-1:14]}),
      .b_i  ({1'b0, vers_q}),
      .p_o  (sin_vers)
  );

  fg_spec_mul_wide #(
      .A_W (25),
      .B_W (25),
      .DROP(23)
  ) u_cos_fine (
      .clk_i(clk_i),
      .a_i  ({1'b0, coarse_cos_q[TABLE_W-1:7]}),
      .b_i  ({1'b0, fine_q}),
      .p_o  (cos_fine)
  );

  fg_spec_mul_wide #(
      .A_W (25),
      .B_W (25),
      .DROP(23)
  ) u_sin_fine (
      .clk_i(clk_i),
      .a_i  ({1'b0, coarse_sin_q[TABLE_W-1:7]}),
      .b_i  ({1'b0, fine_q}),
      .p_o  (sin_fine)
  );

  // ALIGNMENT
  fg_spec_delay #(
      .W    (2 * VERS_P_W),
      .DEPTH(2)
  ) u_vers_delay (
      .clk_i(clk_i),
      .d_i  ({cos_vers, sin_vers}),
      .q_o  ({cos_vers_late, sin_vers_late})
  );

  fg_spec_delay #(
      .W    (2 * TABLE_W + 2),
      .DEPTH(4)
  ) u_coarse_delay (
      .clk_i(clk_i),
      .d_i  ({coarse_cos_q, coarse_sin_q, table_quadrant_q}),
      .q_o  ({coarse_cos_late, coarse_sin_late, product_quadrant})
  );

  // ANGLE SUM
  always_ff @(posedge clk_i) begin
    cos_sum_q <= TRIG_W'(coarse_cos_late) - TRIG_W'(cos_vers_late) - TRIG_W'(sin_fine);
    sin_sum_q <= TRIG_W'(coarse_sin_late) - TRIG_W'(sin_vers_late) + TRIG_W'(cos_fine);
    sum_quadrant_q <= product_quadrant;
  end

  // QUADRANT
  always_ff @(posedge clk_i) begin
    unique case (sum_quadrant_q)
      2'd0: begin
        cos_o <= cos_sum_q;
        sin_o <= sin_sum_q;
      end
      2'd1: begin
        cos_o <= -sin_sum_q;
        sin_o <= cos_sum_q;
      end
      2'd2: begin
        cos_o <= -cos_sum_q;
        sin_o <= -sin_sum_q;
      end
      default: begin
        cos_o <= sin_sum_q;
        sin_o <= -cos_sum_q;
      end
    endcase
  end

endmodule
