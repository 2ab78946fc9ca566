// Working, pending and active configuration sets of the register block.
module fg_csr_sets
  import fg_pkg::*;
  import fg_csr_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned RECENTRE_ALONG_RESET,
  parameter int unsigned RECENTRE_ACROSS_RESET
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // register write, one clock
  input  logic                      write_i,
  input  logic                      write_hit_i,      // address is mapped
  input  addr_t                     write_addr_i,
  input  word_t                     write_data_i,
  input  logic       [         3:0] write_strb_i,
  // sets
  input  logic                      apply_i,          // dwell start
  input  logic       [   SEQ_W-1:0] start_seq_i,      // sequence number of the starting dwell
  input  dwell_cfg_t                next_set_i,       // set that the starting dwell captures
  input  logic                      loaded_i,         // the claimed coupling set was loaded
  output dwell_cfg_t                working_o,
  output dwell_cfg_t                pending_o,
  output logic                      pending_armed_o,
  output logic                      claimed_o,        // claimed coupling set not yet loaded
  output logic                      claimed_ever_o,   // a start has claimed a set since reset
  output logic       [   SEQ_W-1:0] claim_seq_o,      // dwell that last claimed a set
  output dwell_cfg_t                active_o,
  output logic       [PROFILES-1:0] next_ok_o         // profiles of the next set that pass the check
);

  localparam int unsigned K = N / 2;

  // Reset values of the configuration set
  localparam logic [THRESH_W-1:0] AUTO_THRESH_RESET = 16'h0400;
  localparam logic [FLOOR_W-1:0] NOISE_FLOOR_RESET = 32'h0001_0000;
  localparam logic [FLOOR_W-1:0] SIGNAL_FLOOR_RESET = 32'd1;
  localparam logic [FLOOR_W-1:0] DEPTH_THRESH_RESET = 32'h9800_0000;  // P = 2^-8
  localparam logic [SEP_W-1:0] MERGE_SEP_RESET = 6'd24;
  localparam logic [POL_RATIO_W-1:0] POL_RATIO_RESET = 16'h4000;  // 0.25
  localparam logic [ANGLE_W-1:0] POL_EL_MIN_RESET = 16'd500;  // 5 degrees
  localparam logic [COEF_W-1:0] CAL_UNITY = COEF_W'(1 << COEF_FRAC);

  // Entries beyond the build's elements are forced to zero, so that their
  // registers reduce to constants.
  function automatic dwell_cfg_t trim_set(input dwell_cfg_t set);
    dwell_cfg_t trimmed;
    trimmed = set;
    for (int n = N; n < N_MAX; n++) begin
      trimmed.cal[n] = '0;
    end
    for (int k = K; k < K_MAX; k++) begin
      trimmed.alpha[k] = '0;
    end
    return trimmed;
  endfunction

  function automatic dwell_cfg_t set_reset_value();
    dwell_cfg_t set;
    set = '0;
    set.thresh.auto_thresh = AUTO_THRESH_RESET;
    set.thresh.noise_floor = NOISE_FLOOR_RESET;
    set.thresh.signal_floor = SIGNAL_FLOOR_RESET;
    set.thresh.depth_thresh = DEPTH_THRESH_RESET;
    set.thresh.merge_sep = MERGE_SEP_RESET;
    set.thresh.pol_ratio = POL_RATIO_RESET;
    set.thresh.pol_el_min = POL_EL_MIN_RESET;
    for (int n = 0; n < N; n++) begin
      set.cal[n][0] = CAL_UNITY;
    end
    for (int p = 0; p < PROFILES; p++) begin
      set.grid[p].recentre_along  = WIN_W'(RECENTRE_ALONG_RESET);
      set.grid[p].recentre_across = WIN_W'(RECENTRE_ACROSS_RESET);
    end
    return set;
  endfunction

  // WORKING SET WRITES
  dwell_cfg_t working_q;
  dwell_cfg_t working_d;
  dwell_cfg_t working_set;
  dwell_cfg_t pending_q;
  dwell_cfg_t active_q;
  logic pending_armed_q;
  logic commit_hit;  // a write of CFG_COMMIT with byte 0
  logic commit_write;
  logic cancel_write;
  logic claim;
  logic claimed_q;
  logic claimed_ever_q;
  logic [SEQ_W-1:0] claim_seq_q;
  logic [PROFILES-1:0] full_circle_q;
  logic grid_write;
  logic [PROFILE_W-1:0] grid_profile;
  logic [2:0] grid_field;
  logic alpha_write;
  logic cal_write;
  logic recentre_write;
  logic [PROFILE_W-1:0] recentre_profile;
  logic [$clog2(K_MAX)-1:0] alpha_index;
  logic [$clog2(N_MAX)-1:0] cal_index;
  logic cal_imag;
  grid_t grid;  // profile being written

  // Reserved bits of the merged words are dropped.
  // verilator lint_off UNUSEDSIGNAL
  word_t fine_word;
  word_t mid_word;
  word_t recentre_word;
  // verilator lint_on UNUSEDSIGNAL

  assign grid_profile = write_addr_i[6:5];
  assign grid_field = write_addr_i[4:2];
  assign alpha_index = write_addr_i[4:2];
  assign cal_index = write_addr_i[6:3];
  assign cal_imag = write_addr_i[2];
  assign recentre_profile = write_addr_i[3:2];
  assign grid_write = write_i && (write_addr_i[11:7] == GRID_PAGE);
  assign alpha_write = write_i && write_hit_i && (write_addr_i[11:8] == ALPHA_PAGE);
  assign cal_write = write_i && write_hit_i && (write_addr_i[11:8] == CAL_PAGE);
  assign recentre_write = write_i && (write_addr_i[11:4] == RECENTRE_PAGE);

  assign fine_word = merge(
      {
        9'd0, working_q.grid[grid_profile].fine_size, working_q.grid[grid_profile].fine_step
      },
      write_data_i,
      write_strb_i
  );
  assign mid_word = merge(
      {
        9'd0, working_q.grid[grid_profile].mid_size, working_q.grid[grid_profile].mid_step
      },
      write_data_i,
      write_strb_i
  );
  assign recentre_word = merge(
      {
        9'd0,
        working_q.grid[recentre_profile].recentre_across,
        9'd0,
        working_q.grid[recentre_profile].recentre_along
      },
      write_data_i,
      write_strb_i
  );

  always_comb begin
    working_d = working_q;
    grid = working_q.grid[grid_profile];

    // Thresholds and floors
    if (write_i && word_match(write_addr_i, REG_AUTO_THRESH)) begin
      working_d.thresh.auto_thresh =
          THRESH_W'(merge(word_t'(working_q.thresh.auto_thresh), write_data_i, write_strb_i));
    end
    if (write_i && word_match(write_addr_i, REG_NOISE_FLOOR)) begin
      working_d.thresh.noise_floor =
          merge(working_q.thresh.noise_floor, write_data_i, write_strb_i);
    end
    if (write_i && word_match(write_addr_i, REG_SIGNAL_FLOOR)) begin
      working_d.thresh.signal_floor =
          merge(working_q.thresh.signal_floor, write_data_i, write_strb_i);
    end
    if (write_i && word_match(write_addr_i, REG_DEAD_FLOOR)) begin
      working_d.thresh.dead_floor =
          DEAD_W'(merge(word_t'(working_q.thresh.dead_floor), write_data_i, write_strb_i));
    end
    if (write_i && word_match(write_addr_i, REG_DEPTH_THRESH)) begin
      working_d.thresh.depth_thresh =
          merge(working_q.thresh.depth_thresh, write_data_i, write_strb_i);
    end
    if (write_i && word_match(write_addr_i, REG_COUNT_RULE)) begin
      working_d.thresh.count_rule =
          merge(word_t'(working_q.thresh.count_rule), write_data_i, write_strb_i) [0];
    end
    if (write_i && word_match(write_addr_i, REG_MERGE_SEP)) begin
      working_d.thresh.merge_sep =
          SEP_W'(merge(word_t'(working_q.thresh.merge_sep), write_data_i, write_strb_i));
    end
    if (write_i && word_match(write_addr_i, REG_POL_RATIO)) begin
      working_d.thresh.pol_ratio =
          POL_RATIO_W'(merge(word_t'(working_q.thresh.pol_ratio), write_data_i, write_strb_i));
    end
    if (write_i && word_match(write_addr_i, REG_POL_EL_MIN)) begin
      working_d.thresh.pol_el_min =
          ANGLE_W'(merge(word_t'(working_q.thresh.pol_el_min), write_data_i, write_strb_i));
    end

    // Grid profiles
    if (grid_write) begin
      grid = working_q.grid[grid_profile];
      unique case (grid_field)
        GRID_AZ_START: begin
          grid.az_start = ANGLE_W'(merge(word_t'(grid.az_start), write_data_i, write_strb_i));
        end
        GRID_AZ_STEP: begin
          grid.az_step = ANGLE_W'(merge(word_t'(grid.az_step), write_data_i, write_strb_i));
        end
        GRID_AZ_COUNT: begin
          grid.az_count = AZ_COUNT_W'(merge(word_t'(grid.az_count), write_data_i, write_strb_i));
        end
        GRID_EL_START: begin
          grid.el_start = ANGLE_W'(merge(word_t'(grid.el_start), write_data_i, write_strb_i));
        end
        GRID_EL_STEP: begin
          grid.el_step = ANGLE_W'(merge(word_t'(grid.el_step), write_data_i, write_strb_i));
        end
        GRID_EL_COUNT: begin
          grid.el_count = EL_COUNT_W'(merge(word_t'(grid.el_count), write_data_i, write_strb_i));
        end
        GRID_FINE: begin
          grid.fine_step = fine_word[15:0];
          grid.fine_size = fine_word[22:16];
        end
        GRID_MID: begin
          grid.mid_step = mid_word[15:0];
          grid.mid_size = mid_word[22:16];
        end
      endcase
      working_d.grid[grid_profile] = grid;
    end
    if (recentre_write) begin
      working_d.grid[recentre_profile].recentre_along  = recentre_word[6:0];
      working_d.grid[recentre_profile].recentre_across = recentre_word[22:16];
    end

    // Pointing angles and calibration
    if (alpha_write) begin
      working_d.alpha[alpha_index] =
          ANGLE_W'(merge(word_t'(working_q.alpha[alpha_index]), write_data_i, write_strb_i));
    end
    if (cal_write) begin
      working_d.cal[cal_index][cal_imag] =
          COEF_W'(merge(word_t'(working_q.cal[cal_index][cal_imag]), write_data_i, write_strb_i));
    end

    working_d = trim_set(working_d);
    for (int p = 0; p < PROFILES; p++) begin
      working_d.grid[p].full_circle = 1'b0;
    end
  end

  // FULL-CIRCLE FLAGS
  // The flag settles two clocks after a grid write, and writes are at least
  // three clocks apart, so CFG_COMMIT always copies a settled flag.
  logic [PROFILES-1:0][ANGLE_W+4:0] circle_low_q;  // step times count[4:0]
  logic [PROFILES-1:0][ANGLE_W+4:0] circle_high_q;  // step times count[9:5]
  logic [PROFILES-1:0][AZ_COUNT_W+ANGLE_W-1:0] circle_span;  // step times count

  for (genvar p = 0; p < PROFILES; p++) begin : g_circle_span
    assign circle_span[p] = (AZ_COUNT_W + ANGLE_W)'(circle_low_q[p])
        + ((AZ_COUNT_W + ANGLE_W)'(circle_high_q[p]) << 5);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      circle_low_q  <= '0;
      circle_high_q <= '0;
      full_circle_q <= '0;
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        circle_low_q[p] <= working_q.grid[p].az_step * working_q.grid[p].az_count[4:0];
        circle_high_q[p] <= working_q.grid[p].az_step * working_q.grid[p].az_count[9:5];
        full_circle_q[p] <= circle_span[p] == (AZ_COUNT_W + ANGLE_W)'(FULL_CIRCLE);
      end
    end
  end

  // PROFILE CHECK
  // A profile is valid when its starts, steps, counts and window sizes are in
  // range, the coarse grid neither overlaps itself in azimuth nor passes the
  // zenith, and the window passes fit the elevation range. The products are
  // formed here, in two stages behind the working set like the full-circle
  // flag, so that the dwell start only selects a settled bit. For an odd
  // size, size - 1 is the size with bit 0 cleared. The elevation top is
  // checked as the span against the room left above EL_START, which keeps an
  // adder out of the second stage. EL_STEP >= 1 needs no term of its own,
  // because a fine window with FINE_STEP >= 1 only fits a span of 2 or more.
  // The re-centre window must fit in either orientation, so both of its sizes
  // get a product of their own and no max() sits in front of a multiplier.
  localparam int unsigned SPAN_W = WIN_W + ANGLE_W;
  localparam int unsigned MIN_WINDOW = 3;
  localparam logic [ANGLE_W-1:0] AZ_START_MAX = ANGLE_W'(FULL_CIRCLE - 1);
  localparam logic [ANGLE_W-1:0] ZENITH = ANGLE_W'(9000);

  logic [PROFILES-1:0]             shape_ok_q;
  logic [PROFILES-1:0]             mid_used_q;
  logic [PROFILES-1:0]             recentre_used_q;
  logic [PROFILES-1:0][SPAN_W-1:0] fine_span_q;
  logic [PROFILES-1:0][SPAN_W-1:0] mid_span_q;
  logic [PROFILES-1:0][SPAN_W-1:0] along_span_q;
  logic [PROFILES-1:0][SPAN_W-1:0] across_span_q;
  logic [PROFILES-1:0][SPAN_W-1:0] el_span_q;
  logic [PROFILES-1:0][ANGLE_W-1:0] el_room_q;  // 9000 - EL_START
  logic [PROFILES-1:0]             working_ok_q;
  logic [PROFILES-1:0]             pending_ok_q;
  logic [PROFILES-1:0]             active_ok_q;
  logic [PROFILES-1:0]             next_ok;

  function automatic logic window_ok(input logic [WIN_W-1:0] size);
    return size[0] && size >= WIN_W'(MIN_WINDOW) && size < WIN_W'(EL_ROWS_MAX);
  endfunction

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shape_ok_q      <= '0;
      mid_used_q      <= '0;
      recentre_used_q <= '0;
      fine_span_q     <= '0;
      mid_span_q      <= '0;
      along_span_q    <= '0;
      across_span_q   <= '0;
      el_span_q       <= '0;
      el_room_q       <= '0;
      working_ok_q    <= '0;
    end else begin
      for (int p = 0; p < PROFILES; p++) begin
        shape_ok_q[p] <= working_q.grid[p].az_count != '0 && working_q.grid[p].el_count != '0
                         && working_q.grid[p].el_count <= EL_COUNT_W'(EL_ROWS_MAX)
                         && window_ok(working_q.grid[p].fine_size)
                         && (working_q.grid[p].mid_size == '0
                             || window_ok(working_q.grid[p].mid_size))
                         && (working_q.grid[p].recentre_along == '0
                             || (window_ok(working_q.grid[p].recentre_along)
                                 && window_ok(working_q.grid[p].recentre_across)))
                         && working_q.grid[p].az_step != '0
                         && working_q.grid[p].az_start <= AZ_START_MAX
                         && working_q.grid[p].el_start <= ZENITH
                         && working_q.grid[p].fine_step != '0
                         && (working_q.grid[p].mid_size == '0
                             || working_q.grid[p].mid_step != '0);
        mid_used_q[p] <= working_q.grid[p].mid_size != '0;
        recentre_used_q[p] <= working_q.grid[p].recentre_along != '0;
        fine_span_q[p] <= SPAN_W'({working_q.grid[p].fine_size[WIN_W-1:1], 1'b0})
                          * SPAN_W'(working_q.grid[p].fine_step);
        mid_span_q[p] <= SPAN_W'({working_q.grid[p].mid_size[WIN_W-1:1], 1'b0})
                         * SPAN_W'(working_q.grid[p].mid_step);
        along_span_q[p] <= SPAN_W'({working_q.grid[p].recentre_along[WIN_W-1:1], 1'b0})
                           * SPAN_W'(working_q.grid[p].fine_step);
        across_span_q[p] <= SPAN_W'({working_q.grid[p].recentre_across[WIN_W-1:1], 1'b0})
                            * SPAN_W'(working_q.grid[p].fine_step);
        el_span_q[p] <= SPAN_W'(working_q.grid[p].el_count - 1'b1)
                        * SPAN_W'(working_q.grid[p].el_step);
        el_room_q[p] <= ZENITH - working_q.grid[p].el_start;
        working_ok_q[p] <= shape_ok_q[p] && fine_span_q[p] <= el_span_q[p]
                           && (!mid_used_q[p] || mid_span_q[p] <= el_span_q[p])
                           && (!recentre_used_q[p] || (along_span_q[p] <= el_span_q[p]
                                                       && across_span_q[p] <= el_span_q[p]))
                           && el_span_q[p] <= SPAN_W'(el_room_q[p])
                           && circle_span[p] <= (AZ_COUNT_W + ANGLE_W)'(FULL_CIRCLE);
      end
    end
  end

  always_comb begin
    working_set = working_q;
    for (int p = 0; p < PROFILES; p++) begin
      working_set.grid[p].full_circle = full_circle_q[p];
    end
  end

  // COMMIT, CANCEL AND APPLY
  // Bit 0 arms whatever bit 1 holds. A start in the clock of a commit or a
  // cancel sees the armed state from before the write, so it claims a set
  // that was armed already and a cancel then finds nothing left to disarm.
  assign commit_hit   = write_i && word_match(write_addr_i, REG_CFG_COMMIT) && write_strb_i[0];
  assign commit_write = commit_hit && write_data_i[0];
  assign cancel_write = commit_hit && write_data_i[1] && !write_data_i[0];
  assign claim = apply_i && pending_armed_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      working_q       <= set_reset_value();
      pending_q       <= set_reset_value();
      active_q        <= set_reset_value();
      pending_armed_q <= 1'b0;
      pending_ok_q    <= '0;
      active_ok_q     <= '0;
    end else begin
      working_q <= working_d;
      if (commit_write) begin
        pending_q       <= trim_set(working_set);
        pending_ok_q    <= working_ok_q;
        pending_armed_q <= 1'b1;
      end else if (apply_i || cancel_write) begin
        pending_armed_q <= 1'b0;
      end
      if (apply_i) begin
        active_q    <= trim_set(next_set_i);
        active_ok_q <= next_ok;
      end
    end
  end

  // COUPLING CLAIM
  // The claim is set by the start that applies an armed set and cleared by
  // the load of that set in the coupling correction. A claim in the clock of
  // a load belongs to a later dwell, so it wins.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      claimed_q      <= 1'b0;
      claimed_ever_q <= 1'b0;
      claim_seq_q    <= '0;
    end else begin
      if (claim) begin
        claimed_q      <= 1'b1;
        claimed_ever_q <= 1'b1;
        claim_seq_q    <= start_seq_i;
      end else if (loaded_i) begin
        claimed_q <= 1'b0;
      end
    end
  end

  assign next_ok = pending_armed_q ? pending_ok_q : active_ok_q;

  assign working_o       = working_q;
  assign pending_o       = pending_q;
  assign pending_armed_o = pending_armed_q;
  assign claimed_o       = claimed_q;
  assign claimed_ever_o  = claimed_ever_q;
  assign claim_seq_o     = claim_seq_q;
  assign active_o        = active_q;
  assign next_ok_o       = next_ok;

endmodule
