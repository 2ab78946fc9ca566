// One rotation unit with its block row of the matrix and its two eigenvector rows.
module fg_jacobi_unit
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned INDEX = 0,  // owns positions 2 INDEX and 2 INDEX + 1
  parameter int unsigned ITER_V = 28,
  parameter int unsigned ITER_R = 28,
  parameter int unsigned V_FRAC = 30,
  localparam int unsigned K = N / 2,
  localparam int unsigned IDX_W = $clog2(N),
  localparam int unsigned SLOTS_W = $clog2(3 * N),
  localparam int unsigned UNIT_W = (K > 1) ? $clog2(K) : 1
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_i,  // eigenvectors to identity
  input logic load_i,
  input logic entry_valid_i,
  input logic [IDX_W-1:0] entry_row_i,
  input logic [IDX_W-1:0] entry_col_i,
  input logic signed [MANT_W-1:0] entry_value_i,
  input logic begin_i,
  input logic angle_i,
  input logic issue_i,
  input logic [SLOTS_W-1:0] slot_i,
  input logic permute_i,
  input logic [1:0][N-1:0][JAC_W-1:0] permute_a_i,
  input logic [1:0][N-1:0][JAC_W-1:0] permute_v_i,
  input logic [K-1:0][ITER_R-1:0] sigma_i,
  input logic [K-1:0] bypass_i,
  output logic [ITER_R-1:0] sigma_o,
  output logic bypass_o,
  output logic [1:0][N-1:0][JAC_W-1:0] a_o,
  output logic [1:0][N-1:0][JAC_W-1:0] v_o
);

  localparam int unsigned P = 2 * INDEX;
  localparam int unsigned Q = 2 * INDEX + 1;
  localparam logic [JAC_W-1:0] ONE = JAC_W'(1) << V_FRAC;
  localparam logic [N-1:0] LOWER = N'((1 << INDEX) - 1);  // blocks of the units below

  // Slot regions: first pass, eigenvector rows, second pass.
  localparam int unsigned FIRST = 0;
  localparam int unsigned VECTOR = 1;
  localparam int unsigned SECOND = 2;

  localparam int unsigned SPAN = 1 << IDX_W;

  logic [1:0][N-1:0][JAC_W-1:0] a_q;
  logic [1:0][N-1:0][JAC_W-1:0] v_q;
  logic [1:0][SPAN-1:0][JAC_W-1:0] a_span;  // padded for the operand select
  logic [1:0][SPAN-1:0][JAC_W-1:0] v_span;

  for (genvar rs = 0; rs < 2; rs++) begin : g_span
    assign a_span[rs] = (SPAN * JAC_W)'(a_q[rs]);
    assign v_span[rs] = (SPAN * JAC_W)'(v_q[rs]);
  end

  assign a_o = a_q;
  assign v_o = v_q;

  // ANGLE
  fg_jacobi_vect #(
      .ITER_V(ITER_V),
      .ITER_R(ITER_R)
  ) u_vect (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .a_pp_i  (a_q[0][P]),
      .a_pq_i  (a_q[0][Q]),
      .a_qq_i  (a_q[1][Q]),
      .begin_i (begin_i),
      .angle_i (angle_i),
      .sigma_o (sigma_o),
      .bypass_o(bypass_o)
  );

  // OPERAND SELECT
  // Within a block the lower unit's angle is applied first, so that the two
  // copies of an off-diagonal block see the same pairs and stay exact
  // transposes of each other.
  logic [1:0] issue_region;
  logic [IDX_W-1:0] issue_k;
  logic [IDX_W-1:0] issue_block;
  logic issue_sub;
  logic issue_row;  // pair along a row, rotated by the block's column angle
  logic [UNIT_W-1:0] issue_unit;
  logic signed [JAC_W-1:0] issue_x;
  logic signed [JAC_W-1:0] issue_y;

  always_comb begin
    if (slot_i < SLOTS_W'(N)) begin
      issue_region = 2'(FIRST);
      issue_k      = IDX_W'(slot_i);
    end else if (slot_i < SLOTS_W'(2 * N)) begin
      issue_region = 2'(VECTOR);
      issue_k      = IDX_W'(slot_i - SLOTS_W'(N));
    end else begin
      issue_region = 2'(SECOND);
      issue_k      = IDX_W'(slot_i - SLOTS_W'(2 * N));
    end
    issue_block = issue_k >> 1;
    issue_sub   = issue_k[0];

    unique case (issue_region)
      2'(FIRST): issue_row = LOWER[issue_block];
      2'(SECOND): issue_row = !LOWER[issue_block];
      default: issue_row = 1'b0;
    endcase

    issue_unit = issue_row ? UNIT_W'(issue_block) : UNIT_W'(INDEX);

    if (issue_region == 2'(VECTOR)) begin
      issue_x = v_span[0][issue_k];
      issue_y = v_span[1][issue_k];
    end else if (issue_row) begin
      issue_x = a_span[issue_sub][{issue_block[IDX_W-2:0], 1'b0}];
      issue_y = a_span[issue_sub][{issue_block[IDX_W-2:0], 1'b1}];
    end else begin
      issue_x = a_span[0][issue_k];
      issue_y = a_span[1][issue_k];
    end
  end

  // ROTATOR
  logic back_valid;
  logic [SLOTS_W-1:0] back_tag;
  logic signed [JAC_W-1:0] back_x;
  logic signed [JAC_W-1:0] back_y;

  fg_jacobi_rot #(
      .UNITS(K),
      .ITER (ITER_R),
      .TAG_W(SLOTS_W)
  ) u_rot (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .valid_i (issue_i),
      .tag_i   (slot_i),
      .unit_i  (issue_unit),
      .x_i     (issue_x),
      .y_i     (issue_y),
      .sigma_i (sigma_i),
      .bypass_i(bypass_i),
      .valid_o (back_valid),
      .tag_o   (back_tag),
      .x_o     (back_x),
      .y_o     (back_y)
  );

  // WRITE-BACK DECODE
  logic [1:0] back_region;
  logic [IDX_W-1:0] back_k;

  always_comb begin
    if (back_tag < SLOTS_W'(N)) begin
      back_region = 2'(FIRST);
      back_k      = IDX_W'(back_tag);
    end else if (back_tag < SLOTS_W'(2 * N)) begin
      back_region = 2'(VECTOR);
      back_k      = IDX_W'(back_tag - SLOTS_W'(N));
    end else begin
      back_region = 2'(SECOND);
      back_k      = IDX_W'(back_tag - SLOTS_W'(2 * N));
    end
  end

  // STORAGE
  for (genvar rs = 0; rs < 2; rs++) begin : g_row
    for (genvar c = 0; c < N; c++) begin : g_col
      localparam int unsigned BLOCK = c / 2;
      localparam int unsigned CS = c % 2;
      localparam int unsigned ROW = P + rs;
      logic entry_hit;
      logic a_write;
      logic a_take_y;
      logic v_write;

      assign entry_hit = entry_valid_i &&
          ((entry_row_i == IDX_W'(ROW) && entry_col_i == IDX_W'(c)) ||
           (entry_col_i == IDX_W'(ROW) && entry_row_i == IDX_W'(c)));

      // Each entry is written by one slot of each pass. On the diagonal
      // block the second pass copies the new a_pq into a_qp and drops the
      // rotated a_qp, which keeps the block symmetric.
      always_comb begin
        a_write  = 1'b0;
        a_take_y = 1'b0;
        if (back_valid && back_region == 2'(FIRST)) begin
          if (BLOCK >= INDEX) begin
            a_write  = back_k == IDX_W'(c);
            a_take_y = rs == 1;
          end else begin
            a_write  = back_k == IDX_W'(2 * BLOCK + rs);
            a_take_y = CS == 1;
          end
        end else if (back_valid && back_region == 2'(SECOND)) begin
          if (BLOCK > INDEX) begin
            a_write  = back_k == IDX_W'(2 * BLOCK + rs);
            a_take_y = CS == 1;
          end else if (BLOCK == INDEX) begin
            a_write  = back_k == IDX_W'((rs == 1 && CS == 1) ? Q : P);
            a_take_y = rs == 1 || CS == 1;
          end else begin
            a_write  = back_k == IDX_W'(c);
            a_take_y = rs == 1;
          end
        end
      end

      assign v_write = back_valid && back_region == 2'(VECTOR) && back_k == IDX_W'(c);

      always_ff @(posedge clk_i) begin
        if (load_i) begin
          if (entry_hit) begin
            a_q[rs][c] <= JAC_W'(entry_value_i) <<< JAC_FRAC;
          end
        end else if (permute_i) begin
          a_q[rs][c] <= permute_a_i[rs][c];
        end else if (a_write) begin
          a_q[rs][c] <= a_take_y ? back_y : back_x;
        end
      end

      always_ff @(posedge clk_i) begin
        if (init_i) begin
          v_q[rs][c] <= (c == ROW) ? ONE : '0;
        end else if (permute_i) begin
          v_q[rs][c] <= permute_v_i[rs][c];
        end else if (v_write) begin
          v_q[rs][c] <= rs == 1 ? back_y : back_x;
        end
      end
    end
  end

endmodule
