// Assertions on the record writer's AXI4 master, sequence pointers, dump and export hold.
module fg_dma_chk
  import fg_pkg::*;
#(
  parameter int unsigned BULK_SOURCES = 1
) (
  input logic                  clk_i,
  input logic                  rst_ni,
  // write master
  input logic                  awvalid,
  input logic                  awready,
  input logic [AXI_ADDR_W-1:0] awaddr,
  input logic [           7:0] awlen,
  input logic [           2:0] awsize,
  input logic [           1:0] awburst,
  input logic [           3:0] awcache,
  input logic [           2:0] awprot,
  input logic                  wvalid,
  input logic                  wready,
  input logic [AXI_DATA_W-1:0] wdata,
  input logic [AXI_STRB_W-1:0] wstrb,
  input logic                  wlast,
  input logic                  bvalid,
  input logic                  bready,
  // sequence pointers
  input logic                  alloc,
  input logic [      SLOT_W:0] free_count,
  input logic [     SEQ_W-1:0] alloc_ptr,
  input logic [     SEQ_W-1:0] commit_ptr,
  input logic [     SEQ_W-1:0] issue_ptr,
  input logic [     SEQ_W-1:0] head_ptr,
  // spectrum dump
  input logic                  dump_start,
  input logic                  dump_valid,
  input logic                  dump_streaming,
  input logic                  dump_overflow,
  input logic                  dump_hold,
  input logic [     SEQ_W-1:0] dump_hold_seq,
  // covariance export
  input logic                  export_hold,
  input logic [     SEQ_W-1:0] export_hold_seq,
  // bulk ports
  input logic [BULK_SOURCES-1:0]             bulk_take,
  input logic [BULK_SOURCES-1:0]             note_valid,
  input logic [BULK_SOURCES-1:0][ SEQ_W-1:0] note_seq
);

  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned LEN_QUEUE = 8;

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // PROTOCOL BOOKKEEPING
  logic [31:0] aw_count_q;
  logic [31:0] w_burst_count_q;
  logic [31:0] b_count_q;
  logic [7:0] w_beat_q;
  logic [LEN_QUEUE-1:0][7:0] len_q;  // awlen of the bursts whose data is not sent
  logic [2:0] len_wr_q;
  logic [2:0] len_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_count_q      <= '0;
      w_burst_count_q <= '0;
      b_count_q       <= '0;
      w_beat_q        <= '0;
      len_wr_q        <= '0;
      len_rd_q        <= '0;
    end else begin
      if (awvalid && awready) begin
        aw_count_q      <= aw_count_q + 1'b1;
        len_q[len_wr_q] <= awlen;
        len_wr_q        <= len_wr_q + 1'b1;
      end
      if (wvalid && wready) begin
        w_beat_q <= wlast ? '0 : w_beat_q + 1'b1;
        if (wlast) begin
          w_burst_count_q <= w_burst_count_q + 1'b1;
          len_rd_q        <= len_rd_q + 1'b1;
        end
      end
      if (bvalid && bready) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  // ADDRESS CHANNEL
  // The handshake checks look one clock back rather than ahead, so that a
  // burst raised in the first clock after a reset is still held to them.
  assert property (@(posedge clk_i) disable iff (off)
    $past(awvalid && !awready) |-> awvalid && $stable(
    {awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("awvalid dropped or AW payload changed before awready");

  assert property (@(posedge clk_i) disable iff (off)
    awvalid |-> 9'(awaddr[11:4]) + 9'(awlen) < 9'd256)
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk_i) disable iff (off) aw_count_q - b_count_q <= OUTSTANDING_MAX)
  else $error("more than four bursts outstanding");

  // DATA CHANNEL
  assert property (@(posedge clk_i) disable iff (off)
    $past(wvalid && !wready) |-> wvalid && $stable(
    {wdata, wstrb, wlast}
  ))
  else $error("wvalid dropped or W payload changed before wready");

  assert property (@(posedge clk_i) disable iff (off)
    wvalid |-> wstrb == '1 && wlast == (w_beat_q == len_q[len_rd_q]))
  else $error("wlast not on the last beat of the burst, or a strobe is low");

  assert property (@(posedge clk_i) disable iff (off) wvalid |-> aw_count_q > w_burst_count_q)
  else $error("write data before its address was issued");

  // RESPONSE CHANNEL
  assert property (@(posedge clk_i) disable iff (off)
    bvalid && bready |-> b_count_q < w_burst_count_q)
  else $error("write response without a completed burst");

  // SEQUENCE POINTERS
  assert property (@(posedge clk_i) disable iff (off) alloc |-> free_count != '0)
  else $error("slot reserved with none free");

  assert property (@(posedge clk_i) disable iff (off)
    (alloc_ptr - head_ptr) <= SLOTS && (alloc_ptr - commit_ptr) <= (alloc_ptr - issue_ptr)
    && (alloc_ptr - issue_ptr) <= (alloc_ptr - head_ptr))
  else $error("sequence pointers out of order");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (off)
    {1'b0, free_count} == (SLOT_W + 2)'(SLOTS) - (SLOT_W + 2)'(alloc_ptr - head_ptr))
  else $error("free slot count differs from the reserved slots");

  // SPECTRUM DUMP
  assert property (@(posedge clk_i) disable iff (off) dump_start |-> !dump_streaming)
  else $error("dump start while the previous grid is still streaming");

  assert property (@(posedge clk_i) disable iff (off) $past(dump_overflow) |-> !dump_streaming)
  else $error("dump kept streaming after an overflow");

  assert property (@(posedge clk_i) disable iff (off) dump_streaming |-> dump_hold)
  else $error("dump streaming without holding its record");

  // BULK NOTES
  // A record counts as issued from its first clock on AW. A new burst on AW
  // that follows no take is a record, and stays one until its handshake.
  logic awvalid_q;
  logic bulk_taken_q;
  logic aw_record_q;
  logic aw_record;

  assign aw_record = awvalid && (!awvalid_q ? !bulk_taken_q : aw_record_q);

  always_ff @(posedge clk_i) begin
    awvalid_q    <= awvalid;
    bulk_taken_q <= bulk_take != '0;
    aw_record_q  <= aw_record;
  end

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_note
    a_note_reserved :
    assert property (@(posedge clk_i) disable iff (off)
      note_valid[source] |-> (note_seq[source] - head_ptr) < (alloc_ptr - head_ptr))
    else $error("bulk note for a sequence number that is not reserved");

    a_note_unissued :
    assert property (@(posedge clk_i) disable iff (off)
      note_valid[source] |-> (note_seq[source] - head_ptr) >= (issue_ptr - head_ptr)
                          && !(aw_record && note_seq[source] == issue_ptr))
    else $error("bulk note for a record that has been issued");
  end

  // The record of an open export waits for the export's last response.
  a_export_record :
  assert property (@(posedge clk_i) disable iff (off)
    !(aw_record && export_hold && export_hold_seq == issue_ptr))
  else $error("record issued while its export is open");

  c_dump_overflow :
  cover property (@(posedge clk_i) disable iff (off) dump_overflow);

  c_dump_hold :
  cover property (@(posedge clk_i) disable iff (off)
    dump_hold && !dump_streaming && dump_hold_seq == issue_ptr && issue_ptr != commit_ptr);

  // The issue pointer moves with a record's address handshake.
  c_dump_interleave :
  cover property (@(posedge clk_i) disable iff (off)
    dump_hold && dump_valid ##1 issue_ptr != $past(issue_ptr));

endmodule

bind fg_dma fg_dma_chk #(
  .BULK_SOURCES(BULK_SOURCES)
) u_fg_dma_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .awvalid       (axi.awvalid),
  .awready       (axi.awready),
  .awaddr        (axi.awaddr),
  .awlen         (axi.awlen),
  .awsize        (axi.awsize),
  .awburst       (axi.awburst),
  .awcache       (axi.awcache),
  .awprot        (axi.awprot),
  .wvalid        (axi.wvalid),
  .wready        (axi.wready),
  .wdata         (axi.wdata),
  .wstrb         (axi.wstrb),
  .wlast         (axi.wlast),
  .bvalid        (axi.bvalid),
  .bready        (axi.bready),
  .alloc         (slot.alloc),
  .free_count    (slot.free_count),
  .alloc_ptr     (slot.next_seq),
  .commit_ptr    (ring.commit_seq),
  .issue_ptr     (stat.ring_issue),
  .head_ptr      (stat.ring_head),
  .dump_start    (dump.start),
  .dump_valid    (dump.valid),
  .dump_streaming(dump_streaming),
  .dump_overflow (dump_overflow),
  .dump_hold     (bulk[BULK_DUMP].hold),
  .dump_hold_seq (bulk[BULK_DUMP].hold_seq),
  .export_hold   (bulk[BULK_EXPORT].hold),
  .export_hold_seq(bulk[BULK_EXPORT].hold_seq),
  .bulk_take     (bulk_take),
  .note_valid    (note_valid),
  .note_seq      (note_seq)
);
