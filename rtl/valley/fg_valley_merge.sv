// Merge of the candidate pool into the accepted list, one entry a clock.
module fg_valley_merge
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX  = 6,
  parameter int unsigned TAG_W  = 4,
  parameter int unsigned DIFF_W = ANGLE_W + 2  // signed angle differences
) (
  input logic clk_i,
  input logic rst_ni,
  input logic clear_i,  // new dwell
  // candidate pool, sorted by (code, az, el)
  input logic [4*M_MAX-1:0] pool_valid_i,
  input logic [4*M_MAX-1:0][PCODE_W+2*ANGLE_W-1:0] pool_key_i,
  input logic [4*M_MAX-1:0][TAG_W-1:0] pool_tag_i,
  input logic merge_start_i,  // pool is settled from the next clock
  input logic [DIFF_W-1:0] merge_sep_i,  // 0.01 degree, at most 65536
  // accepted valleys, sorted
  output logic [M_MAX-1:0] fine_valid_o,
  output logic [M_MAX-1:0][PCODE_W-1:0] fine_pcode_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] fine_az_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] fine_el_o
);

  localparam int unsigned FINE_KEY_W = PCODE_W + 2 * ANGLE_W;
  localparam int unsigned POOL = 4 * M_MAX;
  localparam int unsigned READ_W = $clog2(POOL);
  localparam int unsigned READS = 1 << READ_W;  // read index range, padded
  localparam int unsigned REFS = M_MAX + 2;  // accepted entries and two in flight
  localparam int unsigned COUNT_W = $clog2(M_MAX + 1);
  localparam logic [ANGLE_W-1:0] ZENITH = ANGLE_W'(9000);
  localparam logic [DIFF_W-1:0] CIRCLE = DIFF_W'(FULL_CIRCLE);

  // Pool entry, ordered by (code, az, el). The tag names the window of the
  // valley, which only the checker reads.
  typedef struct packed {
    logic [FINE_KEY_W-1:0] key;
    logic [TAG_W-1:0]      tag;
  } entry_t;

  // MERGE READ
  // The pool is read in order, one entry a clock. Reads past the valid
  // entries carry no candidate.
  entry_t [ READS-1:0] pool_all;
  logic   [ READS-1:0] pool_valid_all;
  logic   [  READ_W:0] read_left_q;
  logic   [READ_W-1:0] read_index_q;
  logic                cand_valid_q;
  entry_t              cand_q;

  for (genvar i = 0; i < READS; i++) begin : g_read
    if (i < POOL) begin : g_entry
      assign pool_all[i]       = '{key: pool_key_i[i], tag: pool_tag_i[i]};
      assign pool_valid_all[i] = pool_valid_i[i];
    end else begin : g_pad
      assign pool_all[i]       = '0;
      assign pool_valid_all[i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      read_left_q  <= '0;
      cand_valid_q <= 1'b0;
    end else begin
      if (merge_start_i) begin
        read_left_q <= (READ_W + 1)'(POOL);
      end else if (read_left_q != '0) begin
        read_left_q <= read_left_q - 1'b1;
      end
      cand_valid_q <= (read_left_q != '0) && pool_valid_all[read_index_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (merge_start_i) begin
      read_index_q <= '0;
    end else if (read_left_q != '0) begin
      read_index_q <= read_index_q + 1'b1;
    end
    cand_q <= pool_all[read_index_q];
  end

  // SEPARATION LIMITS
  // Azimuth differences lie within the separation below sep or above
  // 36000 - sep in magnitude, so the bank compares the raw difference with
  // four limits formed at the merge start.
  logic [DIFF_W-1:0] sep_q;
  logic [DIFF_W-1:0] sep_neg_q;
  logic [DIFF_W-1:0] far_q;
  logic [DIFF_W-1:0] far_neg_q;

  always_ff @(posedge clk_i) begin
    if (merge_start_i) begin
      sep_q     <= merge_sep_i;
      sep_neg_q <= '0 - merge_sep_i;
      far_q     <= CIRCLE - merge_sep_i;
      far_neg_q <= merge_sep_i - CIRCLE;
    end
  end

  // COMPARATOR BANK
  // A candidate meets the accepted entries as they stand when it leaves the
  // read register. The two candidates ahead of it decide later, so it is also
  // compared with them, and their decisions are applied in the last stage.
  entry_t [  M_MAX-1:0]             kept_q;
  logic   [COUNT_W-1:0]             kept_count_q;
  entry_t [   REFS-1:0]             ref_entry;
  logic   [   REFS-1:0]             ref_valid;
  logic   [   REFS-1:0][DIFF_W-1:0] az_diff_q;
  logic   [   REFS-1:0][DIFF_W-1:0] el_diff_q;
  logic   [   REFS-1:0]             ref_valid_q;
  logic   [   REFS-1:0]             zenith_pair_q;  // both at elevation 9000
  logic   [   REFS-1:0]             near_q;
  logic                             near_valid_q;
  entry_t                           near_cand_q;
  logic                             diff_valid_q;
  entry_t                           diff_cand_q;
  logic                             accepted_q;  // candidate one ahead
  logic                             accepted_late_q;  // candidate two ahead
  logic                             conflict;
  logic                             accept;

  for (genvar k = 0; k < M_MAX; k++) begin : g_kept_ref
    assign ref_entry[k] = kept_q[k];
    assign ref_valid[k] = (COUNT_W'(k) < kept_count_q);
  end

  assign ref_entry[M_MAX]   = diff_cand_q;
  assign ref_valid[M_MAX]   = 1'b1;
  assign ref_entry[M_MAX+1] = near_cand_q;
  assign ref_valid[M_MAX+1] = 1'b1;

  // differences
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < REFS; k++) begin
      az_diff_q[k] <= DIFF_W'(cand_q.key[2*ANGLE_W-1:ANGLE_W]) -
                      DIFF_W'(ref_entry[k].key[2*ANGLE_W-1:ANGLE_W]);
      el_diff_q[k] <= DIFF_W'(cand_q.key[ANGLE_W-1:0]) - DIFF_W'(ref_entry[k].key[ANGLE_W-1:0]);
      zenith_pair_q[k] <= cand_q.key[ANGLE_W-1:0] == ZENITH
                          && ref_entry[k].key[ANGLE_W-1:0] == ZENITH;
    end
    ref_valid_q <= ref_valid;
    diff_cand_q <= cand_q;
  end

  // limits
  // Two zenith valleys are one direction, so they are near whatever the
  // separation, including 0.
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < REFS; k++) begin
      near_q[k] <= ref_valid_q[k] &&
        (($signed(az_diff_q[k]) < $signed(sep_q) && $signed(az_diff_q[k]) > $signed(sep_neg_q)) ||
         $signed(az_diff_q[k]) > $signed(far_q) || $signed(az_diff_q[k]) < $signed(far_neg_q)) &&
        $signed(el_diff_q[k]) < $signed(sep_q) && $signed(el_diff_q[k]) > $signed(sep_neg_q) ||
        ref_valid_q[k] && zenith_pair_q[k];
    end
    near_cand_q <= diff_cand_q;
  end

  // decision
  assign conflict = (|near_q[M_MAX-1:0]) || (near_q[M_MAX] && accepted_q) ||
                    (near_q[M_MAX + 1] && accepted_late_q);
  assign accept = near_valid_q && !conflict && (kept_count_q < COUNT_W'(M_MAX));

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      diff_valid_q    <= 1'b0;
      near_valid_q    <= 1'b0;
      accepted_q      <= 1'b0;
      accepted_late_q <= 1'b0;
      kept_count_q    <= '0;
    end else begin
      diff_valid_q    <= cand_valid_q;
      near_valid_q    <= diff_valid_q;
      accepted_q      <= accept;
      accepted_late_q <= accepted_q;
      if (accept) begin
        kept_count_q <= kept_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < M_MAX; k++) begin
      if (accept && kept_count_q == COUNT_W'(k)) begin
        kept_q[k] <= near_cand_q;
      end
    end
  end

  for (genvar i = 0; i < M_MAX; i++) begin : g_fine
    assign fine_valid_o[i] = (COUNT_W'(i) < kept_count_q);
    assign fine_pcode_o[i] = kept_q[i].key[FINE_KEY_W-1:2*ANGLE_W];
    assign fine_az_o[i]    = kept_q[i].key[2*ANGLE_W-1:ANGLE_W];
    assign fine_el_o[i]    = kept_q[i].key[ANGLE_W-1:0];
  end

endmodule
