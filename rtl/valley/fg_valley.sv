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
  localparam int unsigned RECENTRE_PLAN_CLOCKS = M_MAX + 5;  // trigger read and select
  localparam int unsigned MERGE_CLOCKS = 4 * M_MAX + 3;  // pool read and comparator bank
  localparam int unsigned FINISH_CLOCKS = 3;
  localparam int unsigned DRAIN_CLOCKS = PIPE_LATENCY + 7;  // last point to settled lists
  localparam int unsigned POL_PLAN_CLOCKS = 2;
  localparam int unsigned POL_DRAIN_CLOCKS = POL_LATENCY + 2 - SPEC_II;  // last state taken
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned AZ_W = ANGLE_W + 2;  // signed azimuth arithmetic
  localparam int unsigned WINDOW_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam int unsigned WINDOWS = 1 << WINDOW_W;  // window index range, padded
  localparam int unsigned II_W = (SPEC_II > 1) ? $clog2(SPEC_II) : 1;
  localparam int unsigned DIFF_W = ANGLE_W + 2;  // signed angle differences of the merge
  localparam logic [AZ_W-1:0] CIRCLE = AZ_W'(FULL_CIRCLE);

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
    logic                  recentre;  // fine pass field, point of a re-centre window
    logic [EL_COUNT_W-1:0] row;
  } tag_t;

  state_e                          state_q;
  pass_e                           pass_q;
  logic   [COUNT_W-1:0]            count_q;  // clocks left in SETUP, PLAN, DRAIN and FINISH
  logic                            recentre_q;  // the fine pass is the re-centre pass

  // DWELL CAPTURE
  grid_t                           grid_q;
  logic                            recentre_on_q;
  logic   [  SEQ_W-1:0]            seq_q;
  logic   [   ID_W-1:0]            dwell_id_q;
  logic                            dump_request_q;
  logic                            track_q;
  logic                            launch;

  assign launch = sub.start && (state_q == ST_IDLE);

  always_ff @(posedge clk_i) begin
    if (launch) begin
      grid_q         <= sub.ctx.grid;
      recentre_on_q  <= (sub.ctx.grid.recentre_along != '0);
      seq_q          <= sub.ctx.seq;
      dwell_id_q     <= sub.ctx.desc.dwell_id;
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
  record_t                          record;

  // A result with sources replaces the seeds. A search that finds none
  // empties them, unless it has the dead, zero or det G low flag, because
  // such a dwell could not have seen the emitters.
  assign seed_write = result.valid && ((record.sources != '0) ||
                      !(record.flags[FLAG_TRACK] || record.flags[FLAG_DEAD] ||
                        record.flags[FLAG_ZERO] || record.flags[FLAG_DETG_LOW]));

  always_comb begin
    for (int i = 0; i < M_MAX; i++) begin
      result_az[i] = record.az[i];
      result_el[i] = record.el[i];
    end
  end

  fg_valley_seeds #(
    .M_MAX(M_MAX)
  ) u_seeds (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .write_i      (seed_write),
    .write_count_i(record.sources),
    .write_seq_i  (record.seq),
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

  // FIRST COARSE COLUMN
  // A full circle issues the last grid column first, formed during setup from
  // the captured grid.
  logic [ANGLE_W-1:0] coarse_az_q;
  logic [   AZ_W-1:0] az_back;
  logic [AZ_COUNT_W:0] coarse_cols_q;

  assign az_back = AZ_W'(grid_q.az_start) - AZ_W'(grid_q.az_step);

  always_ff @(posedge clk_i) begin
    if (launch) begin
      if (sub.ctx.grid.full_circle) begin
        coarse_cols_q <= {1'b0, sub.ctx.grid.az_count} + (AZ_COUNT_W + 1)'(2);
      end else begin
        coarse_cols_q <= {1'b0, sub.ctx.grid.az_count};
      end
    end else if (state_q == ST_SETUP) begin
      if (grid_q.full_circle) begin
        coarse_az_q <= ANGLE_W'(az_back[AZ_W-1] ? az_back + CIRCLE : az_back);
      end else begin
        coarse_az_q <= grid_q.az_start;
      end
    end
  end

  // LISTS
  logic [M_MAX-1:0]              coarse_valid;
  logic [M_MAX-1:0][ANGLE_W-1:0] coarse_az;
  logic [M_MAX-1:0][ANGLE_W-1:0] coarse_el;
  logic [M_MAX-1:0][ANGLE_W-1:0] mid_az;
  logic [M_MAX-1:0][ANGLE_W-1:0] mid_el;
  logic [M_MAX-1:0]              edge_hit;
  logic [M_MAX-1:0][ANGLE_W-1:0] edge_az;
  logic [M_MAX-1:0][ANGLE_W-1:0] edge_el;
  logic [M_MAX-1:0][        3:0] edge_side;
  logic [M_MAX-1:0]              fine_valid;
  logic [M_MAX-1:0][PCODE_W-1:0] fine_pcode;
  logic [M_MAX-1:0][ANGLE_W-1:0] fine_az;
  logic [M_MAX-1:0][ANGLE_W-1:0] fine_el;

  // WINDOW PLAN
  logic [ DIFF_W-1:0]              merge_sep;
  logic [  M_MAX-1:0]              window_real;
  logic [  M_MAX-1:0]              trigger;
  logic [  M_MAX-1:0]              upright;
  logic [  M_MAX-1:0]              bottom_edge;
  logic [  M_MAX-1:0]              top_edge;
  logic [  M_MAX-1:0][ANGLE_W-1:0] plan_az;
  logic [  M_MAX-1:0][ANGLE_W-1:0] plan_el;
  logic [WINDOWS-1:0][ANGLE_W-1:0] plan_az_all;
  logic [WINDOWS-1:0][ANGLE_W-1:0] plan_el_all;
  logic [WINDOWS-1:0]              upright_all;
  logic                            pol_plan;

  assign pol_plan = (state_q == ST_PLAN) && (pass_q == PASS_POL) &&
                    (count_q == COUNT_W'(POL_PLAN_CLOCKS));

  fg_valley_plan #(
    .M_MAX (M_MAX),
    .DIFF_W(DIFF_W)
  ) u_plan (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .launch_i      (launch),
    .start_grid_i  (sub.ctx.grid),
    .start_sep_i   (sub.ctx.thresh.merge_sep),
    .setup_i       (state_q == ST_SETUP),
    .grid_i        (grid_q),
    .track_i       (track_q),
    .plan_i        ((state_q == ST_PLAN) && (pass_q != PASS_POL)),
    .mid_i         (pass_q == PASS_MID),
    .recentre_i    (recentre_q),
    .copy_merged_i (pol_plan),
    .coarse_valid_i(coarse_valid),
    .coarse_az_i   (coarse_az),
    .coarse_el_i   (coarse_el),
    .mid_az_i      (mid_az),
    .mid_el_i      (mid_el),
    .seed_valid_i  (seed_valid),
    .seed_az_i     (seed_az),
    .seed_el_i     (seed_el),
    .edge_hit_i    (edge_hit),
    .edge_az_i     (edge_az),
    .edge_el_i     (edge_el),
    .edge_side_i   (edge_side),
    .merged_valid_i(fine_valid),
    .merged_az_i   (fine_az),
    .merged_el_i   (fine_el),
    .merge_sep_o   (merge_sep),
    .window_real_o (window_real),
    .trigger_o     (trigger),
    .upright_o     (upright),
    .bottom_edge_o (bottom_edge),
    .top_edge_o    (top_edge),
    .corner_az_o   (plan_az),
    .corner_el_o   (plan_el)
  );

  // Window arrays are read through copies padded to the index range.
  assign plan_az_all = (WINDOWS * ANGLE_W)'(plan_az);
  assign plan_el_all = (WINDOWS * ANGLE_W)'(plan_el);
  assign upright_all = WINDOWS'(upright);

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
  logic                  window_step;
  logic [  WINDOW_W-1:0] shape_window;
  logic [     WIN_W-1:0] along_last_q;
  logic [     WIN_W-1:0] across_last_q;

  always_ff @(posedge clk_i) begin
    along_last_q  <= grid_q.recentre_along - 1'b1;
    across_last_q <= grid_q.recentre_across - 1'b1;
  end

  // The shape of the pass is registered off the pass select, which is set at
  // least four clocks before the first point of the pass. A re-centre window
  // takes the shape of its orientation, loaded with the window.
  assign window_step  = issue && last_row && last_column && !last_window;
  assign shape_window = (state_q == ST_ISSUE) ? WINDOW_W'(window_next) : '0;

  always_ff @(posedge clk_i) begin
    if (recentre_q) begin
      if (state_q != ST_ISSUE || window_step) begin
        if (upright_all[shape_window]) begin
          column_last_q <= (AZ_COUNT_W + 1)'(across_last_q);
          row_last_q    <= along_last_q;
        end else begin
          column_last_q <= (AZ_COUNT_W + 1)'(along_last_q);
          row_last_q    <= across_last_q;
        end
      end
      az_step_q <= grid_q.fine_step;
      el_step_q <= grid_q.fine_step;
    end else begin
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
        az_q      <= plan_az[0];
        el_q      <= plan_el[0];
        el_base_q <= plan_el[0];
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
        el_q      <= plan_el_all[WINDOW_W'(window_next)];
        el_base_q <= plan_el_all[WINDOW_W'(window_next)];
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
      recentre: recentre_q,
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
  // The pool has settled after the last drain clock of the fine pass, or of
  // the re-centre pass when it runs, so the merge reads it from the next clock.
  logic merge_start;

  assign merge_start = (state_q == ST_DRAIN) && (pass_q == PASS_FINE) && (count_q == 1) &&
                       (recentre_q || !recentre_on_q);

  // SPECTRUM STREAM
  // The codes of the polarization pass only feed the checker, so the scan
  // never sees them.
  tag_t pval_tag;
  logic scan_point;

  assign pval_tag   = tag_t'(pval.meta);
  assign scan_point = pval.valid && (state_q != ST_IDLE) && (pval_tag.pass != PASS_POL);

  logic [4*M_MAX-1:0]                        pool_valid;
  logic [4*M_MAX-1:0][PCODE_W+2*ANGLE_W-1:0] pool_key;
  logic [4*M_MAX-1:0][                  3:0] pool_tag;

  fg_valley_scan #(
    .M_MAX(M_MAX)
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
    .recentre_along_i (grid_q.recentre_along),
    .recentre_across_i(grid_q.recentre_across),
    .bottom_edge_i    (bottom_edge),
    .top_edge_i       (top_edge),
    .upright_i        (upright),
    .window_real_i    (window_real),
    .trigger_i        (trigger),
    .point_valid_i    (scan_point),
    .point_pcode_i    (pval.pcode),
    .point_az_i       (pval.az),
    .point_el_i       (pval.el),
    .point_coarse_i   (pval_tag.pass == PASS_COARSE),
    .point_mid_i      (pval_tag.pass == PASS_MID),
    .point_fine_i     (pval_tag.pass == PASS_FINE),
    .point_recentre_i (pval_tag.recentre),
    .point_window_i   (pval_tag.window),
    .point_win_first_i(pval_tag.win_first),
    .point_col_first_i(pval_tag.col_first),
    .point_pass_last_i(pval_tag.pass_last),
    .point_row_i      (pval_tag.row),
    .coarse_valid_o   (coarse_valid),
    .coarse_az_o      (coarse_az),
    .coarse_el_o      (coarse_el),
    .mid_az_o         (mid_az),
    .mid_el_o         (mid_el),
    .edge_hit_o       (edge_hit),
    .edge_az_o        (edge_az),
    .edge_el_o        (edge_el),
    .edge_side_o      (edge_side),
    .pool_valid_o     (pool_valid),
    .pool_key_o       (pool_key),
    .pool_tag_o       (pool_tag)
  );

  fg_valley_merge #(
    .M_MAX (M_MAX),
    .TAG_W (4),
    .DIFF_W(DIFF_W)
  ) u_merge (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .clear_i      (launch),
    .pool_valid_i (pool_valid),
    .pool_key_i   (pool_key),
    .pool_tag_i   (pool_tag),
    .merge_start_i(merge_start),
    .merge_sep_i  (merge_sep),
    .fine_valid_o (fine_valid),
    .fine_pcode_o (fine_pcode),
    .fine_az_o    (fine_az),
    .fine_el_o    (fine_el)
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
      state_q    <= ST_IDLE;
      pass_q     <= PASS_COARSE;
      count_q    <= '0;
      recentre_q <= 1'b0;
    end else begin
      if (count_q != '0) begin
        count_q <= count_q - 1'b1;
      end
      case (state_q)
        ST_IDLE: begin
          if (sub.start) begin
            state_q    <= ST_SETUP;
            pass_q     <= sub.ctx.desc.track ? PASS_FINE : PASS_COARSE;
            count_q    <= COUNT_W'(SETUP_CLOCKS);
            recentre_q <= 1'b0;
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
            end else if (pass_q == PASS_FINE && recentre_on_q && !recentre_q) begin
              state_q    <= ST_PLAN;
              recentre_q <= 1'b1;
              count_q    <= COUNT_W'(RECENTRE_PLAN_CLOCKS);
            end else if (pass_q == PASS_FINE) begin
              state_q    <= ST_MERGE;
              recentre_q <= 1'b0;
              count_q    <= COUNT_W'(MERGE_CLOCKS);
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

  // RECORD
  fg_valley_record #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_record (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .launch_i      (launch),
    .sources_i     (sub.ctx.desc.sources),
    .depth_thresh_i(sub.ctx.thresh.depth_thresh),
    .flags_i       (sub.ctx.flags),
    .snapshots_i   (sub.ctx.desc.snapshots),
    .start_time_i  (sub.ctx.desc.start_time),
    .end_time_i    (sub.ctx.end_time),
    .end_cycle_i   (sub.ctx.end_cycle),
    .sources_max_i (sub.sources_max),
    .dim_i         (sub.dim),
    .exponent_i    (sub.exponent),
    .eig_i         (sub.eig),
    .noise_form_i  (sub.noise_form),
    .seq_i         (seq_q),
    .dwell_id_i    (dwell_id_q),
    .track_i       (track_q),
    .seeds_empty_i (!seed_valid[0]),
    .seed_seq_i    (seed_seq),
    .merged_valid_i(fine_valid),
    .merged_pcode_i(fine_pcode),
    .merged_az_i   (fine_az),
    .merged_el_i   (fine_el),
    .pol_valid_i   (pol.valid),
    .pol_state_i   (pol.state),
    .finish_i      (state_q == ST_FINISH),
    .record_o      (record)
  );

  // OUTPUTS
  assign sub.busy          = (state_q != ST_IDLE);
  assign stat.stage_b_busy = (state_q != ST_IDLE);
  assign result.valid      = (state_q == ST_DONE);
  assign result.kind       = CMPL_RESULT;
  assign result.record     = record;

endmodule
