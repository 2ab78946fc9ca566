// Polarization states, source count and result record of a dwell.
module fg_valley_record
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // dwell capture
  input  logic                               launch_i,
  input  logic    [  SRC_W-1:0]              sources_i,       // 0 is automatic
  input  logic    [FLOOR_W-1:0]              depth_thresh_i,
  input  logic    [ FLAG_W-1:0]              flags_i,
  input  logic    [  LEN_W-1:0]              snapshots_i,
  input  logic    [ TIME_W-1:0]              start_time_i,
  input  logic    [ TIME_W-1:0]              end_time_i,
  input  logic    [       31:0]              end_cycle_i,
  input  logic    [  DIM_W-1:0]              sources_max_i,
  input  logic    [  DIM_W-1:0]              dim_i,
  input  logic    [  EXP_W-1:0]              exponent_i,
  input  logic    [      N-1:0][  EIG_W-1:0] eig_i,
  input  logic                               noise_form_i,
  input  logic    [  SEQ_W-1:0]              seq_i,           // captured by the sequencer
  input  logic    [   ID_W-1:0]              dwell_id_i,
  input  logic                               track_i,
  input  logic                               seeds_empty_i,
  input  logic    [  SEQ_W-1:0]              seed_seq_i,
  // merged list and its states
  input  logic    [  M_MAX-1:0]              merged_valid_i,
  input  logic    [  M_MAX-1:0][PCODE_W-1:0] merged_pcode_i,
  input  logic    [  M_MAX-1:0][ANGLE_W-1:0] merged_az_i,
  input  logic    [  M_MAX-1:0][ANGLE_W-1:0] merged_el_i,
  input  logic                               pol_valid_i,
  input  logic    [  POL_W-1:0]              pol_state_i,
  // record
  input  logic                               finish_i,
  output record_t                            record_o
);

  localparam int unsigned WINDOW_W = (M_MAX > 1) ? $clog2(M_MAX) : 1;

  // DWELL CAPTURE
  logic                          automatic_q;
  logic [FLOOR_W-1:0]            depth_thresh_q;
  logic [  DIM_W-1:0]            sources_max_q;
  logic [ FLAG_W-1:0]            flags_q;
  logic [  DIM_W-1:0]            dim_q;
  logic [  EXP_W-1:0]            exponent_q;
  logic [  LEN_W-1:0]            snapshots_q;
  logic [ TIME_W-1:0]            start_time_q;
  logic [ TIME_W-1:0]            end_time_q;
  logic [       31:0]            end_cycle_q;
  logic [      N-1:0][EIG_W-1:0] eig_q;

  always_ff @(posedge clk_i) begin
    if (launch_i) begin
      automatic_q    <= (sources_i == '0);
      depth_thresh_q <= depth_thresh_i;
      sources_max_q  <= sources_max_i;
      flags_q        <= flags_i | (FLAG_W'(noise_form_i) << FLAG_NOISE_FORM);
      dim_q          <= dim_i;
      exponent_q     <= exponent_i;
      snapshots_q    <= snapshots_i;
      start_time_q   <= start_time_i;
      end_time_q     <= end_time_i;
      end_cycle_q    <= end_cycle_i;
      eig_q          <= eig_i;
    end
  end

  // POLARIZATION STATES
  // The states arrive in list order, one for each entry.
  logic [WINDOW_W-1:0]            pol_index_q;
  logic [   M_MAX-1:0][POL_W-1:0] pol_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || launch_i) begin
      pol_index_q <= '0;
    end else if (pol_valid_i) begin
      pol_index_q <= pol_index_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pol_valid_i) begin
      pol_q[pol_index_q] <= pol_state_i;
    end
  end

  // SOURCE COUNT
  logic [ M_MAX-1:0] deep;
  logic [ DIM_W-1:0] found_q;
  logic [ DIM_W-1:0] reported_q;
  logic [FLAG_W-1:0] track_flags;

  assign track_flags = (FLAG_W'(track_i) << FLAG_TRACK) |
                       (FLAG_W'(track_i && seeds_empty_i) << FLAG_SEEDS_EMPTY);

  always_comb begin
    for (int i = 0; i < M_MAX; i++) begin
      deep[i] = merged_valid_i[i] && (!automatic_q || merged_pcode_i[i] < depth_thresh_q);
    end
  end

  // The accepted list is sorted, so the deep entries form a prefix.
  always_ff @(posedge clk_i) begin
    found_q    <= DIM_W'($countones(deep));
    reported_q <= (found_q < sources_max_q) ? found_q : sources_max_q;
  end

  // RECORD
  record_t record_q;

  always_ff @(posedge clk_i) begin
    if (finish_i) begin
      record_q            <= '0;
      record_q.seq        <= seq_i;
      record_q.dwell_id   <= dwell_id_i;
      record_q.flags      <= flags_q | track_flags;
      record_q.seed_seq   <= track_i ? seed_seq_i : '0;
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
          record_q.az[i]    <= merged_az_i[i];
          record_q.el[i]    <= merged_el_i[i];
          record_q.depth[i] <= merged_pcode_i[i];
          record_q.pol[i]   <= pol_q[i];
        end
      end
    end
  end

  assign record_o = record_q;

endmodule
