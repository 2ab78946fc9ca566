// Coarse-to-fine valley search and track sequencer.
module fg_valley
  import fg_pkg::*;
#(
  parameter int unsigned N            = 16,
  parameter int unsigned M_MAX        = 6,
  parameter int unsigned SPEC_II      = 1,
  parameter int unsigned PIPE_LATENCY = 63,  // point to pval, steering and spectrum
  parameter int unsigned POL_LATENCY  = 133  // point to its polarization state
) (
  input logic              clk_i,
  input logic              rst_ni,
        fg_sub_if.stage    sub,
        fg_point_if.src    point,
        fg_pval_if.dst     pval,
        fg_pol_if.dst      pol,
        fg_cmpl_if.src     result,
        fg_dump_if.src     dump,
        fg_stat_if.stage_b stat
);

  localparam int unsigned SETUP_STEPS = WIN_W;  // serial multiply, one bit a clock
  localparam int unsigned SETUP_CLOCKS = SETUP_STEPS + 2;
  localparam int unsigned PLAN_CLOCKS = M_MAX + 3;
  localparam int unsigned MERGE_CLOCKS = 4 * M_MAX + 3;  // pool read and comparator bank
  localparam int unsigned FINISH_CLOCKS = 3;
  localparam int unsigned DRAIN_CLOCKS = PIPE_LATENCY + 7;  // last point to settled lists
  localparam int unsigned POL_PLAN_CLOCKS = 2;
  localparam int unsigned POL_DRAIN_CLOCKS = POL_LATENCY + 2 - SPEC_II;  // last state taken
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned EL_W = ANGLE_W + WIN_W + 3;  // signed elevation arithmetic
  localparam int unsigned AZ_W = ANGLE_W + 2;  // signed azimuth arithmetic
  localparam int unsigned PRODUCTS = 4;
  localparam int unsigned PRODUCT_W = ANGLE_W + WIN_W;  // step times a window count
  localparam int unsigned WINDOW_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam int unsigned WINDOWS = 1 << WINDOW_W;  // window index range, padded
  localparam int unsigned II_W = (SPEC_II > 1) ? $clog2(SPEC_II) : 1;
  localparam int unsigned DIFF_W = ANGLE_W + 2;  // signed angle differences of the merge
  localparam logic [AZ_W-1:0] CIRCLE = AZ_W'(FULL_CIRCLE);
  localparam logic [PRODUCT_W-1:0] SEP_LIMIT = PRODUCT_W'(1 << ANGLE_W);  // beyond any difference

  // PASSES AND STATES
  typedef enum logic [1:0] {
    PASS_COARSE = 2'd0,
    PASS_MID    = 2'd1,
    PASS_FINE   = 2'd2,
    PASS_POL    = 2'd3
  } pass_e;

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_SETUP  = 3'd1,
    ST_PLAN   = 3'd2,
    ST_ISSUE  = 3'd3,
    ST_DRAIN  = 3'd4,
    ST_FINISH = 3'd5,
    ST_DONE   = 3'd6,
    ST_MERGE  = 3'd7
  } state_e;

  // Point tag, returned unchanged with the spectrum code.
  typedef struct packed {
    pass_e                 pass;
    logic [2:0]            window;
    logic                  win_first;
    logic                  col_first;
    logic                  pass_last;
    logic                  spare;
    logic [EL_COUNT_W-1:0] row;
  } tag_t;

  state_e                          state_q;
  pass_e                           pass_q;
  logic   [COUNT_W-1:0]            count_q;  // clocks left in SETUP, PLAN, DRAIN and FINISH

  // DWELL CAPTURE
  grid_t                           grid_q;
  logic                            automatic_q;
  logic   [FLOOR_W-1:0]            depth_thresh_q;
  logic   [  DIM_W-1:0]            sources_max_q;
  logic   [  SEQ_W-1:0]            seq_q;
  logic   [   ID_W-1:0]            dwell_id_q;
  logic   [ FLAG_W-1:0]            flags_q;
  logic   [  DIM_W-1:0]            dim_q;
  logic   [  EXP_W-1:0]            exponent_q;
  logic   [  LEN_W-1:0]            snapshots_q;
  logic   [ TIME_W-1:0]            start_time_q;
  logic   [ TIME_W-1:0]            end_time_q;
  logic   [       31:0]            end_cycle_q;
  logic   [      N-1:0][EIG_W-1:0] eig_q;
  logic                            dump_request_q;
  logic                            track_q;
  logic                            launch;

  assign launch = sub.start && (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (launch) begin
      grid_q         <= sub.ctx.grid;
      automatic_q    <= (sub.ctx.desc.sources == '0);
      depth_thresh_q <= sub.ctx.thresh.depth_thresh;
      sources_max_q  <= sub.sources_max;
      seq_q          <= sub.ctx.seq;
      dwell_id_q     <= sub.ctx.desc.dwell_id;
      flags_q        <= sub.ctx.flags | (FLAG_W'(sub.noise_form) << FLAG_NOISE_FORM);
      dim_q          <= sub.dim;
      exponent_q     <= sub.exponent;
      snapshots_q    <= sub.ctx.desc.snapshots;
      start_time_q   <= sub.ctx.desc.start_time;
      end_time_q     <= sub.ctx.end_time;
      end_cycle_q    <= sub.ctx.end_cycle;
      eig_q          <= sub.eig;
      dump_request_q <= sub.ctx.desc.dump;
      track_q        <= sub.ctx.desc.track;
    end
  end

  // SEED TABLE
  logic                             seed_write;
  logic    [M_MAX-1:0]              seed_valid;
  logic    [SEQ_W-1:0]              seed_seq;
  logic    [M_MAX-1:0][ANGLE_W-1:0] seed_az;
  logic    [M_MAX-1:0][ANGLE_W-1:0] seed_el;
  logic    [M_MAX-1:0][ANGLE_W-1:0] result_az;
  logic    [M_MAX-1:0][ANGLE_W-1:0] result_el;
  record_t                          record_q;

  // A result with sources replaces the seeds. A search that finds none
  // empties them, unless it has the dead, zero or det G low flag, because
  // such a dwell could not have seen the emitters.
  assign seed_write = result.valid && ((record_q.sources != '0) ||
                      !(record_q.flags[FLAG_TRACK] || record_q.flags[FLAG_DEAD] ||
                        record_q.flags[FLAG_ZERO] || record_q.flags[FLAG_DETG_LOW]));

  always_comb begin
    for (int i = 0; i < M_MAX; i++) begin
      result_az[i] = record_q.az[i];
      result_el[i] = record_q.el[i];
    end
  end

  fg_valley_seeds #(
    .M_MAX(M_MAX)
  ) u_seeds (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_i      (seed_write),
    .write_count_i(record_q.sources),
    .write_seq_i  (record_q.seq),
    .write_az_i   (result_az),
    .write_el_i   (result_el),
    .copy_i       (launch && sub.ctx.desc.track),
    .fill_az_i    (sub.ctx.grid.az_start),
    .fill_el_i    (sub.ctx.grid.el_start),
    .seed_valid_o (seed_valid),
    .seed_seq_o   (seed_seq),
    .seed_az_o    (seed_az),
    .seed_el_o    (seed_el)
  );

  // SETUP
  // Window spans and the top of the elevation range come from a shift-add
  // multiply over SETUP_STEPS clocks.
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] mul_sum_q;
  logic [PRODUCTS-1:0][PRODUCT_W-1:0] mul_part_q;
  logic [PRODUCTS-1:0][    WIN_W-1:0] mul_bits_q;
  logic [    EL_W-1:0]                el_first_q;  // lowest row of the range
  logic [    EL_W-1:0]                el_last_q;  // highest row of the range
  logic [    EL_W-1:0]                fine_half_q;
  logic [    EL_W-1:0]                fine_top_q;  // lowest row of a window ending on el_last
  logic [    EL_W-1:0]                mid_half_q;
  logic [    EL_W-1:0]                mid_top_q;
  logic [ ANGLE_W-1:0]                coarse_az_q;  // first issued coarse column
  logic [  DIFF_W-1:0]                merge_sep_q;
  logic [AZ_COUNT_W:0]                coarse_cols_q;
  logic [    AZ_W-1:0]                az_back;

  assign az_back = AZ_W'(grid_q.az_start) - AZ_W'(grid_q.az_step);

  always_ff @(posedge clk_i) begin
    if (launch) begin
      mul_sum_q     <= '0;
      mul_part_q[0] <= PRODUCT_W'(sub.ctx.grid.el_step);
      mul_part_q[1] <= PRODUCT_W'(sub.ctx.grid.fine_step);
      mul_part_q[2] <= PRODUCT_W'(sub.ctx.grid.mid_step);
      mul_part_q[3] <= PRODUCT_W'(sub.ctx.grid.fine_step);
      mul_bits_q[0] <= WIN_W'(sub.ctx.grid.el_count - 1'b1);
      mul_bits_q[1] <= sub.ctx.grid.fine_size >> 1;
      mul_bits_q[2] <= sub.ctx.grid.mid_size >> 1;
      mul_bits_q[3] <= WIN_W'(sub.ctx.thresh.merge_sep);
      el_first_q    <= EL_W'(sub.ctx.grid.el_start);
      if (sub.ctx.grid.full_circle) begin
        coarse_cols_q <= {1'b0, sub.ctx.grid.az_count} + (AZ_COUNT_W + 1)'(2);
      end else begin
        coarse_cols_q <= {1'b0, sub.ctx.grid.az_count};
      end
    end else if (state_q == ST_SETUP) begin
      // first coarse column, from the captured grid
      if (grid_q.full_circle) begin
        coarse_az_q <= ANGLE_W'(az_back[AZ_W-1] ? az_back + CIRCLE : az_back);
      end else begin
        coarse_az_q <= grid_q.az_start;
      end

      for (int i = 0; i < PRODUCTS; i++) begin
        if (mul_bits_q[i][0]) begin
          mul_sum_q[i] <= mul_sum_q[i] + mul_part_q[i];
        end
        mul_part_q[i] <= mul_part_q[i] << 1;
        mul_bits_q[i] <= mul_bits_q[i] >> 1;
      end
      if (count_q == 2) begin
        el_last_q   <= el_first_q + EL_W'(mul_sum_q[0]);
        fine_half_q <= EL_W'(mul_sum_q[1]);
        mid_half_q  <= EL_W'(mul_sum_q[2]);
        merge_sep_q <= DIFF_W'((mul_sum_q[3] > SEP_LIMIT) ? SEP_LIMIT : mul_sum_q[3]);
      end
      if (count_q == 1) begin
        fine_top_q <= el_last_q - (fine_half_q << 1);
        mid_top_q  <= el_last_q - (mid_half_q << 1);
      end
    end
  end

  // COARSE AND MIDDLE RESULTS
  logic [   M_MAX-1:0]              coarse_valid;
  logic [   M_MAX-1:0][ANGLE_W-1:0] coarse_az;
  logic [   M_MAX-1:0][ANGLE_W-1:0] coarse_el;
  logic [   M_MAX-1:0][ANGLE_W-1:0] mid_az;
  logic [   M_MAX-1:0][ANGLE_W-1:0] mid_el;
  logic [   M_MAX-1:0]              fine_valid;
  logic [   M_MAX-1:0][PCODE_W-1:0] fine_pcode;
  logic [   M_MAX-1:0][ANGLE_W-1:0] fine_az;
  logic [   M_MAX-1:0][ANGLE_W-1:0] fine_el;

  // WINDOW PLAN
  // One window enters the plan pipeline per clock. An empty coarse entry is
  // centred on the first grid point, and its windows run for timing only.
  logic [   M_MAX-1:0][ANGLE_W-1:0] plan_az_q;
  logic [   M_MAX-1:0][   EL_W-1:0] plan_el_q;
  logic [   M_MAX-1:0]              bottom_edge_q;
  logic [   M_MAX-1:0]              top_edge_q;

  logic [         2:0]              plan_valid_q;
  logic [         2:0][        2:0] plan_window_q;
  logic [         2:0]              plan_next;
  logic [WINDOW_W-1:0]              plan_index;
  logic                             pol_plan;
  logic [ ANGLE_W-1:0]              centre_az_q;
  logic [ ANGLE_W-1:0]              centre_el_q;
  logic [    AZ_W-1:0]              low_az_q;
  logic [    EL_W-1:0]              low_el_q;
  logic [ ANGLE_W-1:0]              wrap_az_q;
  logic [    EL_W-1:0]              clamp_el_q;
  logic [    EL_W-1:0]              half_q;
  logic [    EL_W-1:0]              top_q;

  // Window arrays are read through copies padded to the index range.
  logic [ WINDOWS-1:0]              coarse_valid_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] coarse_az_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] coarse_el_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] mid_az_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] mid_el_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] plan_az_all;
  logic [ WINDOWS-1:0][   EL_W-1:0] plan_el_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] seed_az_all;
  logic [ WINDOWS-1:0][ANGLE_W-1:0] seed_el_all;

  assign coarse_valid_all = WINDOWS'(coarse_valid);
  assign coarse_az_all    = (WINDOWS * ANGLE_W)'(coarse_az);
  assign coarse_el_all    = (WINDOWS * ANGLE_W)'(coarse_el);
  assign mid_az_all       = (WINDOWS * ANGLE_W)'(mid_az);
  assign mid_el_all       = (WINDOWS * ANGLE_W)'(mid_el);
  assign plan_az_all      = (WINDOWS * ANGLE_W)'(plan_az_q);
  assign plan_el_all      = (WINDOWS * EL_W)'(plan_el_q);
  assign seed_az_all      = (WINDOWS * ANGLE_W)'(seed_az);
  assign seed_el_all      = (WINDOWS * ANGLE_W)'(seed_el);

  assign plan_next        = 3'(PLAN_CLOCKS - count_q);
  assign plan_index       = (32'(plan_next) < M_MAX) ? WINDOW_W'(plan_next) : '0;
  assign pol_plan         = (state_q == ST_PLAN) && (pass_q == PASS_POL) &&
                            (count_q == COUNT_W'(POL_PLAN_CLOCKS));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plan_valid_q <= '0;
    end else begin
      plan_valid_q <= {
        plan_valid_q[1:0], (state_q == ST_PLAN) && (pass_q != PASS_POL) && (32'(plan_next) < M_MAX)
      };
    end
  end

  // The span of the pass is registered off the pass select, which is set a
  // clock before the first window needs it.
  always_ff @(posedge clk_i) begin
    half_q <= (pass_q == PASS_MID) ? mid_half_q : fine_half_q;
    top_q  <= (pass_q == PASS_MID) ? mid_top_q : fine_top_q;
  end

  always_ff @(posedge clk_i) begin
    plan_window_q <= {plan_window_q[1:0], plan_next};

    // centre
    if (track_q) begin
      centre_az_q <= seed_az_all[plan_index];
      centre_el_q <= seed_el_all[plan_index];
    end else if (pass_q == PASS_FINE && grid_q.mid_size != '0) begin
      centre_az_q <= mid_az_all[plan_index];
      centre_el_q <= mid_el_all[plan_index];
    end else if (coarse_valid_all[plan_index]) begin
      centre_az_q <= coarse_az_all[plan_index];
      centre_el_q <= coarse_el_all[plan_index];
    end else begin
      centre_az_q <= grid_q.az_start;
      centre_el_q <= grid_q.el_start;
    end

    // lower corner
    low_az_q   <= AZ_W'(centre_az_q) - AZ_W'(half_q);
    low_el_q   <= EL_W'(centre_el_q) - half_q;

    // azimuth wrap, elevation shift
    wrap_az_q  <= ANGLE_W'(low_az_q[AZ_W-1] ? low_az_q + CIRCLE : low_az_q);
    clamp_el_q <= ($signed(low_el_q) < $signed(top_q)) ? low_el_q : top_q;

    // The polarization pass takes the merged list as single points. Empty
    // entries are issued at the first grid point, and their states are dropped.
    if (pol_plan) begin
      for (int i = 0; i < M_MAX; i++) begin
        plan_az_q[i] <= fine_valid[i] ? fine_az[i] : grid_q.az_start;
        plan_el_q[i] <= EL_W'(fine_valid[i] ? fine_el[i] : grid_q.el_start);
      end
    end else if (plan_valid_q[2]) begin
      plan_az_q[WINDOW_W'(plan_window_q[2])] <= wrap_az_q;
      if ($signed(clamp_el_q) < $signed(el_first_q)) begin
        plan_el_q[WINDOW_W'(plan_window_q[2])]     <= el_first_q;
        bottom_edge_q[WINDOW_W'(plan_window_q[2])] <= 1'b1;
        top_edge_q[WINDOW_W'(plan_window_q[2])]    <= (top_q == el_first_q);
      end else begin
        plan_el_q[WINDOW_W'(plan_window_q[2])]     <= clamp_el_q;
        bottom_edge_q[WINDOW_W'(plan_window_q[2])] <= (clamp_el_q == el_first_q);
        top_edge_q[WINDOW_W'(plan_window_q[2])]    <= (clamp_el_q == top_q);
      end
    end
  end

  // POINT GENERATOR
  logic [      II_W-1:0] phase_q;
  logic [           2:0] window_q;
  logic [  AZ_COUNT_W:0] column_q;
  logic [EL_COUNT_W-1:0] row_q;
  logic [   ANGLE_W-1:0] az_q;
  logic [   ANGLE_W-1:0] el_q;
  logic [   ANGLE_W-1:0] el_base_q;
  logic                  issued_q;  // last point of the pass is out

  logic                  issue;
  logic [  AZ_COUNT_W:0] column_last_q;
  logic [EL_COUNT_W-1:0] row_last_q;
  logic [   ANGLE_W-1:0] az_step_q;
  logic [   ANGLE_W-1:0] el_step_q;
  logic                  last_row;
  logic                  last_column;
  logic                  last_window;
  logic [      AZ_W-1:0] az_sum;
  logic [   ANGLE_W-1:0] az_next;
  logic [           2:0] window_next;
  logic                  pass_done;  // ISSUE lasts exactly SPEC_II clocks a point

  // The shape of the pass is registered off the pass select, which is set at
  // least four clocks before the first point of the pass.
  always_ff @(posedge clk_i) begin
    case (pass_q)
      PASS_COARSE: begin
        column_last_q <= coarse_cols_q - 1'b1;
        row_last_q    <= grid_q.el_count - 1'b1;
        az_step_q     <= grid_q.az_step;
        el_step_q     <= grid_q.el_step;
      end
      PASS_POL: begin
        column_last_q <= '0;
        row_last_q    <= '0;
        az_step_q     <= '0;
        el_step_q     <= '0;
      end
      PASS_MID: begin
        column_last_q <= (AZ_COUNT_W + 1)'(grid_q.mid_size - 1'b1);
        row_last_q    <= grid_q.mid_size - 1'b1;
        az_step_q     <= grid_q.mid_step;
        el_step_q     <= grid_q.mid_step;
      end
      default: begin
        column_last_q <= (AZ_COUNT_W + 1)'(grid_q.fine_size - 1'b1);
        row_last_q    <= grid_q.fine_size - 1'b1;
        az_step_q     <= grid_q.fine_step;
        el_step_q     <= grid_q.fine_step;
      end
    endcase
  end

  assign issue = (state_q == ST_ISSUE) && (phase_q == '0) && !issued_q;
  assign last_row = (row_q == row_last_q);
  assign last_column = (column_q == column_last_q);
  assign last_window = (pass_q == PASS_COARSE) || (32'(window_q) == M_MAX - 1);
  assign az_sum = AZ_W'(az_q) + AZ_W'(az_step_q);
  assign az_next = ANGLE_W'((az_sum >= CIRCLE) ? az_sum - CIRCLE : az_sum);
  assign window_next = window_q + 1'b1;
  assign pass_done   = (32'(phase_q) == SPEC_II - 1) &&
                       (issued_q || (issue && last_row && last_column && last_window));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issued_q <= 1'b0;
      phase_q  <= '0;
    end else if (state_q != ST_ISSUE) begin
      issued_q <= 1'b0;
      phase_q  <= '0;
    end else begin
      if (issue && last_row && last_column && last_window) begin
        issued_q <= 1'b1;
      end
      phase_q <= (32'(phase_q) == SPEC_II - 1) ? '0 : phase_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q != ST_ISSUE) begin
      window_q <= '0;
      column_q <= '0;
      row_q    <= '0;
      if (pass_q == PASS_COARSE) begin
        az_q      <= coarse_az_q;
        el_q      <= grid_q.el_start;
        el_base_q <= grid_q.el_start;
      end else begin
        az_q      <= plan_az_q[0];
        el_q      <= ANGLE_W'(plan_el_q[0]);
        el_base_q <= ANGLE_W'(plan_el_q[0]);
      end
    end else if (issue) begin
      if (!last_row) begin
        row_q <= row_q + 1'b1;
        el_q  <= el_q + el_step_q;
      end else if (!last_column) begin
        row_q    <= '0;
        column_q <= column_q + 1'b1;
        az_q     <= az_next;
        el_q     <= el_base_q;
      end else if (!last_window) begin
        row_q     <= '0;
        column_q  <= '0;
        window_q  <= window_next;
        az_q      <= plan_az_all[WINDOW_W'(window_next)];
        el_q      <= ANGLE_W'(plan_el_all[WINDOW_W'(window_next)]);
        el_base_q <= ANGLE_W'(plan_el_all[WINDOW_W'(window_next)]);
      end
    end
  end

  // POINT OUTPUT
  tag_t point_tag;

  assign point_tag = '{
      pass: pass_q,
      window: window_q,
      win_first: (row_q == '0) && (column_q == '0),
      col_first: (row_q == '0),
      pass_last: last_row && last_column && last_window,
      spare: 1'b0,
      row: row_q
    };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      point.valid <= 1'b0;
    end else begin
      point.valid <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      point.az   <= az_q;
      point.el   <= el_q;
      point.meta <= point_tag;
    end
  end

  // MERGE START
  // The pool has settled after the last drain clock of the fine pass, so the
  // merge reads it from the next clock.
  logic merge_start;

  assign merge_start = (state_q == ST_DRAIN) && (pass_q == PASS_FINE) && (count_q == 1);

  // SPECTRUM STREAM
  // The spare tag bit returns unread. The codes of the polarization pass
  // only feed the checker, so the scan never sees them.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t pval_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic scan_point;
  logic [M_MAX-1:0] window_real_q;  // window whose valleys enter the pool

  // The coarse list settles in the coarse drain, long before the first fine
  // valley, so its valid bits are registered here.
  always_ff @(posedge clk_i) begin
    window_real_q <= track_q ? seed_valid : coarse_valid;
  end

  assign pval_tag   = tag_t'(pval.meta);
  assign scan_point = pval.valid && (state_q != ST_IDLE) && (pval_tag.pass != PASS_POL);

  fg_valley_scan #(
    .M_MAX (M_MAX),
    .DIFF_W(DIFF_W)
  ) u_scan (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .clear_i          (launch),
    .full_circle_i    (grid_q.full_circle),
    .az_count_i       (grid_q.az_count),
    .el_count_i       (grid_q.el_count),
    .el_start_i       (grid_q.el_start),
    .el_step_i        (grid_q.el_step),
    .fine_size_i      (grid_q.fine_size),
    .window_real_i    (window_real_q),
    .bottom_edge_i    (bottom_edge_q),
    .top_edge_i       (top_edge_q),
    .point_valid_i    (scan_point),
    .point_pcode_i    (pval.pcode),
    .point_az_i       (pval.az),
    .point_el_i       (pval.el),
    .point_coarse_i   (pval_tag.pass == PASS_COARSE),
    .point_mid_i      (pval_tag.pass == PASS_MID),
    .point_fine_i     (pval_tag.pass == PASS_FINE),
    .point_window_i   (pval_tag.window),
    .point_win_first_i(pval_tag.win_first),
    .point_col_first_i(pval_tag.col_first),
    .point_pass_last_i(pval_tag.pass_last),
    .point_row_i      (pval_tag.row),
    .merge_start_i    (merge_start),
    .merge_sep_i      (merge_sep_q),
    .coarse_valid_o   (coarse_valid),
    .coarse_az_o      (coarse_az),
    .coarse_el_o      (coarse_el),
    .mid_az_o         (mid_az),
    .mid_el_o         (mid_el),
    .fine_valid_o     (fine_valid),
    .fine_pcode_o     (fine_pcode),
    .fine_az_o        (fine_az),
    .fine_el_o        (fine_el)
  );

  // SPECTRUM DUMP
  // Coarse codes leave in grid order. A full circle drops its first issued
  // column, which is the last grid column, and the repeated first column.
  logic [AZ_COUNT_W:0] dump_column_q;  // issued column of the returned point
  logic [AZ_COUNT_W:0] dump_column;
  logic [AZ_COUNT_W:0] dump_index;  // grid column
  logic                dump_point;

  always_comb begin
    dump_column = dump_column_q;
    if (pval_tag.win_first) begin
      dump_column = '0;
    end else if (pval_tag.col_first) begin
      dump_column = dump_column_q + 1'b1;
    end
  end

  assign dump_index = dump_column - (AZ_COUNT_W + 1)'(grid_q.full_circle);
  assign dump_point = pval.valid && (state_q != ST_IDLE) && (pval_tag.pass == PASS_COARSE);

  always_ff @(posedge clk_i) begin
    if (dump_point) begin
      dump_column_q <= dump_column;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dump.start <= 1'b0;
      dump.valid <= 1'b0;
    end else begin
      dump.start <= launch;
      dump.valid <= dump_point && dump_request_q && (dump_index < {1'b0, grid_q.az_count});
    end
  end

  always_ff @(posedge clk_i) begin
    if (dump_point) begin
      dump.code <= pval.pcode;
      dump.last <= (dump_index == {1'b0, grid_q.az_count - 1'b1}) &&
                   (pval_tag.row == grid_q.el_count - 1'b1);
    end
  end

  assign dump.request  = dump_request_q;
  assign dump.seq      = seq_q;
  assign dump.dwell_id = dwell_id_q;

  // SEQUENCER
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_IDLE;
      pass_q  <= PASS_COARSE;
      count_q <= '0;
    end else begin
      if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (sub.start) begin
            state_q <= ST_SETUP;
            pass_q  <= sub.ctx.desc.track ? PASS_FINE : PASS_COARSE;
            count_q <= COUNT_W'(SETUP_CLOCKS);
          end
        end
        ST_SETUP: begin
          // A track dwell places its fine windows straight after the setup.
          if (count_q == 1) begin
            if (track_q) begin
              state_q <= ST_PLAN;
              count_q <= COUNT_W'(PLAN_CLOCKS);
            end else begin
              state_q <= ST_ISSUE;
            end
          end
        end
        ST_PLAN: begin
          if (count_q == 1) begin
            state_q <= ST_ISSUE;
          end
        end
        ST_ISSUE: begin
          if (pass_done) begin
            state_q <= ST_DRAIN;
            // An open coarse grid adds one virtual column to the drain.
            if (pass_q == PASS_POL) begin
              count_q <= COUNT_W'(POL_DRAIN_CLOCKS);
            end else if (pass_q == PASS_COARSE && !grid_q.full_circle) begin
              count_q <= COUNT_W'(DRAIN_CLOCKS) + COUNT_W'(grid_q.el_count);
            end else begin
              count_q <= COUNT_W'(DRAIN_CLOCKS);
            end
          end
        end
        ST_DRAIN: begin
          if (count_q == 1) begin
            if (pass_q == PASS_POL) begin
              state_q <= ST_FINISH;
              count_q <= COUNT_W'(FINISH_CLOCKS);
            end else if (pass_q == PASS_FINE) begin
              state_q <= ST_MERGE;
              count_q <= COUNT_W'(MERGE_CLOCKS);
            end else begin
              state_q <= ST_PLAN;
              count_q <= COUNT_W'(PLAN_CLOCKS);
              if (pass_q == PASS_COARSE && grid_q.mid_size != '0) begin
                pass_q <= PASS_MID;
              end else begin
                pass_q <= PASS_FINE;
              end
            end
          end
        end
        ST_MERGE: begin
          if (count_q == 1) begin
            state_q <= ST_PLAN;
            pass_q  <= PASS_POL;
            count_q <= COUNT_W'(POL_PLAN_CLOCKS);
          end
        end
        ST_FINISH: begin
          if (count_q == 1) begin
            state_q <= ST_DONE;
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // POLARIZATION STATES
  // The states arrive in list order, one for each entry.
  logic [   WINDOW_W-1:0]           pol_index_q;
  logic [      M_MAX-1:0][POL_W-1:0] pol_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || launch) begin
      pol_index_q <= '0;
    end else if (pol.valid) begin
      pol_index_q <= pol_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pol.valid) begin
      pol_q[pol_index_q] <= pol.state;
    end
  end

  // SOURCE COUNT AND RECORD
  logic [ M_MAX-1:0] deep;
  logic [ DIM_W-1:0] found_q;
  logic [ DIM_W-1:0] reported_q;
  logic [FLAG_W-1:0] track_flags;

  assign track_flags = (FLAG_W'(track_q) << FLAG_TRACK) |
                       (FLAG_W'(track_q && !seed_valid[0]) << FLAG_SEEDS_EMPTY);

  always_comb begin
    for (int i = 0; i < M_MAX; i++) begin
      deep[i] = fine_valid[i] && (!automatic_q || fine_pcode[i] < depth_thresh_q);
    end
  end

  // The accepted list is sorted, so the deep entries form a prefix.
  always_ff @(posedge clk_i) begin
    found_q    <= DIM_W'($countones(deep));
    reported_q <= (found_q < sources_max_q) ? found_q : sources_max_q;
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ST_FINISH) begin
      record_q            <= '0;
      record_q.seq        <= seq_q;
      record_q.dwell_id   <= dwell_id_q;
      record_q.flags      <= flags_q | track_flags;
      record_q.seed_seq   <= track_q ? seed_seq : '0;
      record_q.sources    <= reported_q;
      record_q.dim        <= dim_q;
      record_q.exponent   <= exponent_q;
      record_q.snapshots  <= snapshots_q;
      record_q.start_time <= start_time_q;
      record_q.end_time   <= end_time_q;
      record_q.end_cycle  <= end_cycle_q;
      for (int i = 0; i < N; i++) begin
        record_q.eig[i] <= eig_q[i];
      end
      for (int i = 0; i < M_MAX; i++) begin
        if (32'(i) < 32'(reported_q)) begin
          record_q.az[i]    <= fine_az[i];
          record_q.el[i]    <= fine_el[i];
          record_q.depth[i] <= fine_pcode[i];
          record_q.pol[i]   <= pol_q[i];
        end
      end
    end
  end

  // OUTPUTS
  assign sub.busy          = (state_q != ST_IDLE);
  assign stat.stage_b_busy = (state_q != ST_IDLE);
  assign result.valid      = (state_q == ST_DONE);
  assign result.kind       = CMPL_RESULT;
  assign result.record     = record_q;

endmodule
