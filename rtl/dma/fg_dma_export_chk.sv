// Assertions on the covariance export's acceptance, bursts, buffer and notes.
module fg_dma_export_chk
  import fg_pkg::*;
#(
    parameter int unsigned N         = 16,
    parameter int unsigned BURST_MAX = 16,
    parameter int unsigned OPEN_MAX  = 2
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    // covariance stream
    input logic                  ahead,
    input logic [     SEQ_W-1:0] ahead_seq,
    input logic                  ahead_request,
    input logic                  take,
    input logic                  header_valid,
    input logic [     SEQ_W-1:0] header_seq,
    input logic                  entry_valid,
    input logic                  entry_last,
    // settings
    input logic                  ring_enable,
    input logic [     SEQ_W-1:0] ring_mask,
    input logic [     SEQ_W-1:0] ring_tail,
    input logic [     SEQ_W-1:0] ring_issue,
    input logic [AXI_ADDR_W-1:0] export_base,
    input logic [          31:0] export_stride,
    // decision and buffer
    input logic                  accept,
    input logic                  skip,
    input logic                  ram_write,
    input logic [           7:0] ram_write_beat,
    input logic                  filling,
    input logic [           7:0] filled,
    input logic [           7:0] read_beat,
    // write engine side
    input logic                  valid,
    input logic [AXI_ADDR_W-1:0] addr,
    input logic [           7:0] len,
    input logic                  burst_take,
    input logic                  read,
    input logic                  response,
    input logic                  hold,
    input logic [     SEQ_W-1:0] hold_seq,
    input logic                  note_valid,
    input logic [     SEQ_W-1:0] note_seq,
    input logic [    FLAG_W-1:0] note_flags
);

  localparam int unsigned BEATS = export_beats(N);
  localparam int unsigned BURSTS = (BEATS + BURST_MAX - 1) / BURST_MAX;
  localparam int unsigned SLOT_BYTES = 4096;
  localparam int unsigned BURST_BYTES = BURST_MAX * AXI_DATA_W / 8;

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  // Shadow of the export in flight: its slot, bursts claimed and answered,
  // and the clocks since the last response of the previous export
  logic                  open_q;
  logic [     SEQ_W-1:0] seq_q;
  logic [AXI_ADDR_W-1:0] slot_q;
  logic [          31:0] claimed_q;
  logic [          31:0] answered_q;
  logic [          31:0] since_q;
  logic                  final_response;
  assign final_response = response && answered_q + 1 == BURSTS;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q     <= 1'b0;
      claimed_q  <= '0;
      answered_q <= '0;
      since_q    <= 32'd1000;
    end else begin
      if (since_q < 32'd1000) begin
        since_q <= since_q + 1;
      end
      if (accept) begin
        open_q     <= 1'b1;
        claimed_q  <= '0;
        answered_q <= '0;
      end else begin
        claimed_q  <= claimed_q + 32'(burst_take);
        answered_q <= answered_q + 32'(response);
        if (final_response) begin
          open_q  <= 1'b0;
          since_q <= 32'd1;
        end
      end
    end
  end

  // Register values one and two clocks back, and the slot of an accepted take
  logic                        asked_q;
  logic [SEQ_W-1:0]            ahead_seq_q;
  logic [SEQ_W-1:0]            mask_q;
  logic [      1:0]            enable_q;
  logic [      1:0][SEQ_W-1:0] tail_q;
  logic [      1:0][SEQ_W-1:0] issue_q;
  logic                        refused_q;

  // The request, RING_EN and skip copies are reset as the unit resets its
  // own, so a take in the first clocks after a reset is refused, not judged
  // by values from before it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      asked_q   <= 1'b0;
      enable_q  <= '0;
      refused_q <= 1'b0;
    end else begin
      asked_q   <= ahead && ahead_request;
      enable_q  <= {enable_q[0], ring_enable};
      refused_q <= take && asked_q && !accept;
    end
  end

  always_ff @(posedge clk_i) begin
    ahead_seq_q <= ahead_seq;
    mask_q      <= ring_mask;
    tail_q      <= {tail_q[0], ring_tail};
    issue_q     <= {issue_q[0], ring_issue};
    if (accept) begin
      seq_q  <= ahead_seq_q;
      slot_q <= export_base + AXI_ADDR_W'(ahead_seq_q & ring_mask) * AXI_ADDR_W'(export_stride);
    end
  end

  // ACCEPTANCE
  // The rule, from the register values two clocks before the take and the
  // clocks since the last response
  logic [SEQ_W-1:0] size;
  logic             expected_accept;

  assign size = mask_q + 1'b1;
  assign expected_accept = asked_q && enable_q[1]
                        && (ahead_seq_q - tail_q[1]) < size
                        && (issue_q[1] - tail_q[1]) <= size
                        && !open_q && since_q >= 3;

  a_accept_rule :
  assert property (@(posedge clk_i) disable iff (off) take |-> accept == expected_accept)
  else $error("export accepted or refused against the rule of the register values");

  a_accept_idle :
  assert property (@(posedge clk_i) disable iff (off) accept |-> !open_q && since_q >= 3)
  else $error("export accepted while the buffer is busy");

  a_skip :
  assert property (@(posedge clk_i) disable iff (off) skip == refused_q)
  else $error("export skip pulse differs from the refused takes");

  // BURSTS
  a_open_max :
  assert property (@(posedge clk_i) disable iff (off) claimed_q - answered_q <= OPEN_MAX)
  else $error("more than two export bursts outstanding");

  a_burst_slot :
  assert property (@(posedge clk_i) disable iff (off)
    valid |-> open_q && addr[7:0] == '0
           && addr == slot_q + AXI_ADDR_W'(claimed_q * BURST_BYTES)
           && (claimed_q + 1) * BURST_BYTES <= SLOT_BYTES
           && 32'(len) + 1 == ((claimed_q + 1 == BURSTS) ? BEATS - BURST_MAX * (BURSTS - 1)
                                                          : BURST_MAX))
  else $error("export burst not aligned or outside its slot");

  a_burst_filled :
  assert property (@(posedge clk_i) disable iff (off)
    valid |-> 32'(filled) >= claimed_q * BURST_MAX + 32'(len) + 1)
  else $error("export burst offered before its beats are in the buffer");

  // BUFFER
  a_read_written :
  assert property (@(posedge clk_i) disable iff (off) read |-> read_beat < filled)
  else $error("export beat read before it was written");

  a_write_order :
  assert property (@(posedge clk_i) disable iff (off)
    ram_write |-> ram_write_beat == filled && 32'(ram_write_beat) < BEATS)
  else $error("export beat written out of order or beyond the export");

  a_header_seq :
  assert property (@(posedge clk_i) disable iff (off) header_valid && filling |-> header_seq == seq_q)
  else $error("header of another dwell while an export fills");

  a_entries_end :
  assert property (@(posedge clk_i) disable iff (off)
    entry_valid && entry_last && filling |=> !filling ##1 filled == 8'(BEATS))
  else $error("export buffer not full after the last entry");

  // HOLD AND NOTES
  a_hold_open :
  assert property (@(posedge clk_i) disable iff (off) open_q |-> hold && hold_seq == seq_q)
  else $error("record of an open export not held");

  a_note_before_release :
  assert property (@(posedge clk_i) disable iff (off) $fell(
      hold
  ) |-> $past(
      note_valid && note_seq == hold_seq && !note_flags[FLAG_EXPORT_SKIP]
  ))
  else $error("export hold released before its note reached the record buffer");

  c_refused_busy :
  cover property (@(posedge clk_i) disable iff (off) take && !accept && open_q);

  c_two_open :
  cover property (@(posedge clk_i) disable iff (off) claimed_q - answered_q == OPEN_MAX);

endmodule

bind fg_dma_export fg_dma_export_chk #(
    .N        (N),
    .BURST_MAX(BURST_MAX),
    .OPEN_MAX (OPEN_MAX)
) u_fg_dma_export_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .ahead         (cov_export.ahead),
    .ahead_seq     (cov_export.ahead_seq),
    .ahead_request (cov_export.ahead_request),
    .take          (cov_export.take),
    .header_valid  (cov_export.header_valid),
    .header_seq    (cov_export.seq),
    .entry_valid   (cov_export.entry_valid),
    .entry_last    (cov_export.entry_last),
    .ring_enable   (ring_enable_i),
    .ring_mask     (ring_mask_i),
    .ring_tail     (ring_tail_i),
    .ring_issue    (ring_issue_i),
    .export_base   (export_base_i),
    .export_stride (export_stride_i),
    .accept        (accept),
    .skip          (skip_o),
    .ram_write     (ram_wr_en_q),
    .ram_write_beat(8'(ram_wr_addr_q)),
    .filling       (filling_q),
    .filled        (8'(filled_q)),
    .read_beat     (8'(read_beat_q)),
    .valid         (burst.valid),
    .addr          (burst.addr),
    .len           (burst.len),
    .burst_take    (burst.take),
    .read          (burst.read),
    .response      (burst.response),
    .hold          (burst.hold),
    .hold_seq      (burst.hold_seq),
    .note_valid    (burst.note_valid),
    .note_seq      (burst.note_seq),
    .note_flags    (burst.note_flags)
);
