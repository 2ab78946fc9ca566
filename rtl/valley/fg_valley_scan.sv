// Valley test and point lists over the returned spectrum stream.
module fg_valley_scan
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX = 6
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,  // new dwell
  // grid of the dwell
  input logic full_circle_i,
  input logic [AZ_COUNT_W-1:0] az_count_i,
  input logic [EL_COUNT_W-1:0] el_count_i,
  input logic [ANGLE_W-1:0] el_start_i,
  input logic [ANGLE_W-1:0] el_step_i,
  input logic [WIN_W-1:0] fine_size_i,
  input logic [WIN_W-1:0] recentre_along_i,
  input logic [WIN_W-1:0] recentre_across_i,
  input logic [M_MAX-1:0] bottom_edge_i,  // window starts on the lowest row
  input logic [M_MAX-1:0] top_edge_i,  // window ends on the highest row
  input logic [M_MAX-1:0] upright_i,  // re-centre window of A rows and W columns
  input logic [M_MAX-1:0] window_real_i,  // fine window whose valleys enter the pool
  input logic [M_MAX-1:0] trigger_i,  // re-centre window whose valleys enter the pool
  // returned points, tag decoded
  input logic point_valid_i,
  input logic [PCODE_W-1:0] point_pcode_i,
  input logic [ANGLE_W-1:0] point_az_i,
  input logic [ANGLE_W-1:0] point_el_i,
  input logic point_coarse_i,
  input logic point_mid_i,
  input logic point_fine_i,
  input logic point_recentre_i,
  input logic [2:0] point_window_i,
  input logic point_win_first_i,
  input logic point_col_first_i,
  input logic point_pass_last_i,
  input logic [EL_COUNT_W-1:0] point_row_i,
  // coarse valleys, sorted
  output logic [M_MAX-1:0] coarse_valid_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] coarse_az_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] coarse_el_o,
  // lowest point of each middle window
  output logic [M_MAX-1:0][ANGLE_W-1:0] mid_az_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] mid_el_o,
  // lowest inner-edge point of each fine window
  output logic [M_MAX-1:0] edge_hit_o,  // below every other point and not at the zenith
  output logic [M_MAX-1:0][ANGLE_W-1:0] edge_az_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] edge_el_o,
  output logic [M_MAX-1:0][3:0] edge_side_o,  // last, first column, highest, lowest row
  // candidate pool, sorted by (code, az, el)
  output logic [4*M_MAX-1:0] pool_valid_o,
  output logic [4*M_MAX-1:0][PCODE_W+2*ANGLE_W-1:0] pool_key_o,
  output logic [4*M_MAX-1:0][3:0] pool_tag_o  // re-centre bit over window
);

  localparam int unsigned ROW_W = $clog2(EL_ROWS_MAX);
  localparam int unsigned POS_W = AZ_COUNT_W + 1;  // column position, coarse pass adds two
  localparam int unsigned COARSE_KEY_W = PCODE_W + AZ_COUNT_W + EL_COUNT_W;
  localparam int unsigned FINE_KEY_W = PCODE_W + 2 * ANGLE_W;
  localparam int unsigned NEIGHBOURS = 8;
  localparam int unsigned WINDOW_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;
  localparam int unsigned WINDOWS = 1 << WINDOW_W;  // window index range, padded
  localparam logic [ANGLE_W-1:0] ZENITH = ANGLE_W'(9000);
  localparam int unsigned POOL = 4 * M_MAX;  // merge candidates
  localparam int unsigned EDGE_KEY_W = FINE_KEY_W + 4;  // sides below the key

  // Column triple of one row: the two buffered columns and the new point.
  typedef struct packed {
    logic [PCODE_W-1:0]    left;
    logic [PCODE_W-1:0]    middle;
    logic [PCODE_W-1:0]    right;
    logic [EL_COUNT_W-1:0] row;
    logic                  coarse;
    logic                  fine;
    logic                  recentre;
    logic [2:0]            window;
    logic                  centre_ok;  // middle point may be a valley
    logic                  left_ok;
    logic                  right_ok;
    logic                  zenith;     // fine row at 9000, tested against the row below only
    logic                  seam_low;   // left neighbours lie across the seam
    logic                  seam_high;  // right neighbours lie across the seam
    logic [ANGLE_W-1:0]    az;         // middle column
    logic [ANGLE_W-1:0]    el;
    logic [AZ_COUNT_W-1:0] index;      // middle column, coarse grid index
  } triple_t;

  // EVENT REGISTER AND FLUSH
  logic                  event_valid_q;
  logic                  event_virtual_q;
  logic                  event_final_q;
  logic [   PCODE_W-1:0] event_pcode_q;
  logic [   ANGLE_W-1:0] event_az_q;
  logic [   ANGLE_W-1:0] event_el_q;
  logic                  event_coarse_q;
  logic                  event_mid_q;
  logic                  event_fine_q;
  logic                  event_recentre_q;
  logic [           2:0] event_window_q;
  logic                  event_win_first_q;
  logic                  event_col_first_q;
  logic                  event_pass_last_q;
  logic [EL_COUNT_W-1:0] event_row_q;
  logic [     WIN_W-1:0] event_col_last_q;  // last column and row of the point's window
  logic [     WIN_W-1:0] event_row_last_q;
  logic [     WIN_W-1:0] event_centre_q;  // column right of the window's centre column

  logic [  EL_COUNT_W:0] flush_left_q;
  logic [EL_COUNT_W-1:0] flush_row_q;
  logic [   ANGLE_W-1:0] flush_el_q;
  logic                  flush_start;

  // The last point of the coarse and fine passes is followed by virtual points.
  // An open coarse grid first gets a column with no right neighbours, so its
  // last column is tested. One more point then tests the top row of the last
  // column.
  assign flush_start = event_valid_q && !event_virtual_q && event_pass_last_q &&
                       (event_coarse_q || event_fine_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      event_valid_q <= 1'b0;
      event_virtual_q <= 1'b0;
      event_final_q <= 1'b0;
      flush_left_q <= '0;
    end else begin
      event_valid_q   <= point_valid_i || (flush_left_q != '0);
      event_virtual_q <= !point_valid_i;
      event_final_q   <= !point_valid_i && (flush_left_q == 1);
      if (!point_valid_i && flush_left_q != '0) begin
        flush_left_q <= flush_left_q - 1'b1;
      end
      if (flush_start) begin
        flush_left_q <= (event_coarse_q && !full_circle_i) ? {1'b0, el_count_i} + 1'b1 : 1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid_i) begin
      event_pcode_q     <= point_pcode_i;
      event_az_q        <= point_az_i;
      event_el_q        <= point_el_i;
      event_coarse_q    <= point_coarse_i;
      event_mid_q       <= point_mid_i;
      event_fine_q      <= point_fine_i;
      event_recentre_q  <= point_recentre_i;
      event_window_q    <= point_window_i;
      event_win_first_q <= point_win_first_i;
      event_col_first_q <= point_col_first_i;
      event_pass_last_q <= point_pass_last_i;
      event_row_q       <= point_row_i;
    end else begin
      event_pcode_q     <= '1;
      event_el_q        <= flush_el_q;
      event_win_first_q <= 1'b0;
      event_col_first_q <= (flush_row_q == '0) || (flush_left_q == 1);
      event_pass_last_q <= 1'b0;
      event_row_q       <= (flush_left_q == 1) ? '0 : flush_row_q;
    end

    if (flush_start) begin
      flush_row_q <= '0;
      flush_el_q  <= el_start_i;
    end else if (!point_valid_i && flush_left_q != '0) begin
      flush_row_q <= flush_row_q + 1'b1;
      flush_el_q  <= flush_el_q + el_step_i;
    end
  end

  // WINDOW SHAPE
  // A re-centre window beyond a row edge of its fine window has A rows and
  // W columns, and one beyond a column edge has W rows and A columns.
  logic [WINDOWS-1:0] upright;
  logic [  WIN_W-1:0] fine_last;
  logic [  WIN_W-1:0] along_last;
  logic [  WIN_W-1:0] across_last;

  assign upright     = WINDOWS'(upright_i);
  assign fine_last   = fine_size_i - 1'b1;
  assign along_last  = recentre_along_i - 1'b1;
  assign across_last = recentre_across_i - 1'b1;

  always_ff @(posedge clk_i) begin
    if (point_valid_i) begin
      if (!point_recentre_i) begin
        event_col_last_q <= fine_last;
        event_row_last_q <= fine_last;
        event_centre_q   <= (fine_size_i >> 1) + 1'b1;
      end else if (upright[WINDOW_W'(point_window_i)]) begin
        event_col_last_q <= across_last;
        event_row_last_q <= along_last;
        event_centre_q   <= (recentre_across_i >> 1) + 1'b1;
      end else begin
        event_col_last_q <= along_last;
        event_row_last_q <= across_last;
        event_centre_q   <= (recentre_along_i >> 1) + 1'b1;
      end
    end
  end

  // COLUMN TRACKING
  logic                  column_start;
  logic [     POS_W-1:0] position_q;  // column of the newest point within its window
  logic [     POS_W-1:0] position;
  logic [AZ_COUNT_W-1:0] index_q;  // coarse grid index of the newest column
  logic [AZ_COUNT_W-1:0] index;
  logic [AZ_COUNT_W-1:0] index_mid_q;
  logic [AZ_COUNT_W-1:0] index_mid;
  logic [   ANGLE_W-1:0] az_new_q;
  logic [   ANGLE_W-1:0] az_mid_q;
  logic [   ANGLE_W-1:0] az_mid;
  logic [AZ_COUNT_W-1:0] last_index;

  assign last_index   = az_count_i - 1'b1;
  assign column_start = event_win_first_q || event_col_first_q;

  always_comb begin
    position  = position_q;
    index     = index_q;
    index_mid = index_mid_q;
    az_mid    = az_mid_q;
    if (event_win_first_q) begin
      position = '0;
      index    = full_circle_i ? last_index : '0;
    end else if (event_col_first_q) begin
      position = (position_q == '1) ? position_q : position_q + 1'b1;
      index    = (index_q == last_index) ? '0 : index_q + 1'b1;
    end
    if (column_start) begin
      index_mid = index_q;
      az_mid    = az_new_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      position_q <= '0;
    end else if (event_valid_q) begin
      position_q <= position;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid_q && column_start) begin
      index_q     <= index;
      index_mid_q <= index_mid;
      az_new_q    <= event_az_q;
      az_mid_q    <= az_mid;
    end
  end

  // LINE BUFFERS
  logic [EL_ROWS_MAX-1:0][PCODE_W-1:0] line_near_q;  // previous column
  logic [EL_ROWS_MAX-1:0][PCODE_W-1:0] line_far_q;  // column before that
  logic [      ROW_W-1:0]              row_slot;

  assign row_slot = event_row_q[ROW_W-1:0];

  always_ff @(posedge clk_i) begin
    if (event_valid_q) begin
      line_far_q[row_slot]  <= line_near_q[row_slot];
      line_near_q[row_slot] <= event_pcode_q;
    end
  end

  // TRIPLE
  triple_t               triple_q;
  logic                  triple_valid_q;
  logic                  centre_ok;
  logic                  fine_ok;
  logic                  zenith;

  logic    [WINDOWS-1:0] bottom_edge;
  logic    [WINDOWS-1:0] top_edge;

  assign zenith      = event_fine_q && (event_el_q == ZENITH);
  assign bottom_edge = WINDOWS'(bottom_edge_i);
  assign top_edge    = WINDOWS'(top_edge_i);

  always_comb begin
    fine_ok = (position >= 2) && (position <= POS_W'(event_col_last_q)) &&
              (event_row_q != '0 || bottom_edge[WINDOW_W'(event_window_q)]) &&
              (event_row_q != EL_COUNT_W'(event_row_last_q) ||
               top_edge[WINDOW_W'(event_window_q)]) &&
              (!zenith || position == POS_W'(event_centre_q));
    if (event_final_q) begin
      centre_ok = 1'b0;
    end else if (event_coarse_q) begin
      centre_ok = full_circle_i ? (position >= 2) : (position >= 1);
    end else if (event_fine_q) begin
      centre_ok = fine_ok;
    end else begin
      centre_ok = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      triple_valid_q <= 1'b0;
    end else begin
      triple_valid_q <= event_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (event_valid_q) begin
      triple_q.left      <= line_far_q[row_slot];
      triple_q.middle    <= line_near_q[row_slot];
      triple_q.right     <= event_pcode_q;
      triple_q.row       <= event_row_q;
      triple_q.coarse    <= event_coarse_q;
      triple_q.fine      <= event_fine_q;
      triple_q.recentre  <= event_recentre_q;
      triple_q.window    <= event_window_q;
      triple_q.centre_ok <= centre_ok;
      triple_q.left_ok   <= (position >= 2);
      triple_q.right_ok  <= !event_virtual_q;
      triple_q.zenith    <= zenith;
      triple_q.seam_low  <= event_coarse_q && full_circle_i && (index_mid == '0);
      triple_q.seam_high <= event_coarse_q && full_circle_i && (index_mid == last_index);
      triple_q.az        <= az_mid;
      triple_q.el        <= event_el_q;
      triple_q.index     <= index_mid;
    end
  end

  // NEIGHBOURHOOD
  // Each new triple is the upper row of the centre held in the newer register.
  triple_t                               newer_q;
  logic                                  newer_valid_q;
  logic    [   PCODE_W-1:0]              older_left_q;
  logic    [   PCODE_W-1:0]              older_middle_q;
  logic    [   PCODE_W-1:0]              older_right_q;

  logic                                  hood_valid_q;
  // The centre keeps its whole triple, and synthesis drops the fields unread.
  /* verilator lint_off UNUSEDSIGNAL */
  triple_t                               hood_centre_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic    [NEIGHBOURS-1:0][PCODE_W-1:0] hood_q;
  logic    [NEIGHBOURS-1:0]              hood_present_q;
  logic    [NEIGHBOURS-1:0]              hood_strict_q;  // neighbour has the smaller key
  logic                                  row_low;
  logic                                  row_high;
  logic                                  row_side;

  // Every azimuth of the zenith row is one direction, so a zenith centre is
  // compared with the row below only, and only the window's centre column
  // may be a valley there.
  assign row_low  = (newer_q.row != '0);
  assign row_high = (triple_q.row != '0) && !newer_q.zenith;
  assign row_side = !newer_q.zenith;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      newer_valid_q <= 1'b0;
      hood_valid_q  <= 1'b0;
    end else begin
      if (triple_valid_q) begin
        newer_valid_q <= 1'b1;
      end
      hood_valid_q <= triple_valid_q && newer_valid_q && newer_q.centre_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (triple_valid_q) begin
      newer_q <= triple_q;
      older_left_q <= newer_q.left;
      older_middle_q <= newer_q.middle;
      older_right_q <= newer_q.right;

      hood_centre_q <= newer_q;
      hood_q <= {
        triple_q.right,
        triple_q.middle,
        triple_q.left,
        newer_q.right,
        newer_q.left,
        older_right_q,
        older_middle_q,
        older_left_q
      };
      hood_present_q <= {
        row_high && newer_q.right_ok,
        row_high,
        row_high && newer_q.left_ok,
        row_side && newer_q.right_ok,
        row_side && newer_q.left_ok,
        row_low && newer_q.right_ok,
        row_low,
        row_low && newer_q.left_ok
      };
      hood_strict_q <= {
        newer_q.seam_high,
        1'b0,
        !newer_q.seam_low,
        newer_q.seam_high,
        !newer_q.seam_low,
        newer_q.seam_high,
        1'b1,
        !newer_q.seam_low
      };
    end
  end

  // VALLEY TEST
  logic [NEIGHBOURS-1:0] beats;
  logic                  valley_q;
  logic [   PCODE_W-1:0] valley_pcode_q;
  logic                  valley_coarse_q;
  logic                  valley_fine_q;
  logic                  valley_recentre_q;
  logic [           2:0] valley_window_q;
  logic [   ANGLE_W-1:0] valley_az_q;
  logic [   ANGLE_W-1:0] valley_el_q;
  logic [AZ_COUNT_W-1:0] valley_index_q;
  logic [EL_COUNT_W-1:0] valley_row_q;

  always_comb begin
    for (int k = 0; k < NEIGHBOURS; k++) begin
      beats[k] = !hood_present_q[k] || (hood_centre_q.middle < hood_q[k]) ||
                 (!hood_strict_q[k] && hood_centre_q.middle == hood_q[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valley_q <= 1'b0;
    end else begin
      valley_q <= hood_valid_q && &beats;
    end
  end

  always_ff @(posedge clk_i) begin
    if (hood_valid_q) begin
      valley_pcode_q  <= hood_centre_q.middle;
      valley_coarse_q <= hood_centre_q.coarse;
      valley_fine_q     <= hood_centre_q.fine;
      valley_recentre_q <= hood_centre_q.recentre;
      valley_window_q <= hood_centre_q.window;
      valley_az_q     <= hood_centre_q.az;
      valley_el_q     <= hood_centre_q.el;
      valley_index_q  <= hood_centre_q.index;
      valley_row_q    <= hood_centre_q.row;
    end
  end

  // COARSE LIST
  // The coarse keys only order the list, so they are left unread.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [M_MAX-1:0][COARSE_KEY_W-1:0] coarse_key;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [M_MAX-1:0][   2*ANGLE_W-1:0] coarse_tag;

  fg_valley_list #(
    .DEPTH  (M_MAX),
    .KEY_W  (COARSE_KEY_W),
    .TAG_W  (2 * ANGLE_W),
    .MATCH_W(2 * ANGLE_W)
  ) u_coarse_list (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .clear_i (clear_i),
    .insert_i(valley_q && valley_coarse_q),
    .dedup_i (1'b0),
    .key_i   ({valley_pcode_q, valley_index_q, valley_row_q}),
    .tag_i   ({valley_az_q, valley_el_q}),
    .valid_o (coarse_valid_o),
    .key_o   (coarse_key),
    .tag_o   (coarse_tag)
  );

  for (genvar i = 0; i < M_MAX; i++) begin : g_coarse
    assign coarse_az_o[i] = coarse_tag[i][2*ANGLE_W-1:ANGLE_W];
    assign coarse_el_o[i] = coarse_tag[i][ANGLE_W-1:0];
  end

  // CANDIDATE POOL
  // Windows beyond the coarse valley or seed count, and re-centre windows
  // that were not triggered, run for timing only. The pool tag names the
  // window of each valley and is only read by the checker.
  logic                  fine_insert;
  logic    [WINDOWS-1:0] window_real;
  logic    [WINDOWS-1:0] trigger;
  logic    [WINDOW_W-1:0] valley_slot;

  assign window_real = WINDOWS'(window_real_i);
  assign trigger     = WINDOWS'(trigger_i);
  assign valley_slot = WINDOW_W'(valley_window_q);
  assign fine_insert = valley_q && valley_fine_q && (32'(valley_window_q) < M_MAX) &&
                       (valley_recentre_q ? trigger[valley_slot] : window_real[valley_slot]);

  fg_valley_list #(
    .DEPTH  (POOL),
    .KEY_W  (FINE_KEY_W),
    .TAG_W  (4),
    .MATCH_W(2 * ANGLE_W)
  ) u_pool (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .clear_i (clear_i),
    .insert_i(fine_insert),
    .dedup_i (1'b1),
    .key_i   ({valley_pcode_q, valley_az_q, valley_el_q}),
    .tag_i   ({valley_recentre_q, valley_window_q}),
    .valid_o (pool_valid_o),
    .key_o   (pool_key_o),
    .tag_o   (pool_tag_o)
  );

  // MIDDLE WINDOW MINIMUM
  logic [FINE_KEY_W-1:0] mid_best_q;
  logic [FINE_KEY_W-1:0] mid_point;
  logic [FINE_KEY_W-1:0] mid_best;
  logic                  mid_take;

  assign mid_point = {event_pcode_q, event_az_q, event_el_q};
  assign mid_take  = event_win_first_q || (mid_point < mid_best_q);
  assign mid_best  = mid_take ? mid_point : mid_best_q;

  always_ff @(posedge clk_i) begin
    if (event_valid_q && !event_virtual_q && event_mid_q) begin
      mid_best_q                          <= mid_best;
      mid_az_o[WINDOW_W'(event_window_q)] <= mid_best[2*ANGLE_W-1:ANGLE_W];
      mid_el_o[WINDOW_W'(event_window_q)] <= mid_best[ANGLE_W-1:0];
    end
  end

  // INNER-EDGE MINIMA
  // Every fine window keeps the lowest of its inner-edge points, with the
  // edges that point lies on, and the lowest code of its other points. Its
  // first point opens both, and the window's last write holds the result.
  logic                  track_step;
  logic    [        3:0] side;  // last, first column, highest, lowest row
  logic    [        2:0] track_valid_q;
  logic    [2:0][   2:0] track_window_q;
  logic [EDGE_KEY_W-1:0] track_key_q;
  logic                  track_edge_q;
  logic                  track_first_q;
  logic [EDGE_KEY_W-1:0] edge_best;
  logic    [PCODE_W-1:0] inner_best;
  logic   [WINDOW_W-1:0] track_slot;

  assign track_step = event_valid_q && !event_virtual_q && event_fine_q && !event_recentre_q;
  assign side = {
    position == POS_W'(event_col_last_q),
    position == '0,
    (event_row_q == EL_COUNT_W'(event_row_last_q)) && !top_edge[WINDOW_W'(event_window_q)],
    (event_row_q == '0) && !bottom_edge[WINDOW_W'(event_window_q)]
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_valid_q <= '0;
    end else begin
      track_valid_q <= {track_valid_q[1:0], track_step};
    end
  end

  always_ff @(posedge clk_i) begin
    track_window_q <= {track_window_q[1:0], event_window_q};
    if (track_step) begin
      track_key_q   <= {event_pcode_q, event_az_q, event_el_q, side};
      track_edge_q  <= (side != '0);
      track_first_q <= event_win_first_q;
    end
  end

  fg_valley_min #(
    .KEY_W(EDGE_KEY_W)
  ) u_edge_min (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .step_i   (track_valid_q[0]),
    .take_i   (track_edge_q),
    .restart_i(track_first_q),
    .key_i    (track_key_q),
    .best_o   (edge_best)
  );

  fg_valley_min #(
    .KEY_W(PCODE_W)
  ) u_inner_min (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .step_i   (track_valid_q[0]),
    .take_i   (!track_edge_q),
    .restart_i(track_first_q),
    .key_i    (track_key_q[EDGE_KEY_W-1-:PCODE_W]),
    .best_o   (inner_best)
  );

  assign track_slot = WINDOW_W'(track_window_q[2]);

  always_ff @(posedge clk_i) begin
    if (track_valid_q[2]) begin
      edge_hit_o[track_slot]  <= (edge_best[EDGE_KEY_W-1-:PCODE_W] < inner_best) &&
                                 (edge_best[4+:ANGLE_W] != ZENITH);
      edge_az_o[track_slot]   <= edge_best[4+ANGLE_W+:ANGLE_W];
      edge_el_o[track_slot]   <= edge_best[4+:ANGLE_W];
      edge_side_o[track_slot] <= edge_best[3:0];
    end
  end

endmodule
