// Spectrum dump packing, beat FIFO and burst planning of the record writer.
module fg_dma_dump
  import fg_pkg::*;
#(
  parameter int unsigned FIFO_DEPTH = 64,  // beats
  parameter int unsigned BURST_MAX  = 16   // beats, 256 bytes
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
         fg_dump_if.dst                  dump,
  // ring and dump settings
  input  logic                           ring_enable_i,
  input  logic          [     SEQ_W-1:0] ring_mask_i,    // ring index bits
  input  logic          [     SEQ_W-1:0] ring_tail_i,
  input  logic          [     SEQ_W-1:0] ring_issue_i,
  input  logic          [AXI_ADDR_W-1:0] dump_base_i,
  input  logic          [          31:0] dump_stride_i,
  // bursts, beats, responses and the record note on the write engine
         fg_bulk_if.src                  burst,
  // state for the checker
  output logic                           streaming_o,
  output logic                           overflow_o
);

  localparam int unsigned PTR_W = $clog2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = PTR_W + 1;
  localparam int unsigned LANES = AXI_DATA_W / PCODE_W;
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned PAGE_SHIFT = 12;  // dump slots are 4 KB aligned
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned INDEX_W = 16;  // ring index, RING_LOG2_SIZE <= 16
  localparam int unsigned OPEN_W = 4;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FIFO_DEPTH);
  localparam logic [COUNT_W-1:0] BURST = COUNT_W'(BURST_MAX);

  // START
  // A dump starts when its ring slot is free, no tail beyond RING_ISSUE makes
  // the ring look emptier than it is, and the previous dump has received its
  // last response. Otherwise it is skipped and flagged.
  logic [SEQ_W-1:0] issue_before;  // RING_ISSUE - RING_TAIL - 1
  logic             issue_room;
  logic             slot_free;
  logic             accept;
  logic             refused;  // requested and not accepted
  logic             busy_q;
  logic             streaming_q;
  logic [SEQ_W-1:0] seq_q;
  logic [ ID_W-1:0] dwell_id_q;
  logic             cut_q;  // of the dwell whose dump started last
  logic [SEQ_W-1:0] start_seq_q;
  logic             overflow;

  // RING_ISSUE - RING_TAIL <= 2^RING_LOG2_SIZE is taken as a difference of 0 or
  // a difference less one below the ring size. The adder has no carry in, and
  // the equal compare of the two registers runs beside it.
  assign issue_before   = ring_issue_i + ~ring_tail_i;
  assign issue_room     = (ring_issue_i == ring_tail_i) || ((issue_before & ~ring_mask_i) == '0);
  assign slot_free      = ring_enable_i && issue_room
                       && (((dump.seq - ring_tail_i) & ~ring_mask_i) == '0);
  assign accept         = dump.start && dump.request && slot_free && !busy_q;
  assign refused        = dump.start && dump.request && !accept;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cut_q       <= 1'b0;
      start_seq_q <= '0;
    end else if (dump.start) begin
      cut_q       <= refused;
      start_seq_q <= dump.seq;
    end else if (overflow) begin
      cut_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      seq_q      <= dump.seq;
      dwell_id_q <= dump.dwell_id;
    end
  end

  // SLOT ADDRESS
  // Bursts wait for the product.
  logic addr_ready;

  fg_dma_slot_addr #(
    .INDEX_W  (INDEX_W),
    .BURST_MAX(BURST_MAX)
  ) u_slot_addr (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .start_i      (accept),
    .index_i      (INDEX_W'(dump.seq & ring_mask_i)),
    .stride_page_i(PAGE_W'(dump_stride_i[31:PAGE_SHIFT])),
    .base_page_i  (dump_base_i[AXI_ADDR_W-1:PAGE_SHIFT]),
    .busy_i       (busy_q),
    .take_i       (burst.take),
    .ready_o      (addr_ready),
    .addr_o       (burst.addr)
  );

  // PACKING
  // Four codes a beat, the first in the low lanes. The last beat of a grid is
  // padded with zero codes.
  logic [AXI_DATA_W-1:0] pack_q;
  logic [    LANE_W-1:0] lane_q;
  logic [AXI_DATA_W-1:0] beat_data;
  logic                  code_in;
  logic                  beat_done;
  logic                  push;
  logic [   COUNT_W-1:0] wr_ptr_q;
  logic [   COUNT_W-1:0] rd_ptr_q;
  logic                  fifo_room;

  assign code_in   = dump.valid && streaming_q;
  assign beat_done = code_in && (lane_q == LANE_W'(LANES - 1) || dump.last);
  assign fifo_room = (wr_ptr_q - rd_ptr_q) != FULL;
  assign push      = beat_done && fifo_room;
  assign overflow  = beat_done && !fifo_room;

  always_comb begin
    beat_data = pack_q;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_q == LANE_W'(lane)) begin
        beat_data[lane*PCODE_W+:PCODE_W] = dump.code;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      lane_q <= '0;
    end else if (code_in) begin
      lane_q <= lane_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept || beat_done) begin
      pack_q <= '0;
    end else if (code_in) begin
      pack_q <= beat_data;
    end
  end

  // A beat that finds the FIFO full ends the dump. The beats already queued
  // are still written, so memory holds a prefix of the grid.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      streaming_q <= 1'b0;
    end else if (accept) begin
      streaming_q <= 1'b1;
    end else if (overflow || (code_in && dump.last)) begin
      streaming_q <= 1'b0;
    end
  end

  // BEAT FIFO
  fg_ram_1r1w #(
    .DEPTH(FIFO_DEPTH),
    .WIDTH(AXI_DATA_W)
  ) u_fifo (
    .clk_i    (clk_i),
    .wr_en_i  (push),
    .wr_addr_i(wr_ptr_q[PTR_W-1:0]),
    .wr_data_i(beat_data),
    .rd_en_i  (burst.read),
    .rd_addr_i(rd_ptr_q[PTR_W-1:0]),
    .rd_data_o(burst.data)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (burst.read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
    end
  end

  // Beats queued since the last start, all of which are written
  logic [DUMP_BEATS_W-1:0] written_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || dump.start) begin
      written_q <= '0;
    end else if (push) begin
      written_q <= written_q + 1'b1;
    end
  end

  // BURSTS
  // Queued beats not yet claimed by a burst. A full burst goes out as soon as
  // its beats are queued, and the rest once the stream has ended, so every
  // burst but the last starts on a 256-byte boundary and none crosses 4 KB.
  logic [COUNT_W-1:0] ready_q;
  logic [ OPEN_W-1:0] open_q;  // claimed bursts without a response
  logic [COUNT_W-1:0] take_beats;

  assign burst.valid = busy_q && addr_ready &&
                       (ready_q >= BURST || (!streaming_q && ready_q != '0));
  assign take_beats = (ready_q >= BURST) ? BURST : ready_q;
  assign burst.len = 8'(take_beats - 1'b1);
  assign burst.id = dwell_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready_q + COUNT_W'(push) - (burst.take ? take_beats : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else if (burst.take && !burst.response) begin
      open_q <= open_q + 1'b1;
    end else if (burst.response && !burst.take) begin
      open_q <= open_q - 1'b1;
    end
  end

  // The dump ends with the response to its last burst.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (accept) begin
      busy_q <= 1'b1;
    end else if (!streaming_q && ready_q == '0 && open_q == '0) begin
      busy_q <= 1'b0;
    end
  end

  // RECORD NOTE
  // Sent one clock after a refused start or the end of the stream, once the
  // cut flag and the beat count hold their final values. The end of an
  // accepted stream is inside the hold, so the record cannot be issued first.
  logic note_valid_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      note_valid_q <= 1'b0;
    end else begin
      note_valid_q <= refused || overflow || (code_in && dump.last);
    end
  end

  always_comb begin
    burst.note_flags = '0;
    burst.note_flags[FLAG_DUMP_CUT] = cut_q;
  end

  assign burst.note_valid = note_valid_q;
  assign burst.note_seq   = start_seq_q;
  assign burst.note_count = written_q;

  // OUTPUTS
  assign burst.hold     = busy_q;
  assign burst.hold_seq = seq_q;
  assign streaming_o    = streaming_q;
  assign overflow_o     = overflow;

  // The stride keeps its page bits only.
  logic unused;
  assign unused = ^{dump_stride_i[PAGE_SHIFT-1:0], dump_base_i[PAGE_SHIFT-1:0]};

endmodule
