// Covariance export of the record writer: acceptance check, export buffer and burst planning.
module fg_dma_export
  import fg_pkg::*;
#(
    parameter int unsigned N         = 16,
    parameter int unsigned BURST_MAX = 16,  // beats, 256 bytes
    parameter int unsigned OPEN_MAX  = 2    // export bursts claimed without a response
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
           fg_export_if.dst                  cov_export,
    // ring and export settings
    input  logic                             ring_enable_i,
    input  logic            [     SEQ_W-1:0] ring_mask_i,      // ring index bits
    input  logic            [     SEQ_W-1:0] ring_tail_i,
    input  logic            [     SEQ_W-1:0] ring_issue_i,
    input  logic            [AXI_ADDR_W-1:0] export_base_i,
    input  logic            [          31:0] export_stride_i,
    // bursts, beats, responses and the record note on the write engine
           fg_bulk_if.src                    burst,
    output logic                             skip_o            // an export asked for is not written
);

  localparam int unsigned BEATS = export_beats(N);
  localparam int unsigned ENTRY_BITS = 64;
  localparam int unsigned COUNT_W = $clog2(BEATS + 1);
  localparam int unsigned RAM_ADDR_W = $clog2(BEATS);
  localparam int unsigned RAM_DEPTH = 1 << RAM_ADDR_W;  // whole address space, no read past the end
  localparam int unsigned BURSTS = (BEATS + BURST_MAX - 1) / BURST_MAX;
  localparam int unsigned LAST_BEATS = BEATS - BURST_MAX * (BURSTS - 1);
  localparam int unsigned FIRST_BEATS = (BURSTS == 1) ? BEATS : BURST_MAX;
  localparam int unsigned BURST_W = $clog2(BURSTS + 1);
  localparam int unsigned OPEN_W = $clog2(OPEN_MAX + 1);
  localparam int unsigned PAGE_SHIFT = 12;  // export slots are 4 KB aligned
  localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT;
  localparam int unsigned INDEX_W = 16;  // ring index, RING_LOG2_SIZE <= 16

  if ($bits(export_header_t) != AXI_DATA_W) begin : g_header_width
    $error("fg_dma_export: the export header is not one beat");
  end

  // REGISTER COPIES
  // Loaded every clock, so in the clock of ahead they hold the values of the
  // clock before, which are those held two clocks before the take. The issue
  // room is taken from RING_ISSUE - RING_TAIL - 1 and an equal compare, both
  // formed ahead of their copies, so the room term starts from registers.
  logic             ring_enable_q;
  logic [SEQ_W-1:0] tail_q;
  logic [SEQ_W-1:0] issue_before_q;  // RING_ISSUE - RING_TAIL - 1
  logic             issue_same_q;  // RING_ISSUE == RING_TAIL

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_enable_q <= 1'b0;
    end else begin
      ring_enable_q <= ring_enable_i;
    end
  end

  always_ff @(posedge clk_i) begin
    tail_q         <= ring_tail_i;
    issue_before_q <= ring_issue_i + ~ring_tail_i;
    issue_same_q   <= ring_issue_i == ring_tail_i;
  end

  // ACCEPTANCE CHECK
  // Evaluated in the clock of ahead and registered. The buffer counts as busy
  // from the take of an accepted export until two clocks after its last
  // response, so a take is accepted only three or more clocks after it.
  logic             busy_q;  // accepted, last response not yet in
  logic             busy_late_q;  // busy_q one clock later
  logic             accept;
  logic             refused;  // asked for and not accepted
  logic             issue_room;
  logic             slot_room;
  logic             check;
  logic             check_q;
  logic             request_q;
  logic [SEQ_W-1:0] ahead_seq_q;

  // RING_ISSUE - RING_TAIL <= 2^RING_LOG2_SIZE
  assign issue_room = issue_same_q || ((issue_before_q & ~ring_mask_i) == '0);
  assign slot_room = ((cov_export.ahead_seq - tail_q) & ~ring_mask_i) == '0;
  assign check = ring_enable_q && slot_room && issue_room && !accept && !busy_q && !busy_late_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      check_q   <= 1'b0;
      request_q <= 1'b0;
    end else begin
      check_q   <= cov_export.ahead && cov_export.ahead_request && check;
      request_q <= cov_export.ahead && cov_export.ahead_request;
    end
  end

  always_ff @(posedge clk_i) begin
    if (cov_export.ahead) begin
      ahead_seq_q <= cov_export.ahead_seq;
    end
  end

  assign accept  = cov_export.take && check_q;
  assign refused = cov_export.take && request_q && !check_q;

  // SLOT ADDRESS
  logic addr_ready;

  fg_dma_slot_addr #(
      .INDEX_W  (INDEX_W),
      .BURST_MAX(BURST_MAX)
  ) u_slot_addr (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (accept),
      .index_i      (INDEX_W'(ahead_seq_q & ring_mask_i)),
      .stride_page_i(PAGE_W'(export_stride_i[31:PAGE_SHIFT])),
      .base_page_i  (export_base_i[AXI_ADDR_W-1:PAGE_SHIFT]),
      .busy_i       (busy_q),
      .take_i       (burst.take),
      .ready_o      (addr_ready),
      .addr_o       (burst.addr)
  );

  // BUFFER WRITE SCHEDULE
  // One write a clock at most. Beat 0 is written from the header, beat 1 from
  // the held times in the clock of entry 0, which writes nothing itself, and
  // every odd entry or the last one writes its beat. Writes pass a register
  // stage, so beats enter the RAM in address order.
  logic                  filling_q;
  logic                  first_q;  // entry 0 still to come
  logic                  odd_q;  // next entry goes to the upper half
  logic [ENTRY_BITS-1:0] low_q;
  logic [  TIME_W*2-1:0] times_q;
  logic [   COUNT_W-1:0] write_beat_q;
  logic [   COUNT_W-1:0] filled_q;  // beats in the RAM
  logic                  header_in;
  logic                  entry_in;
  logic                  write;
  logic [AXI_DATA_W-1:0] write_data;
  logic [ENTRY_BITS-1:0] entry_wide;
  logic                  ram_wr_en_q;
  logic [RAM_ADDR_W-1:0] ram_wr_addr_q;
  logic [AXI_DATA_W-1:0] ram_wr_data_q;

  assign header_in  = filling_q && cov_export.header_valid;
  assign entry_in   = filling_q && cov_export.entry_valid;
  assign write      = header_in || (entry_in && (first_q || odd_q || cov_export.entry_last));
  assign entry_wide = ENTRY_BITS'(signed'(cov_export.entry));

  export_header_t header;

  always_comb begin
    header           = '0;
    header.seq       = cov_export.seq;
    header.dwell_id  = cov_export.dwell_id;
    header.flags     = cov_export.flags & EXPORT_HEADER_FLAGS;
    header.exponent  = cov_export.exponent;
    header.snapshots = cov_export.snapshots;
  end

  always_comb begin
    write_data = '0;
    if (header_in) begin
      write_data = header;
    end else if (first_q) begin
      write_data = times_q;
    end else if (odd_q) begin
      write_data = {entry_wide, low_q};
    end else begin
      write_data[ENTRY_BITS-1:0] = entry_wide;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      filling_q    <= 1'b0;
      first_q      <= 1'b0;
      odd_q        <= 1'b0;
      write_beat_q <= '0;
      filled_q     <= '0;
      ram_wr_en_q  <= 1'b0;
    end else begin
      ram_wr_en_q <= write;
      filled_q    <= accept ? '0 : write_beat_q;
      if (accept) begin
        filling_q    <= 1'b1;
        first_q      <= 1'b1;
        odd_q        <= 1'b0;
        write_beat_q <= '0;
      end else begin
        if (write) begin
          write_beat_q <= write_beat_q + 1'b1;
        end
        if (entry_in) begin
          first_q <= 1'b0;
          odd_q   <= !odd_q;
          if (cov_export.entry_last) begin
            filling_q <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    ram_wr_addr_q <= RAM_ADDR_W'(write_beat_q);
    ram_wr_data_q <= write_data;
    if (entry_in) begin
      low_q <= entry_wide;
    end
    if (header_in) begin
      times_q <= {cov_export.end_time, cov_export.start_time};
    end
  end

  // EXPORT BUFFER
  logic [RAM_ADDR_W-1:0] read_beat_q;

  fg_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_buffer (
      .clk_i    (clk_i),
      .wr_en_i  (ram_wr_en_q),
      .wr_addr_i(ram_wr_addr_q),
      .wr_data_i(ram_wr_data_q),
      .rd_en_i  (burst.read),
      .rd_addr_i(read_beat_q),
      .rd_data_o(burst.data)
  );

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      read_beat_q <= '0;
    end else if (burst.read) begin
      read_beat_q <= read_beat_q + 1'b1;
    end
  end

  // BURSTS
  // A burst is offered once all its beats are in the RAM and the slot address
  // is known, with at most OPEN_MAX claimed bursts awaiting a response.
  logic [BURST_W-1:0] claimed_q;  // bursts claimed
  logic [COUNT_W-1:0] burst_end_q;  // beats up to the end of the next burst
  logic [        7:0] burst_len_q;
  logic [ OPEN_W-1:0] open_q;
  logic [BURST_W-1:0] pending_q;  // responses still to come
  logic               last_response;
  logic [   ID_W-1:0] dwell_id_q;

  assign burst.valid = busy_q && addr_ready && claimed_q != BURST_W'(BURSTS)
                    && filled_q >= burst_end_q && open_q != OPEN_W'(OPEN_MAX);
  assign burst.len = burst_len_q;
  assign burst.id = dwell_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || accept) begin
      claimed_q   <= '0;
      burst_end_q <= COUNT_W'(FIRST_BEATS);
      burst_len_q <= 8'(FIRST_BEATS - 1);
    end else if (burst.take) begin
      claimed_q <= claimed_q + 1'b1;
      if (claimed_q + 1'b1 == BURST_W'(BURSTS - 1)) begin
        burst_end_q <= COUNT_W'(BEATS);
        burst_len_q <= 8'(LAST_BEATS - 1);
      end else begin
        burst_end_q <= burst_end_q + COUNT_W'(BURST_MAX);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (header_in) begin
      dwell_id_q <= cov_export.dwell_id;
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

  // RESPONSES
  assign last_response = burst.response && pending_q == BURST_W'(1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      busy_q      <= 1'b0;
      busy_late_q <= 1'b0;
      pending_q   <= '0;
    end else begin
      busy_late_q <= busy_q;
      if (accept) begin
        busy_q    <= 1'b1;
        pending_q <= BURST_W'(BURSTS);
      end else if (burst.response) begin
        pending_q <= pending_q - 1'b1;
        if (last_response) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  // RECORD NOTES
  // The closing note goes out in the clock after the last response, while
  // the hold is still set, and carries the error flag of any failed burst. A
  // refused take gets a skip note one clock later, or two when it meets a
  // closing note.
  logic             error_q;
  logic             close_note_q;
  logic             close_error_q;
  logic             skip_pending_q;
  logic             skip_q;
  logic [SEQ_W-1:0] seq_q;
  logic [SEQ_W-1:0] skip_seq_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q        <= 1'b0;
      close_note_q   <= 1'b0;
      close_error_q  <= 1'b0;
      skip_pending_q <= 1'b0;
      skip_q         <= 1'b0;
    end else begin
      close_note_q  <= last_response;
      close_error_q <= error_q || (burst.response && burst.error);
      skip_q        <= refused;
      if (accept) begin
        error_q <= 1'b0;
      end else if (burst.response && burst.error) begin
        error_q <= 1'b1;
      end
      if (refused) begin
        skip_pending_q <= 1'b1;
      end else if (!close_note_q) begin
        skip_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      seq_q <= ahead_seq_q;
    end
    if (refused) begin
      skip_seq_q <= ahead_seq_q;
    end
  end

  always_comb begin
    burst.note_flags = '0;
    if (close_note_q) begin
      burst.note_flags[FLAG_EXPORT_ERROR] = close_error_q;
    end else begin
      burst.note_flags[FLAG_EXPORT_SKIP] = 1'b1;
    end
  end

  assign burst.note_valid = close_note_q || skip_pending_q;
  assign burst.note_seq   = close_note_q ? seq_q : skip_seq_q;
  assign burst.note_count = '0;

  // OUTPUTS
  assign burst.hold       = busy_q || close_note_q;
  assign burst.hold_seq   = seq_q;
  assign skip_o           = skip_q;

  // The header flags keep bits 2 to 7, and the slot settings their page bits.
  logic unused;
  assign unused = ^{export_stride_i[PAGE_SHIFT-1:0], export_base_i[PAGE_SHIFT-1:0],
                    cov_export.flags & ~EXPORT_HEADER_FLAGS};

endmodule
