// Setup products and window placement of the search passes.
module fg_valley_plan
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX  = 6,
  parameter int unsigned DIFF_W = ANGLE_W + 2  // signed angle differences of the merge
) (
  input logic clk_i,
  input logic rst_ni,
  // setup
  // The plan reads only part of the profile.
  /* verilator lint_off UNUSEDSIGNAL */
  input logic launch_i,
  input grid_t start_grid_i,  // profile of the starting dwell
  input logic [SEP_W-1:0] start_sep_i,
  input logic setup_i,
  // dwell
  input grid_t grid_i,  // captured profile
  /* verilator lint_on UNUSEDSIGNAL */
  input logic track_i,
  input logic plan_i,  // window placement of the coarse-to-fine passes
  input logic mid_i,  // the placement is of the middle pass
  input logic recentre_i,  // the placement is of the re-centre pass
  input logic copy_merged_i,  // corners of the polarization pass
  // centres
  input logic [M_MAX-1:0] coarse_valid_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] coarse_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] coarse_el_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] mid_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] mid_el_i,
  input logic [M_MAX-1:0] seed_valid_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] seed_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] seed_el_i,
  input logic [M_MAX-1:0] edge_hit_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] edge_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] edge_el_i,
  input logic [M_MAX-1:0][3:0] edge_side_i,  // last, first column, highest, lowest row
  input logic [M_MAX-1:0] merged_valid_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] merged_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] merged_el_i,
  // placed windows
  output logic [DIFF_W-1:0] merge_sep_o,
  output logic [M_MAX-1:0] window_real_o,  // fine window of a real entry
  output logic [M_MAX-1:0] trigger_o,  // re-centre window of a triggered fine window
  output logic [M_MAX-1:0] upright_o,
  output logic [M_MAX-1:0] bottom_edge_o,
  output logic [M_MAX-1:0] top_edge_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] corner_az_o,  // first column
  output logic [M_MAX-1:0][ANGLE_W-1:0] corner_el_o  // lowest row
);

  localparam int unsigned EL_W = ANGLE_W + WIN_W + 3;  // signed elevation arithmetic
  localparam int unsigned AZ_W = ANGLE_W + 2;  // signed azimuth arithmetic
  localparam int unsigned PRODUCTS = 6;
  localparam int unsigned PRODUCT_W = ANGLE_W + WIN_W;  // step times a window count
  localparam int unsigned WINDOW_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam int unsigned WINDOWS = 1 << WINDOW_W;  // window index range, padded
  localparam int unsigned STEP_W = $clog2(M_MAX + 6);  // plan clock
  localparam int unsigned STAGES = 5;
  localparam logic [AZ_W-1:0] CIRCLE = AZ_W'(FULL_CIRCLE);
  localparam logic [PRODUCT_W-1:0] SEP_LIMIT = PRODUCT_W'(1 << ANGLE_W);  // beyond any difference

  // Edge of the fine window beyond which a re-centre window is placed
  typedef enum logic [1:0] {
    SIDE_LOW   = 2'd0,
    SIDE_HIGH  = 2'd1,
    SIDE_FIRST = 2'd2,
    SIDE_LAST  = 2'd3
  } side_e;

  // SETUP PRODUCTS
  // The window spans, the top of the elevation range and the separation come
  // from a shift-add multiply, one multiplier bit a setup clock. Every value
  // below is registered in each setup clock and has settled before the end.
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] mul_sum_q;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] mul_part_q;
  logic [PRODUCTS-1:0][    WIN_W-1:0] mul_bits_q;
  logic [    EL_W-1:0]                el_first_q;  // lowest row of the range
  logic [    EL_W-1:0]                el_last_q;  // highest row of the range
  logic [    EL_W-1:0]                fine_half_q;
  logic [    EL_W-1:0]                fine_top_q;  // lowest row of a window ending on el_last
  logic [    EL_W-1:0]                mid_half_q;
  logic [    EL_W-1:0]                mid_top_q;
  logic [    EL_W-1:0]                along_back_q;  // (A - 2) s
  logic [    EL_W-1:0]                along_span_q;  // (A - 1) s
  logic [    EL_W-1:0]                along_top_q;
  logic [    EL_W-1:0]                across_half_q;  // (W - 1)/2 s
  logic [    EL_W-1:0]                across_top_q;
  logic [    EL_W-1:0]                step_q;  // s
  logic [  DIFF_W-1:0]                merge_sep_q;

  always_ff @(posedge clk_i) begin
    if (launch_i) begin
      mul_sum_q     <= '0;
      mul_part_q[0] <= PRODUCT_W'(start_grid_i.el_step);
      mul_part_q[1] <= PRODUCT_W'(start_grid_i.fine_step);
      mul_part_q[2] <= PRODUCT_W'(start_grid_i.mid_step);
      mul_part_q[3] <= PRODUCT_W'(start_grid_i.fine_step);
      mul_part_q[4] <= PRODUCT_W'(start_grid_i.fine_step);
      mul_part_q[5] <= PRODUCT_W'(start_grid_i.fine_step);
      mul_bits_q[0] <= WIN_W'(start_grid_i.el_count - 1'b1);
      mul_bits_q[1] <= start_grid_i.fine_size >> 1;
      mul_bits_q[2] <= start_grid_i.mid_size >> 1;
      mul_bits_q[3] <= WIN_W'(start_sep_i);
      mul_bits_q[4] <= start_grid_i.recentre_along - WIN_W'(2);
      mul_bits_q[5] <= start_grid_i.recentre_across >> 1;
      el_first_q    <= EL_W'(start_grid_i.el_start);
      step_q        <= EL_W'(start_grid_i.fine_step);
    end else if (setup_i) begin
      for (int i = 0; i < PRODUCTS; i++) begin
        if (mul_bits_q[i][0]) begin
          mul_sum_q[i] <= mul_sum_q[i] + mul_part_q[i];
        end
        mul_part_q[i] <= mul_part_q[i] << 1;
        mul_bits_q[i] <= mul_bits_q[i] >> 1;
      end

      el_last_q     <= el_first_q + EL_W'(mul_sum_q[0]);
      fine_half_q   <= EL_W'(mul_sum_q[1]);
      mid_half_q    <= EL_W'(mul_sum_q[2]);
      merge_sep_q   <= DIFF_W'((mul_sum_q[3] > SEP_LIMIT) ? SEP_LIMIT : mul_sum_q[3]);
      along_back_q  <= EL_W'(mul_sum_q[4]);
      along_span_q  <= EL_W'(mul_sum_q[4]) + step_q;
      across_half_q <= EL_W'(mul_sum_q[5]);

      fine_top_q    <= el_last_q - (fine_half_q << 1);
      mid_top_q     <= el_last_q - (mid_half_q << 1);
      along_top_q   <= el_last_q - along_span_q;
      across_top_q  <= el_last_q - (across_half_q << 1);
    end
  end

  assign merge_sep_o = merge_sep_q;

  // PLAN INDEX
  // One window enters the pipeline per clock. The fine and middle passes
  // start at the centre stage, and the re-centre pass two stages earlier,
  // where it reads the trigger and the lowest edge point.
  logic [  STEP_W-1:0]               plan_step_q;
  logic                              enter;
  logic [WINDOW_W-1:0]               index;
  logic [  STAGES-1:0]               stage_valid_q;
  logic [  STAGES-1:0][WINDOW_W-1:0] stage_window_q;
  logic                              write;
  logic [WINDOW_W-1:0]               write_window;

  assign enter = plan_i && (32'(plan_step_q) < M_MAX);
  assign index = WINDOW_W'(plan_step_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !plan_i) begin
      plan_step_q <= '0;
    end else if (enter) begin
      plan_step_q <= plan_step_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[STAGES-2:0], enter};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_window_q <= {stage_window_q[STAGES-2:0], index};
  end

  assign write        = recentre_i ? stage_valid_q[4] : stage_valid_q[2];
  assign write_window = recentre_i ? stage_window_q[4] : stage_window_q[2];

  // Window arrays are read through copies padded to the index range.
  logic [WINDOWS-1:0]              coarse_valid_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] coarse_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] coarse_el_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] mid_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] mid_el_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] seed_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] seed_el_all;
  logic [WINDOWS-1:0]              hit_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] edge_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] edge_el_all;
  logic [WINDOWS-1:0][        3:0] edge_side_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] corner_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] corner_el_all;

  assign coarse_valid_all = WINDOWS'(coarse_valid_i);
  assign coarse_az_all    = (WINDOWS * ANGLE_W)'(coarse_az_i);
  assign coarse_el_all    = (WINDOWS * ANGLE_W)'(coarse_el_i);
  assign mid_az_all       = (WINDOWS * ANGLE_W)'(mid_az_i);
  assign mid_el_all       = (WINDOWS * ANGLE_W)'(mid_el_i);
  assign seed_az_all      = (WINDOWS * ANGLE_W)'(seed_az_i);
  assign seed_el_all      = (WINDOWS * ANGLE_W)'(seed_el_i);
  assign edge_az_all      = (WINDOWS * ANGLE_W)'(edge_az_i);
  assign edge_el_all      = (WINDOWS * ANGLE_W)'(edge_el_i);
  assign edge_side_all    = (WINDOWS * 4)'(edge_side_i);
  assign corner_az_all    = (WINDOWS * ANGLE_W)'(corner_az_o);
  assign corner_el_all    = (WINDOWS * ANGLE_W)'(corner_el_o);

  // REAL ENTRIES
  // The coarse list settles in the coarse drain, long before the first fine
  // valley, so its valid bits are registered here.
  logic [M_MAX-1:0] window_real_q;
  logic [M_MAX-1:0] trigger_q;

  always_ff @(posedge clk_i) begin
    window_real_q <= track_i ? seed_valid_i : coarse_valid_i;
  end

  assign hit_all       = WINDOWS'(edge_hit_i & window_real_q);
  assign window_real_o = window_real_q;

  // RE-CENTRE READ
  // A fine window that did not trigger places its re-centre window as for a
  // lowest-row point on its own first column and lowest row.
  logic               read_hit_q;
  logic [ANGLE_W-1:0] read_edge_az_q;
  logic [ANGLE_W-1:0] read_edge_el_q;
  // A hit lies on an edge, so its last-column bit follows from the others.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        3:0] read_side_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ANGLE_W-1:0] read_corner_az_q;
  logic [ANGLE_W-1:0] read_corner_el_q;

  always_ff @(posedge clk_i) begin
    read_hit_q       <= hit_all[index];
    read_edge_az_q   <= edge_az_all[index];
    read_edge_el_q   <= edge_el_all[index];
    read_side_q      <= edge_side_all[index];
    read_corner_az_q <= corner_az_all[index];
    read_corner_el_q <= corner_el_all[index];
  end

  always_ff @(posedge clk_i) begin
    if (enter && recentre_i) begin
      trigger_q[index] <= hit_all[index];
    end
  end

  assign trigger_o = trigger_q;

  // RE-CENTRE SELECT
  // At a corner the elevation edge decides.
  logic  [ANGLE_W-1:0] pick_az_q;
  logic  [ANGLE_W-1:0] pick_el_q;
  side_e               pick_side_q;

  always_ff @(posedge clk_i) begin
    if (read_hit_q) begin
      pick_az_q <= read_edge_az_q;
      pick_el_q <= read_edge_el_q;
      if (read_side_q[0]) begin
        pick_side_q <= SIDE_LOW;
      end else if (read_side_q[1]) begin
        pick_side_q <= SIDE_HIGH;
      end else if (read_side_q[2]) begin
        pick_side_q <= SIDE_FIRST;
      end else begin
        pick_side_q <= SIDE_LAST;
      end
    end else begin
      pick_az_q   <= read_corner_az_q;
      pick_el_q   <= read_corner_el_q;
      pick_side_q <= SIDE_LOW;
    end
  end

  // CENTRE
  // An empty coarse entry is centred on the first grid point, and its windows
  // run for timing only.
  logic [ANGLE_W-1:0] centre_az_q;
  logic [ANGLE_W-1:0] centre_el_q;
  logic [   AZ_W-1:0] az_back_q;  // first column behind the centre
  logic [   EL_W-1:0] el_back_q;  // lowest row below the centre
  logic [   EL_W-1:0] centre_top_q;  // lowest row of a window ending on el_last
  logic               centre_upright_q;

  always_ff @(posedge clk_i) begin
    if (recentre_i) begin
      centre_az_q      <= pick_az_q;
      centre_el_q      <= pick_el_q;
      centre_upright_q <= (pick_side_q == SIDE_LOW) || (pick_side_q == SIDE_HIGH);
      case (pick_side_q)
        SIDE_LOW: begin
          az_back_q    <= AZ_W'(across_half_q);
          el_back_q    <= along_back_q;
          centre_top_q <= along_top_q;
        end
        SIDE_HIGH: begin
          az_back_q    <= AZ_W'(across_half_q);
          el_back_q    <= step_q;
          centre_top_q <= along_top_q;
        end
        SIDE_FIRST: begin
          az_back_q    <= AZ_W'(along_back_q);
          el_back_q    <= across_half_q;
          centre_top_q <= across_top_q;
        end
        default: begin
          az_back_q    <= AZ_W'(step_q);
          el_back_q    <= across_half_q;
          centre_top_q <= across_top_q;
        end
      endcase
    end else begin
      centre_upright_q <= 1'b1;
      if (mid_i) begin
        az_back_q    <= AZ_W'(mid_half_q);
        el_back_q    <= mid_half_q;
        centre_top_q <= mid_top_q;
      end else begin
        az_back_q    <= AZ_W'(fine_half_q);
        el_back_q    <= fine_half_q;
        centre_top_q <= fine_top_q;
      end
      if (track_i) begin
        centre_az_q <= seed_az_all[index];
        centre_el_q <= seed_el_all[index];
      end else if (!mid_i && grid_i.mid_size != '0) begin
        centre_az_q <= mid_az_all[index];
        centre_el_q <= mid_el_all[index];
      end else if (coarse_valid_all[index]) begin
        centre_az_q <= coarse_az_all[index];
        centre_el_q <= coarse_el_all[index];
      end else begin
        centre_az_q <= grid_i.az_start;
        centre_el_q <= grid_i.el_start;
      end
    end
  end

  // LOWER CORNER
  logic [AZ_W-1:0] low_az_q;
  logic [EL_W-1:0] low_el_q;
  logic [EL_W-1:0] low_top_q;
  logic            low_upright_q;

  always_ff @(posedge clk_i) begin
    low_az_q      <= AZ_W'(centre_az_q) - az_back_q;
    low_el_q      <= EL_W'(centre_el_q) - el_back_q;
    low_top_q     <= centre_top_q;
    low_upright_q <= centre_upright_q;
  end

  // AZIMUTH WRAP, ELEVATION SHIFT
  logic [ANGLE_W-1:0] wrap_az_q;
  logic [   EL_W-1:0] clamp_el_q;
  logic [   EL_W-1:0] clamp_top_q;
  logic               clamp_upright_q;

  always_ff @(posedge clk_i) begin
    wrap_az_q       <= ANGLE_W'(low_az_q[AZ_W-1] ? low_az_q + CIRCLE : low_az_q);
    clamp_el_q      <= ($signed(low_el_q) < $signed(low_top_q)) ? low_el_q : low_top_q;
    clamp_top_q     <= low_top_q;
    clamp_upright_q <= low_upright_q;
  end

  // CORNERS
  // The polarization pass takes the merged list as single points. Empty
  // entries are issued at the first grid point, and their states are dropped.
  logic [M_MAX-1:0][ANGLE_W-1:0] corner_az_q;
  logic [M_MAX-1:0][ANGLE_W-1:0] corner_el_q;
  logic [M_MAX-1:0]              upright_q;
  logic [M_MAX-1:0]              bottom_edge_q;
  logic [M_MAX-1:0]              top_edge_q;

  always_ff @(posedge clk_i) begin
    if (copy_merged_i) begin
      for (int i = 0; i < M_MAX; i++) begin
        corner_az_q[i] <= merged_valid_i[i] ? merged_az_i[i] : grid_i.az_start;
        corner_el_q[i] <= merged_valid_i[i] ? merged_el_i[i] : grid_i.el_start;
      end
    end else if (write) begin
      corner_az_q[write_window] <= wrap_az_q;
      upright_q[write_window]   <= clamp_upright_q;
      if ($signed(clamp_el_q) < $signed(el_first_q)) begin
        corner_el_q[write_window]   <= ANGLE_W'(el_first_q);
        bottom_edge_q[write_window] <= 1'b1;
        top_edge_q[write_window]    <= (clamp_top_q == el_first_q);
      end else begin
        corner_el_q[write_window]   <= ANGLE_W'(clamp_el_q);
        bottom_edge_q[write_window] <= (clamp_el_q == el_first_q);
        top_edge_q[write_window]    <= (clamp_el_q == clamp_top_q);
      end
    end
  end

  assign corner_az_o   = corner_az_q;
  assign corner_el_o   = corner_el_q;
  assign upright_o     = upright_q;
  assign bottom_edge_o = bottom_edge_q;
  assign top_edge_o    = top_edge_q;

endmodule
