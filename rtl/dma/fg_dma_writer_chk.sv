// Assertions on the write engine's ring issue and its record and bulk ports.
module fg_dma_writer_chk
  import fg_pkg::*;
#(
    parameter int unsigned BEATS = 9,
    parameter int unsigned BULK_SOURCES = 1,
    parameter int unsigned BURST_MAX = 16,
    localparam int unsigned SOURCE_W = $clog2(BULK_SOURCES + 1),
    localparam int unsigned SLOT_SHIFT = $clog2(RECORD_BYTES)
) (
    input logic clk_i,
    input logic rst_ni,
    // address channel
    input logic awvalid,
    input logic awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [7:0] awlen,
    input logic [2:0] awsize,
    input logic [1:0] awburst,
    input logic [3:0] awcache,
    input logic [2:0] awprot,
    input logic [SOURCE_W-1:0] aw_source,
    input logic [ID_W-1:0] aw_id,
    input logic aw_start,
    input logic bvalid,
    input logic bready,
    input logic [SOURCE_W-1:0] b_source,
    // ring
    input logic [SEQ_W-1:0] ring_tail,
    input logic [AXI_ADDR_W-1:SLOT_SHIFT] ring_base_row,
    input logic [SEQ_W-1:0] ring_mask,
    input logic [SEQ_W-1:0] issue_ptr,
    input logic [SEQ_W-1:0] head_ptr,
    input logic retire,
    // record port
    input logic [SEQ_W-1:0] commit_seq,
    input logic [SEQ_W-1:0] written_seq,
    input logic record_read,
    input logic [SLOT_W-1:0] record_read_slot,
    // bulk ports
    input logic [BULK_SOURCES-1:0] bulk_valid,
    input logic [BULK_SOURCES-1:0][AXI_ADDR_W-1:0] bulk_addr,
    input logic [BULK_SOURCES-1:0][7:0] bulk_len,
    input logic [BULK_SOURCES-1:0][ID_W-1:0] bulk_id,
    input logic [BULK_SOURCES-1:0] bulk_take,
    input logic [BULK_SOURCES-1:0] bulk_read,
    input logic [BULK_SOURCES-1:0] bulk_hold,
    input logic [BULK_SOURCES-1:0][SEQ_W-1:0] bulk_hold_seq
);

  localparam logic [SOURCE_W-1:0] SOURCE_RING = '0;

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  logic record_start;
  logic aw_handshake;
  logic b_handshake;
  logic awvalid_q;
  logic aw_new;

  assign record_start = aw_start && bulk_take == '0;
  assign aw_handshake = awvalid && awready;
  assign b_handshake  = bvalid && bready;
  assign aw_new       = awvalid && !awvalid_q;

  always_ff @(posedge clk_i) begin
    awvalid_q <= awvalid;
  end

  // Shadow of the ring pointers
  logic [SEQ_W-1:0] issue_count_q;
  logic [SEQ_W-1:0] retire_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      issue_count_q  <= '0;
      retire_count_q <= '0;
    end else begin
      issue_count_q  <= issue_count_q + SEQ_W'(aw_handshake && aw_source == SOURCE_RING);
      retire_count_q <= retire_count_q + SEQ_W'(retire);
    end
  end

  // ADDRESS ISSUE
  assert property (@(posedge clk_i) disable iff (off)
    awvalid |-> awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000
             && awaddr[7:0] == '0
             && (aw_source == SOURCE_RING ? awlen == 8'(BEATS - 1) : awlen < 8'(BURST_MAX)))
  else $error("AW attributes differ from the record or bulk burst");

  a_issue_counts :
  assert property (@(posedge clk_i) disable iff (off)
    issue_ptr == issue_count_q && head_ptr == retire_count_q)
  else $error("issue or head pointer differs from the count of its events");

  assert property (@(posedge clk_i) disable iff (off)
    record_start |-> ((issue_ptr - ring_tail) & ~ring_mask) == '0)
  else $error("record issued more than the ring size ahead of the tail");

  a_issue_committed :
  assert property (@(posedge clk_i) disable iff (off) record_start |-> issue_ptr != commit_seq)
  else $error("record issued before it committed");

  a_written_window :
  assert property (@(posedge clk_i) disable iff (off)
    (written_seq - issue_ptr) <= (commit_seq - issue_ptr))
  else $error("written pointer behind the issue pointer or ahead of the commit pointer");

  a_issue_written :
  assert property (@(posedge clk_i) disable iff (off) record_start |-> issue_ptr != written_seq)
  else $error("record issued before the buffer had written it");

  // A new burst on AW with no take in the clock before is a record, and its
  // address gives its sequence number. It stays a record until its handshake.
  logic [SEQ_W-1:0] ring_index;
  logic record_held;
  logic bulk_taken_q;
  logic aw_record_q;
  logic aw_record;

  assign ring_index = issue_count_q & ring_mask;
  assign aw_record  = awvalid && (aw_new ? !bulk_taken_q : aw_record_q);

  always_ff @(posedge clk_i) begin
    bulk_taken_q <= bulk_take != '0;
    aw_record_q  <= aw_record;
  end

  always_comb begin
    record_held = 1'b0;
    for (int source = 0; source < BULK_SOURCES; source++) begin
      record_held |= bulk_hold[source] && bulk_hold_seq[source] == issue_count_q;
    end
  end

  a_issue_address :
  assert property (@(posedge clk_i) disable iff (off) aw_new && $past(
      bulk_take
  ) == '0 |-> awaddr == {$past(
      ring_base_row
  ) + (AXI_ADDR_W - SLOT_SHIFT)'($past(
      ring_index
  )), SLOT_SHIFT'(0)})
  else $error("record address differs from its ring index");

  // The record is checked from the clock its burst starts to its handshake,
  // so a hold that begins while the address waits is caught as well.
  a_issue_held :
  assert property (@(posedge clk_i) disable iff (off) record_start || aw_record |-> !record_held)
  else $error("record issued while a bulk source holds it");

  a_retire_issued :
  assert property (@(posedge clk_i) disable iff (off) retire |-> head_ptr != issue_ptr)
  else $error("record retired before it was issued");

  // RECORD PORT
  // Beats are read only from records whose address is issued and that have
  // not retired.
  a_record_read :
  assert property (@(posedge clk_i) disable iff (off)
    record_read |-> SEQ_W'(SLOT_W'(record_read_slot - head_ptr[SLOT_W-1:0])) < issue_ptr - head_ptr)
  else $error("record beat read outside the issued records");

  // BULK PORTS
  // Per source: beats whose address handshake is done, beats read, bursts
  // issued and responses returned
  logic [BULK_SOURCES-1:0][31:0] bulk_beats_q;
  logic [BULK_SOURCES-1:0][31:0] bulk_reads_q;
  logic [BULK_SOURCES-1:0][31:0] bulk_bursts_q;
  logic [BULK_SOURCES-1:0][31:0] bulk_responses_q;
  logic [BULK_SOURCES-1:0] bulk_response;

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_bulk
    logic aw_bulk;

    assign aw_bulk = aw_handshake && aw_source == SOURCE_W'(source + 1);
    assign bulk_response[source] = b_handshake && b_source == SOURCE_W'(source + 1);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        bulk_beats_q[source]     <= '0;
        bulk_reads_q[source]     <= '0;
        bulk_bursts_q[source]    <= '0;
        bulk_responses_q[source] <= '0;
      end else begin
        if (aw_bulk) begin
          bulk_beats_q[source]  <= bulk_beats_q[source] + 32'(awlen) + 1'b1;
          bulk_bursts_q[source] <= bulk_bursts_q[source] + 1'b1;
        end
        bulk_reads_q[source]     <= bulk_reads_q[source] + 32'(bulk_read[source]);
        bulk_responses_q[source] <= bulk_responses_q[source] + 32'(bulk_response[source]);
      end
    end

    a_bulk_take :
    assert property (@(posedge clk_i) disable iff (off) bulk_take[source] |-> bulk_valid[source])
    else $error("bulk burst claimed without being offered");

    // Both look one clock back, so that a burst claimed or offered in the
    // first clock after a reset is still checked.
    a_bulk_issue :
    assert property (@(posedge clk_i) disable iff (off)
      $past(bulk_take[source]) |-> !$past(awvalid) && awvalid && awaddr == $past(
        bulk_addr[source]
    ) && awlen == $past(
        bulk_len[source]
    ) && aw_id == $past(
        bulk_id[source]
    ))
    else $error("bulk burst on AW differs from the one claimed");

    a_bulk_stable :
    assert property (@(posedge clk_i) disable iff (off)
      $past(bulk_valid[source] && !bulk_take[source]) |-> bulk_valid[source] && $stable(
        {bulk_addr[source], bulk_len[source], bulk_id[source]}
    ))
    else $error("bulk burst withdrawn or changed before it was claimed");

    a_bulk_read :
    assert property (@(posedge clk_i) disable iff (off)
      bulk_read[source] |-> bulk_reads_q[source] < bulk_beats_q[source])
    else $error("bulk beat read before its burst's address handshake");

    a_bulk_response :
    assert property (@(posedge clk_i) disable iff (off)
      bulk_response[source] |-> bulk_responses_q[source] < bulk_bursts_q[source])
    else $error("bulk response without an issued burst of that source");

    c_record_behind_bulk :
    cover property (@(posedge clk_i) disable iff (off) record_start && bulk_hold[source]);
  end

endmodule

bind fg_dma_writer fg_dma_writer_chk #(
    .BEATS       (BEATS),
    .BULK_SOURCES(BULK_SOURCES),
    .BURST_MAX   (BURST_MAX)
) u_fg_dma_writer_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .awvalid         (axi.awvalid),
    .awready         (axi.awready),
    .awaddr          (axi.awaddr),
    .awlen           (axi.awlen),
    .awsize          (axi.awsize),
    .awburst         (axi.awburst),
    .awcache         (axi.awcache),
    .awprot          (axi.awprot),
    .aw_source       (aw_source_q),
    .aw_id           (aw_id_q),
    .aw_start        (aw_start),
    .bvalid          (axi.bvalid),
    .bready          (axi.bready),
    .b_source        (b_source),
    .ring_tail       (cfg.ring_tail),
    .ring_base_row   (cfg.ring_base[AXI_ADDR_W-1:SLOT_SHIFT]),
    .ring_mask       (ring_mask_q),
    .issue_ptr       (issue_ptr_q),
    .head_ptr        (head_ptr_q),
    .retire          (retire),
    .commit_seq      (ring.commit_seq),
    .written_seq     (ring.written_seq),
    .record_read     (ring.read),
    .record_read_slot(ring.read_slot),
    .bulk_valid      (bulk_valid),
    .bulk_addr       (bulk_addr),
    .bulk_len        (bulk_len),
    .bulk_id         (bulk_id),
    .bulk_take       (bulk_take),
    .bulk_read       (bulk_read),
    .bulk_hold       (bulk_hold),
    .bulk_hold_seq   (bulk_hold_seq)
);
