// Issue, busy, completion, re-centre and seed table properties of the search sequencer.
module fg_valley_chk
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX        = 6,
  parameter int unsigned SPEC_II      = 1,
  parameter int unsigned PIPE_LATENCY = 63,
  parameter int unsigned POL_LATENCY  = 133,
  parameter int unsigned COUNT_W      = 3,
  parameter int unsigned ENTRY_W      = PCODE_W + 2 * ANGLE_W + 4  // key over window tag
) (
  input logic                        clk_i,
  input logic                        rst_ni,
  input logic                        start,
  input logic                        busy,
  input logic                        track,
  input logic                        full_circle,
  input logic       [AZ_COUNT_W-1:0] az_count,
  input logic       [EL_COUNT_W-1:0] el_count,
  input logic       [     WIN_W-1:0] mid_size,
  input logic       [     WIN_W-1:0] fine_size,
  input logic       [   ANGLE_W-1:0] fine_step,
  input logic       [     WIN_W-1:0] recentre_along,
  input logic       [     WIN_W-1:0] recentre_across,
  input logic       [     SEP_W-1:0] merge_sep,
  input logic                        stage_busy,
  input logic                        point_valid,
  input logic       [           1:0] point_pass,
  input logic                        point_first,
  input logic                        point_recentre,
  input logic       [           2:0] point_window,
  input logic                        pval_valid,
  input logic       [    META_W-1:0] pval_meta,
  input logic       [   PCODE_W-1:0] pval_pcode,
  input logic       [   ANGLE_W-1:0] pval_az,
  input logic       [   ANGLE_W-1:0] pval_el,
  input logic                        pol_valid,
  input logic                        result_valid,
  input cmpl_kind_e                  result_kind,
  input logic       [     DIM_W-1:0] result_sources,
  input logic       [     SEQ_W-1:0] result_seq,
  input logic       [    FLAG_W-1:0] result_flags,
  input logic       [     SEQ_W-1:0] seed_seq,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] result_az,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] result_el,
  input logic                        dump_start,
  input logic                        dump_request,
  input logic                        dump_valid,
  input logic                        dump_last,
  // seed table
  input logic                        seed_write,
  input logic                        seed_copy,
  input logic       [     M_MAX-1:0] table_valid,
  input logic       [     SEQ_W-1:0] table_seq,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] table_az,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] table_el,
  // valley lists and merge
  input logic                        coarse_valley,
  input logic       [AZ_COUNT_W-1:0] coarse_index,
  input logic       [EL_COUNT_W-1:0] coarse_row,
  input logic                        pool_insert,
  input logic                        insert_recentre,  // the valley is of a re-centre window
  input logic                        pool_full,
  input logic                        merge_reading,
  input logic                        merge_busy,
  input logic                        merge_drop,
  input logic       [   COUNT_W-1:0] kept_count,
  input logic       [M_MAX-1:0][ENTRY_W-1:0] kept,
  input logic       [     M_MAX-1:0] merged_valid,
  input logic       [M_MAX-1:0][PCODE_W-1:0] merged_pcode,
  // re-centre pass
  input logic       [     M_MAX-1:0] coarse_valid,
  input logic       [     M_MAX-1:0] bottom_edge,
  input logic       [     M_MAX-1:0] top_edge,
  input logic       [     M_MAX-1:0] trigger,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] edge_az,
  input logic       [M_MAX-1:0][ANGLE_W-1:0] edge_el,
  input logic                        side_seen,  // a triggered window's edge point is read
  input logic       [           3:0] side,  // last, first column, highest, lowest row
  input logic                        placed,  // a re-centre window is written
  input logic                        placed_trigger,
  input logic                        placed_upright,
  input logic       [   ANGLE_W-1:0] placed_az,
  input logic                        shift_seen,  // a re-centre window leaves the shift stage
  input logic                        shift_trigger,
  input logic signed [ ANGLE_W+WIN_W+2:0] shift_low,
  input logic signed [ ANGLE_W+WIN_W+2:0] shift_top,
  input logic signed [ ANGLE_W+WIN_W+2:0] shift_first,
  input logic       [4*M_MAX-1:0]    pool_valid,
  input logic       [4*M_MAX-1:0][3:0] pool_tag
);

  localparam int unsigned SETUP = 10;  // start clock and setup
  localparam int unsigned DRAIN = PIPE_LATENCY + 7;
  localparam int unsigned PLAN = M_MAX + 3;
  localparam int unsigned MERGE = 4 * M_MAX + 3;
  localparam int unsigned FINISH = 3;
  localparam int unsigned POL_PLAN = 2;
  localparam int unsigned POL_DRAIN = POL_LATENCY + 2 - SPEC_II;
  localparam int unsigned RECENTRE_PLAN = M_MAX + 5;
  localparam logic [1:0] PASS_FINE = 2'd2;  // tag bits [15:14]
  localparam logic [1:0] PASS_POL = 2'd3;
  localparam int unsigned CIRCLE = 36000;

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // Stage duration from the grid alone. A track dwell has no coarse or
  // middle pass, whatever its profile holds.
  function automatic int unsigned duration();
    int unsigned columns;
    int unsigned clocks;
    columns = int'(az_count) + (full_circle ? 2 : 0);
    clocks  = SETUP;
    if (!track) begin
      clocks += columns * int'(el_count) * SPEC_II + DRAIN;
      if (!full_circle) begin
        clocks += int'(el_count);
      end
      if (mid_size != '0) begin
        clocks += PLAN + M_MAX * int'(mid_size) * int'(mid_size) * SPEC_II + DRAIN;
      end
    end
    clocks += PLAN + M_MAX * int'(fine_size) * int'(fine_size) * SPEC_II + DRAIN;
    if (recentre_along != '0) begin
      clocks += RECENTRE_PLAN + M_MAX * int'(recentre_along) * int'(recentre_across) * SPEC_II +
                DRAIN;
    end
    clocks += MERGE + POL_PLAN + M_MAX * SPEC_II + POL_DRAIN + FINISH;
    return clocks;
  endfunction

  int unsigned expected_q;
  int unsigned elapsed_q;
  int unsigned states_q;  // polarization states since the start
  int unsigned windows_q;  // fine windows issued since the start
  int unsigned recentres_q;  // re-centre windows issued since the start
  logic [1:0] open_q;  // starts not yet completed

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      elapsed_q <= 0;
      states_q  <= 0;
      windows_q <= 0;
      recentres_q <= 0;
      open_q    <= '0;
    end else begin
      if (start) begin
        expected_q <= duration();
        elapsed_q  <= 1;
        states_q   <= 0;
        windows_q  <= 0;
        recentres_q <= 0;
      end else begin
        if (busy) begin
          elapsed_q <= elapsed_q + 1;
        end
        if (pol_valid) begin
          states_q <= states_q + 1;
        end
        if (point_valid && point_pass == PASS_FINE && point_first && !point_recentre) begin
          windows_q <= windows_q + 1;
        end
        if (point_valid && point_pass == PASS_FINE && point_first && point_recentre) begin
          recentres_q <= recentres_q + 1;
        end
      end
      open_q <= open_q + 2'(start) - 2'(result_valid);
    end
  end

  // Track dwell and the seed table as the dwell found it at its start
  logic             track_q;
  logic             seeds_empty_q;
  logic [SEQ_W-1:0] seeds_seq_q;
  logic [WIN_W-1:0] track_size_q;  // fine window size of the running dwell
  logic             recentre_q;  // the running dwell has a re-centre pass
  logic [M_MAX-1:0] table_mask_q;
  logic             last_seen_q;  // a track dwell has completed since reset
  logic [WIN_W-1:0] last_size_q;
  int unsigned      track_area_q;  // points of a re-centre window, 0 without the pass
  int unsigned      last_area_q;
  int unsigned      last_clocks_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      track_q       <= 1'b0;
      seeds_empty_q <= 1'b0;
      seeds_seq_q   <= '0;
    end else if (start && !busy) begin
      track_q       <= track;
      seeds_empty_q <= (table_valid == '0);
      seeds_seq_q   <= table_seq;
      track_size_q  <= fine_size;
      track_area_q  <= int'(recentre_along) * int'(recentre_across);
      recentre_q    <= (recentre_along != '0);
      table_mask_q  <= table_valid;
    end
  end

  // A completion that writes the table
  function automatic logic table_taken();
    if (result_sources != '0) begin
      return 1'b1;
    end
    return !track_q && !result_flags[FLAG_DEAD] && !result_flags[FLAG_ZERO] &&
           !result_flags[FLAG_DETG_LOW];
  endfunction

  function automatic logic [M_MAX-1:0] count_mask(logic [DIM_W-1:0] count);
    logic [M_MAX-1:0] mask;
    for (int i = 0; i < int'(M_MAX); i++) begin
      mask[i] = (i < int'(count));
    end
    return mask;
  endfunction

  // Track dwells of one fine window size and one re-centre window area take
  // one duration, whatever their seeds and their other profile fields.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      last_seen_q <= 1'b0;
    end else if (result_valid && track_q) begin
      last_seen_q   <= 1'b1;
      last_size_q   <= track_size_q;
      last_area_q   <= track_area_q;
      last_clocks_q <= elapsed_q;
    end
  end

  // Returned point of the polarization pass and its list entry
  logic            pol_point;
  logic [2:0]      pol_entry;
  logic            pol_listed;

  assign pol_point  = pval_valid && pval_meta[15:14] == PASS_POL;
  assign pol_entry  = pval_meta[13:11];
  assign pol_listed = 32'(pol_entry) < M_MAX && merged_valid[pol_entry];

  // Points on their way through steering and spectrum, cleared by reset like
  // the units themselves
  logic [PIPE_LATENCY-1:0] flight_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[PIPE_LATENCY-2:0], point_valid};
    end
  end

  // Grid and separation of the running dwell, captured like the unit does
  logic            full_circle_q;
  logic [AZ_COUNT_W-1:0] az_count_q;
  logic [EL_COUNT_W-1:0] el_count_q;
  int unsigned     sep_q;
  logic            sep_zero_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      full_circle_q <= 1'b0;
      az_count_q    <= '0;
      el_count_q    <= '0;
      sep_q         <= 0;
      sep_zero_q    <= 1'b0;
    end else if (start && !busy) begin
      full_circle_q <= full_circle;
      az_count_q    <= az_count;
      el_count_q    <= el_count;
      sep_q         <= int'(merge_sep) * int'(fine_step);
      sep_zero_q    <= (merge_sep == '0);
    end
  end

  function automatic int unsigned kept_az(int i);
    return int'(kept[i][ENTRY_W-PCODE_W-1-:ANGLE_W]);
  endfunction

  function automatic int unsigned kept_el(int i);
    return int'(kept[i][ENTRY_W-PCODE_W-ANGLE_W-1-:ANGLE_W]);
  endfunction

  function automatic logic [3:0] kept_window(int i);
    return kept[i][3:0];
  endfunction

  // Accepted entries ascend by (code, az, el)
  function automatic logic kept_ordered();
    for (int i = 1; i < int'(M_MAX); i++) begin
      if (i < int'(kept_count) && kept[i-1][ENTRY_W-1:4] >= kept[i][ENTRY_W-1:4]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // No two accepted entries within the separation
  function automatic logic kept_apart();
    int unsigned az_gap;
    int unsigned el_gap;
    for (int i = 0; i < int'(M_MAX); i++) begin
      for (int j = i + 1; j < int'(M_MAX); j++) begin
        if (j < int'(kept_count)) begin
          az_gap = (kept_az(i) > kept_az(j)) ? kept_az(i) - kept_az(j) : kept_az(j) - kept_az(i);
          if (CIRCLE - az_gap < az_gap) begin
            az_gap = CIRCLE - az_gap;
          end
          el_gap = (kept_el(i) > kept_el(j)) ? kept_el(i) - kept_el(j) : kept_el(j) - kept_el(i);
          if (az_gap < sep_q && el_gap < sep_q) begin
            return 1'b0;
          end
          if (kept_el(i) == 9000 && kept_el(j) == 9000) begin  // one direction
            return 1'b0;
          end
        end
      end
    end
    return 1'b1;
  endfunction

  // Two accepted entries from one fine window
  function automatic logic kept_shared();
    for (int i = 0; i < int'(M_MAX); i++) begin
      for (int j = i + 1; j < int'(M_MAX); j++) begin
        if (j < int'(kept_count) && kept_window(i) == kept_window(j)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Lowest inner-edge point and lowest other code of every fine window, from
  // the returned points, by the rule of the specification
  localparam int unsigned FINE_KEY_W = PCODE_W + 2 * ANGLE_W;

  logic [WIN_W-1:0] fine_size_q;
  logic [WIN_W-1:0] along_q;
  logic [WIN_W-1:0] across_q;
  logic [ANGLE_W-1:0] fine_step_q;
  logic [M_MAX-1:0]                 real_q;  // fine windows of real entries
  logic [M_MAX-1:0][FINE_KEY_W-1:0] edge_key_q;
  logic [M_MAX-1:0][   PCODE_W-1:0] inner_code_q;
  int unsigned                      column_q;
  logic                             fine_point;
  logic [2:0]                       fine_window;
  int unsigned                      fine_column;
  int unsigned                      fine_row;
  logic                             fine_edge;
  logic [FINE_KEY_W-1:0]            fine_key;

  assign fine_point  = pval_valid && pval_meta[15:14] == PASS_FINE && !pval_meta[7];
  assign fine_window = pval_meta[13:11];
  assign fine_column = pval_meta[10] ? 0 : (pval_meta[9] ? column_q + 1 : column_q);
  assign fine_row    = int'(pval_meta[6:0]);
  assign fine_key    = {pval_pcode, pval_az, pval_el};
  assign fine_edge   = fine_column == 0 || fine_column == int'(fine_size_q) - 1 ||
                       (fine_row == 0 && !bottom_edge[fine_window]) ||
                       (fine_row == int'(fine_size_q) - 1 && !top_edge[fine_window]);

  always_ff @(posedge clk_i) begin
    if (start && !busy) begin
      fine_size_q <= fine_size;
      along_q     <= recentre_along;
      across_q    <= recentre_across;
      fine_step_q <= fine_step;
    end
  end

  always_ff @(posedge clk_i) begin
    if (point_valid && point_pass == PASS_FINE && point_first && !point_recentre &&
        point_window == '0) begin
      real_q <= track_q ? table_mask_q : coarse_valid;
    end
    if (fine_point) begin
      column_q <= fine_column;
      if (pval_meta[10]) begin
        edge_key_q[fine_window]   <= fine_key;
        inner_code_q[fine_window] <= '1;
      end else if (fine_edge && fine_key < edge_key_q[fine_window]) begin
        edge_key_q[fine_window] <= fine_key;
      end else if (!fine_edge && pval_pcode < inner_code_q[fine_window]) begin
        inner_code_q[fine_window] <= pval_pcode;
      end
    end
  end

  function automatic logic expected_trigger(logic [2:0] window);
    return real_q[window] && edge_key_q[window][FINE_KEY_W-1-:PCODE_W] < inner_code_q[window] &&
           edge_key_q[window][ANGLE_W-1:0] != 9000;
  endfunction

  // Pool entries of re-centre windows that did not trigger
  function automatic logic pool_untriggered();
    for (int i = 0; i < 4 * int'(M_MAX); i++) begin
      if (pool_valid[i] && pool_tag[i][3] && !trigger[pool_tag[i][2:0]]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ISSUE
  if (SPEC_II > 1) begin : g_spacing
    a_spacing :
    assert property (@(posedge clk_i) disable iff (off)
      point_valid |=> !point_valid [* SPEC_II-1]);
  end

  a_point_busy :
  assert property (@(posedge clk_i) disable iff (off) point_valid |-> busy);

  a_pval_latency :
  assert property (@(posedge clk_i) disable iff (off) pval_valid == flight_q[PIPE_LATENCY-1]);

  a_pval_busy :
  assert property (@(posedge clk_i) disable iff (off) pval_valid |-> busy);

  // BUSY
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (off) start |-> !busy);

  a_busy_rise :
  assert property (@(posedge clk_i) disable iff (off) start |=> busy);

  a_busy_hold :
  assert property (@(posedge clk_i) disable iff (off) busy && !result_valid |=> busy);

  a_busy_fall :
  assert property (@(posedge clk_i) disable iff (off) result_valid |=> !busy);

  a_stage_busy :
  assert property (@(posedge clk_i) disable iff (off) stage_busy == busy);

  // COMPLETION
  a_result_busy :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> busy);

  a_one_result :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> open_q == 2'd1);

  a_result_kind :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> result_kind == CMPL_RESULT);

  a_sources :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> 32'(result_sources) <= M_MAX);

  a_duration :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> elapsed_q == expected_q);

  a_duration_due :
  assert property (@(posedge clk_i) disable iff (off)
    busy && elapsed_q == expected_q |-> result_valid);

  // POLARIZATION PASS
  a_pol_code :
  assert property (@(posedge clk_i) disable iff (off)
    pol_point && pol_listed |-> pval_pcode == merged_pcode[pol_entry]);

  a_pol_entry :
  assert property (@(posedge clk_i) disable iff (off) pol_point |-> 32'(pol_entry) < M_MAX);

  a_pol_busy :
  assert property (@(posedge clk_i) disable iff (off) pol_valid |-> busy);

  a_pol_states :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> states_q == M_MAX);

  c_pol_empty :
  cover property (@(posedge clk_i) disable iff (off) pol_point && !pol_listed);

  // TRACK DWELLS
  a_track_pass :
  assert property (@(posedge clk_i) disable iff (off)
    point_valid && track_q |-> point_pass inside {PASS_FINE, PASS_POL});

  a_windows :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> windows_q == M_MAX);

  // RE-CENTRE PASS
  a_recentre_windows :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> recentres_q == (recentre_q ? M_MAX : 0));

  a_trigger_rule :
  assert property (@(posedge clk_i) disable iff (off)
    point_valid && point_first && point_recentre |->
    trigger[point_window] == expected_trigger(point_window));

  a_trigger_real :
  assert property (@(posedge clk_i) disable iff (off)
    point_valid && point_first && point_recentre && trigger[point_window] |->
    real_q[point_window]);

  a_trigger_zenith :
  assert property (@(posedge clk_i) disable iff (off)
    point_valid && point_first && point_recentre && trigger[point_window] |->
    edge_el[point_window] != 9000);

  a_trigger_point :
  assert property (@(posedge clk_i) disable iff (off)
    point_valid && point_first && point_recentre && trigger[point_window] |->
    {edge_az[point_window], edge_el[point_window]} == edge_key_q[point_window][2*ANGLE_W-1:0]);

  a_pool_triggered :
  assert property (@(posedge clk_i) disable iff (off) !pool_untriggered());

  c_recentre_low :
  cover property (@(posedge clk_i) disable iff (off) side_seen && side[0]);

  c_recentre_high :
  cover property (@(posedge clk_i) disable iff (off) side_seen && side[1] && !side[0]);

  c_recentre_first :
  cover property (@(posedge clk_i) disable iff (off) side_seen && side[2] && side[1:0] == '0);

  c_recentre_last :
  cover property (@(posedge clk_i) disable iff (off) side_seen && side == 4'b1000);

  c_recentre_corner :
  cover property (@(posedge clk_i) disable iff (off) side_seen && $countones(side) > 1);

  c_recentre_seam :
  cover property (@(posedge clk_i) disable iff (off)
    placed && placed_trigger &&
    int'(placed_az) + (int'(placed_upright ? across_q : along_q) - 1) * int'(fine_step_q) >=
    CIRCLE);

  c_recentre_shift :
  cover property (@(posedge clk_i) disable iff (off)
    shift_seen && shift_trigger && (shift_low > shift_top || shift_low < shift_first));

  c_recentre_valley :
  cover property (@(posedge clk_i) disable iff (off) pool_insert && insert_recentre);

  a_track_flags :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> result_flags[FLAG_TRACK] == track_q &&
                     result_flags[FLAG_SEEDS_EMPTY] == (track_q && seeds_empty_q));

  a_track_seed_seq :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> seed_seq == (track_q ? seeds_seq_q : '0));

  a_track_empty :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid && track_q && seeds_empty_q |-> result_sources == '0);

  // SEED TABLE
  a_table_write :
  assert property (@(posedge clk_i) disable iff (off) seed_write |-> result_valid);

  a_table_rule :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid |-> seed_write == table_taken());

  a_table_copy :
  assert property (@(posedge clk_i) disable iff (off) seed_copy |-> start && !busy && track);

  a_table_copy_due :
  assert property (@(posedge clk_i) disable iff (off) start && !busy && track |-> seed_copy);

  a_table_one :
  assert property (@(posedge clk_i) disable iff (off) !(seed_write && seed_copy));

  a_table_content :
  assert property (@(posedge clk_i) disable iff (off)
    seed_write |=> table_valid == count_mask($past(result_sources)) &&
                   table_seq == $past(result_seq) && table_az == $past(result_az) &&
                   table_el == $past(result_el));

  a_table_hold :
  assert property (@(posedge clk_i) disable iff (off)
    !seed_write |=> $stable(table_valid) && $stable(table_seq));

  a_table_reset :
  assert property (@(posedge clk_i) !rst_ni |=> table_valid == '0 && table_seq == '0);

  a_track_clocks :
  assert property (@(posedge clk_i) disable iff (off)
    result_valid && track_q && last_seen_q && track_size_q == last_size_q &&
    track_area_q == last_area_q |->
    elapsed_q == last_clocks_q);

  c_track_empty :
  cover property (@(posedge clk_i) disable iff (off) result_valid && track_q && seeds_empty_q);

  c_track_partial :
  cover property (@(posedge clk_i) disable iff (off)
    start && !busy && track && table_valid[0] && !table_valid[M_MAX-1]);

  c_track_coast :
  cover property (@(posedge clk_i) disable iff (off)
    result_valid && track_q && !seeds_empty_q && result_sources == '0);

  c_table_kept :
  cover property (@(posedge clk_i) disable iff (off)
    result_valid && !track_q && result_sources == '0 && !seed_write);

  // SPECTRUM DUMP
  a_dump_start :
  assert property (@(posedge clk_i) disable iff (off) start && !busy |=> dump_start);

  a_dump_start_busy :
  assert property (@(posedge clk_i) disable iff (off) dump_start |-> busy && $past(start));

  a_dump_busy :
  assert property (@(posedge clk_i) disable iff (off) dump_valid |-> busy && dump_request);

  a_dump_last :
  assert property (@(posedge clk_i) disable iff (off) dump_valid && dump_last |=> !dump_valid);

  // MERGE
  a_kept_count :
  assert property (@(posedge clk_i) disable iff (off) 32'(kept_count) <= M_MAX);

  a_kept_order :
  assert property (@(posedge clk_i) disable iff (off) kept_ordered());

  a_kept_apart :
  assert property (@(posedge clk_i) disable iff (off) kept_apart());

  a_pool_settled :
  assert property (@(posedge clk_i) disable iff (off) merge_reading |-> !pool_insert);

  a_merge_done :
  assert property (@(posedge clk_i) disable iff (off) result_valid |-> !merge_busy);

  a_merge_busy :
  assert property (@(posedge clk_i) disable iff (off) merge_busy |-> busy);

  c_merge_drop :
  cover property (@(posedge clk_i) disable iff (off) merge_drop && !sep_zero_q);

  c_merge_full :
  cover property (@(posedge clk_i) disable iff (off) result_valid && 32'(kept_count) == M_MAX);

  c_pool_overflow :
  cover property (@(posedge clk_i) disable iff (off) pool_insert && pool_full);

  c_sep_zero :
  cover property (@(posedge clk_i) disable iff (off)
    result_valid && sep_zero_q && kept_count > 1);

  c_cell_pair :
  cover property (@(posedge clk_i) disable iff (off) result_valid && kept_shared());

  // CORNER VALLEYS
  c_seam :
  cover property (@(posedge clk_i) disable iff (off)
    coarse_valley && full_circle_q && (coarse_index == '0 || coarse_index == az_count_q - 1'b1));

  c_el_low :
  cover property (@(posedge clk_i) disable iff (off) coarse_valley && coarse_row == '0);

  c_el_high :
  cover property (@(posedge clk_i) disable iff (off)
    coarse_valley && coarse_row == el_count_q - 1'b1);

  c_dump :
  cover property (@(posedge clk_i) disable iff (off) dump_valid && dump_last);

  c_sources :
  cover property (@(posedge clk_i) disable iff (off) result_valid && result_sources != '0);

  c_middle :
  cover property (@(posedge clk_i) disable iff (off) start && mid_size != '0);

  c_open :
  cover property (@(posedge clk_i) disable iff (off) start && !full_circle);

endmodule

bind fg_valley fg_valley_chk #(
  .M_MAX       (M_MAX),
  .SPEC_II     (SPEC_II),
  .PIPE_LATENCY(PIPE_LATENCY),
  .POL_LATENCY (POL_LATENCY),
  .COUNT_W     ($clog2(M_MAX + 1))
) u_fg_valley_chk (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .start          (sub.start),
  .busy           (sub.busy),
  .track          (sub.ctx.desc.track),
  .full_circle    (sub.ctx.grid.full_circle),
  .az_count       (sub.ctx.grid.az_count),
  .el_count       (sub.ctx.grid.el_count),
  .mid_size       (sub.ctx.grid.mid_size),
  .fine_size      (sub.ctx.grid.fine_size),
  .fine_step      (sub.ctx.grid.fine_step),
  .recentre_along (sub.ctx.grid.recentre_along),
  .recentre_across(sub.ctx.grid.recentre_across),
  .merge_sep      (sub.ctx.thresh.merge_sep),
  .stage_busy     (stat.stage_b_busy),
  .point_valid    (point.valid),
  .point_pass     (point.meta[15:14]),
  .point_first    (point.meta[10]),
  .point_recentre (point.meta[7]),
  .point_window   (point.meta[13:11]),
  .pval_valid     (pval.valid),
  .pval_meta      (pval.meta),
  .pval_pcode     (pval.pcode),
  .pval_az        (pval.az),
  .pval_el        (pval.el),
  .pol_valid      (pol.valid),
  .result_valid   (result.valid),
  .result_kind    (result.kind),
  .result_sources (result.record.sources),
  .result_seq     (result.record.seq),
  .result_flags   (result.record.flags),
  .seed_seq       (result.record.seed_seq),
  .result_az      (result_az),
  .result_el      (result_el),
  .dump_start     (dump.start),
  .dump_request   (dump.request),
  .dump_valid     (dump.valid),
  .dump_last      (dump.last),
  .seed_write     (seed_write),
  .seed_copy      (u_seeds.copy_i),
  .table_valid    (u_seeds.table_valid_q),
  .table_seq      (u_seeds.table_seq_q),
  .table_az       (u_seeds.table_az_q),
  .table_el       (u_seeds.table_el_q),
  .coarse_valley  (u_scan.valley_q && u_scan.valley_coarse_q),
  .coarse_index   (u_scan.valley_index_q),
  .coarse_row     (u_scan.valley_row_q),
  .pool_insert    (u_scan.fine_insert),
  .insert_recentre(u_scan.valley_recentre_q),
  .pool_full      (&pool_valid),
  .merge_reading  (u_merge.read_left_q != '0),
  .merge_busy     (u_merge.read_left_q != '0 || u_merge.cand_valid_q || u_merge.diff_valid_q ||
                   u_merge.near_valid_q),
  .merge_drop     (u_merge.near_valid_q && u_merge.conflict),
  .kept_count     (u_merge.kept_count_q),
  .kept           (u_merge.kept_q),
  .merged_valid   (fine_valid),
  .merged_pcode   (fine_pcode),
  .coarse_valid   (coarse_valid),
  .bottom_edge    (bottom_edge),
  .top_edge       (top_edge),
  .trigger        (trigger),
  .edge_az        (edge_az),
  .edge_el        (edge_el),
  .side_seen      (u_plan.recentre_i && u_plan.stage_valid_q[0] && u_plan.read_hit_q),
  .side           (u_plan.read_side_q),
  .placed         (u_plan.recentre_i && u_plan.write),
  .placed_trigger (u_plan.trigger_q[u_plan.write_window]),
  .placed_upright (u_plan.clamp_upright_q),
  .placed_az      (u_plan.wrap_az_q),
  .shift_seen     (u_plan.recentre_i && u_plan.stage_valid_q[3]),
  .shift_trigger  (u_plan.trigger_q[u_plan.stage_window_q[3]]),
  .shift_low      (u_plan.low_el_q),
  .shift_top      (u_plan.low_top_q),
  .shift_first    (u_plan.el_first_q),
  .pool_valid     (pool_valid),
  .pool_tag       (pool_tag)
);
