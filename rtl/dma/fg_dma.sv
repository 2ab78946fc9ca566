// Record buffer, in-order commit and the AXI4 ring writer.
module fg_dma
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,
         fg_slot_if.dst                         slot,
         fg_cmpl_if.dst                         result,
         fg_cmpl_if.dst                         late,
         fg_cmpl_if.dst                         overrun_a,
         fg_cmpl_if.dst                         overrun_b,
         fg_dump_if.dst                         dump,
         fg_cfg_if.reader                       cfg,
         fg_axi_wr_if.master                    axi,
         fg_stat_if.dma                         stat,
  output logic                                  res_strobe_o,
  output logic               [fg_pkg::ID_W-1:0] res_dwell_id_o,
  output logic                                  res_error_o
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned DUMP_FIFO_DEPTH = 64;  // beats, behind the RAM wrapper
  localparam int unsigned DUMP_BURST = 16;  // beats
  localparam int unsigned BEAT_W = $clog2(DUMP_BURST);  // beat within any burst
  localparam int unsigned BEAT_ADDR_W = $clog2(BEATS);  // beat within a record
  localparam int unsigned SOURCE_BEAT = 2;
  localparam int unsigned EIG_BEAT = SOURCE_BEAT + (M_MAX + 1) / 2;
  localparam int unsigned SOURCE_BITS = 64;
  localparam int unsigned EIG_BITS = 32;
  localparam int unsigned SLOT_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned BURST_TAG_W = $clog2(OUTSTANDING_MAX);
  localparam int unsigned BURST_COUNT_W = BURST_TAG_W + 1;
  localparam int unsigned WAIT_PORTS = 3;  // late, overrun_a, overrun_b
  localparam int unsigned PORT_W = $clog2(WAIT_PORTS);
  localparam int unsigned INDEX_W = SEQ_W;
  localparam logic [7:0] AW_LEN = 8'(BEATS - 1);
  localparam logic [2:0] AW_SIZE_16B = 3'd4;
  localparam logic [1:0] AW_BURST_INCR = 2'b01;
  localparam logic [3:0] AW_CACHE = 4'b0011;  // bufferable, modifiable
  localparam logic [2:0] AW_PROT = 3'b000;

  typedef logic [BEATS-1:0][AXI_DATA_W-1:0] beats_t;
  typedef logic [SLOT_W-1:0] slot_t;

  // Record layout in ring beats, little-endian, unused bits zero. The end
  // cycle only feeds the latency register and is not written out, and the
  // dump beats come from the dump writer.
  // verilator lint_off UNUSEDSIGNAL
  function automatic beats_t format_record(input record_t record,
                                          input logic [DUMP_BEATS_W-1:0] dump_beats);
    beats_t beats;
    beats = '0;
    beats[0][31:0] = record.seq;
    beats[0][47:32] = record.dwell_id;
    beats[0][63:48] = record.flags;
    beats[0][67:64] = record.sources;
    beats[0][71:68] = record.dim;
    beats[0][77:72] = record.exponent;
    beats[0][96:80] = record.snapshots;
    beats[0][127:112] = dump_beats;
    beats[1][63:0] = record.start_time;
    beats[1][127:64] = record.end_time;
    for (int j = 0; j < M_MAX; j++) begin
      beats[SOURCE_BEAT+j/2][SOURCE_BITS*(j%2)+:SOURCE_BITS] = {
        record.depth[j], record.el[j], record.az[j]
      };
    end
    for (int k = 0; k < N; k++) begin
      beats[EIG_BEAT+k/4][EIG_BITS*(k%4)+:EIG_BITS] = record.eig[k];
    end
    return beats;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // SEQUENCE POINTERS
  // alloc >= commit >= issue >= head, at most SLOTS apart
  logic [SEQ_W-1:0] alloc_ptr_q;
  logic [SEQ_W-1:0] commit_ptr_q;
  logic [SEQ_W-1:0] issue_ptr_q;
  logic [SEQ_W-1:0] head_ptr_q;
  logic [SLOT_W:0] free_count_q;

  logic commit_now;
  logic aw_handshake;
  logic b_handshake;
  logic b_dump;  // the response belongs to a dump burst

  // SLOT RESERVATION
  logic retire;
  assign retire = b_handshake && !b_dump;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_ptr_q  <= '0;
      free_count_q <= (SLOT_W + 1)'(SLOTS);
    end else begin
      if (slot.alloc) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      if (slot.alloc && !retire) begin
        free_count_q <= free_count_q - 1'b1;
      end else if (retire && !slot.alloc) begin
        free_count_q <= free_count_q + 1'b1;
      end
    end
  end

  assign slot.next_seq = alloc_ptr_q;
  assign slot.free = (free_count_q != '0);
  assign slot.free_count = free_count_q;

  // COMPLETION INTAKE
  // A result is always taken. It is formatted into a staging register and
  // written one beat a clock over the next BEATS clocks. A held port is
  // written one beat a clock straight from its own record, which its source
  // holds until ready, and is taken in the clock of its last beat. The staged
  // result owns the memory port, so a held port waits while a result arrives
  // or is being written.
  logic [WAIT_PORTS-1:0] wait_valid;
  logic [WAIT_PORTS-1:0] wait_grant;  // port chosen when none is locked
  logic [PORT_W-1:0] rr_next_q;
  logic held_lock_q;  // a held record is partly written
  logic [WAIT_PORTS-1:0] held_port_q;  // one-hot, the locked port
  logic [WAIT_PORTS-1:0] held_select;
  logic [BEAT_ADDR_W-1:0] held_beat_q;
  logic held_write;
  logic held_last;
  logic held_take;
  record_t held_record;
  slot_t held_slot;
  beats_t held_beats;

  logic stage_busy_q;
  logic [BEAT_ADDR_W-1:0] stage_beat_q;
  slot_t stage_slot_q;
  beats_t stage_q;

  assign wait_valid = {overrun_b.valid, overrun_a.valid, late.valid};

  always_comb begin
    logic found;
    wait_grant = '0;
    found = 1'b0;
    for (int offset = 0; offset < WAIT_PORTS; offset++) begin
      for (int port = 0; port < WAIT_PORTS; port++) begin
        if (!found && wait_valid[port]
            && (int'(rr_next_q) + offset == port || int'(rr_next_q) + offset == port + WAIT_PORTS)) begin
          wait_grant[port] = 1'b1;
          found = 1'b1;
        end
      end
    end
  end

  assign held_select = held_lock_q ? (held_port_q & wait_valid) : wait_grant;
  assign held_write  = |held_select && !result.valid && !stage_busy_q;
  assign held_last   = (held_beat_q == BEAT_ADDR_W'(BEATS - 1));
  assign held_take   = held_write && held_last;

  always_comb begin
    held_record = late.record;
    if (held_select[1]) begin
      held_record = overrun_a.record;
    end
    if (held_select[2]) begin
      held_record = overrun_b.record;
    end
  end

  // Late, overrun and profile records never carry dump beats.
  assign held_slot  = held_record.seq[SLOT_W-1:0];
  assign held_beats = format_record(held_record, '0);

  assign result.ready = 1'b1;
  assign late.ready = held_take && held_select[0];
  assign overrun_a.ready = held_take && held_select[1];
  assign overrun_b.ready = held_take && held_select[2];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rr_next_q   <= '0;
      held_lock_q <= 1'b0;
      held_port_q <= '0;
      held_beat_q <= '0;
    end else if (held_write) begin
      held_lock_q <= !held_last;
      held_port_q <= held_select;
      held_beat_q <= held_last ? '0 : held_beat_q + 1'b1;
      if (held_last) begin
        for (int port = 0; port < WAIT_PORTS; port++) begin
          if (held_select[port]) begin
            rr_next_q <= (port == WAIT_PORTS - 1) ? '0 : PORT_W'(port + 1);
          end
        end
      end
    end
  end

  // Result staging
  logic dump_cut;
  logic [SEQ_W-1:0] dump_cut_seq;
  logic [DUMP_BEATS_W-1:0] dump_written;
  record_t result_record;
  logic [DUMP_BEATS_W-1:0] result_dump_beats;

  always_comb begin
    result_record = result.record;
    result_dump_beats = '0;
    if (result.record.seq == dump_cut_seq) begin
      result_record.flags[FLAG_DUMP_CUT] = result.record.flags[FLAG_DUMP_CUT] || dump_cut;
      result_dump_beats = dump_written;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stage_busy_q <= 1'b0;
      stage_beat_q <= '0;
    end else if (result.valid) begin
      stage_busy_q <= 1'b1;
      stage_beat_q <= '0;
    end else if (stage_busy_q) begin
      stage_busy_q <= (stage_beat_q != BEAT_ADDR_W'(BEATS - 1));
      stage_beat_q <= stage_beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (result.valid) begin
      stage_q      <= format_record(result_record, result_dump_beats);
      stage_slot_q <= result.record.seq[SLOT_W-1:0];
    end else if (stage_busy_q) begin
      stage_q <= beats_t'(stage_q >> AXI_DATA_W);
    end
  end

  // Accepted completion, at most one a clock
  logic cmpl_take;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [SEQ_W-1:0] cmpl_seq;  // upper bits are a checker tap
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t cmpl_slot;
  logic cmpl_error;
  logic cmpl_overrun;
  logic [ID_W-1:0] cmpl_id;

  assign cmpl_take    = result.valid || held_take;
  assign cmpl_seq     = result.valid ? result.record.seq : held_record.seq;
  assign cmpl_slot    = cmpl_seq[SLOT_W-1:0];
  assign cmpl_error   = !result.valid;
  assign cmpl_overrun = held_take && !held_select[0];
  assign cmpl_id      = result.valid ? result.record.dwell_id : held_record.dwell_id;

  // RECORD BUFFER
  // One memory of BEATS x SLOTS words, the beat number above the slot.
  localparam int unsigned BUFFER_DEPTH = BEATS * SLOTS;
  localparam int unsigned BUFFER_ADDR_W = $clog2(BUFFER_DEPTH);

  logic ram_wr_en;
  logic [BUFFER_ADDR_W-1:0] ram_wr_addr;
  logic [AXI_DATA_W-1:0] ram_wr_data;
  logic ram_rd_en;
  logic [BUFFER_ADDR_W-1:0] ram_rd_addr;
  logic [AXI_DATA_W-1:0] ram_rd_data;

  always_comb begin
    ram_wr_en   = stage_busy_q || held_write;
    ram_wr_addr = BUFFER_ADDR_W'({held_beat_q, held_slot});
    ram_wr_data = '0;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (held_beat_q == BEAT_ADDR_W'(beat)) begin
        ram_wr_data = held_beats[beat];
      end
    end
    if (stage_busy_q) begin
      ram_wr_addr = BUFFER_ADDR_W'({stage_beat_q, stage_slot_q});
      ram_wr_data = stage_q[0];
    end
  end

  fg_ram_1r1w #(
    .DEPTH(BUFFER_DEPTH),
    .WIDTH(AXI_DATA_W)
  ) u_ram (
    .clk_i    (clk_i),
    .wr_en_i  (ram_wr_en),
    .wr_addr_i(ram_wr_addr),
    .wr_data_i(ram_wr_data),
    .rd_en_i  (ram_rd_en),
    .rd_addr_i(ram_rd_addr),
    .rd_data_o(ram_rd_data)
  );

  // Per-slot state kept in registers
  logic [SLOTS-1:0] complete_q;
  logic [SLOTS-1:0] error_q;
  logic [SLOTS-1:0][ID_W-1:0] dwell_id_q;

  always_ff @(posedge clk_i) begin
    if (cmpl_take) begin
      dwell_id_q[cmpl_slot] <= cmpl_id;
      error_q[cmpl_slot] <= cmpl_error;
    end
  end

  // IN-ORDER COMMIT
  // The slot at the commit pointer commits when it completes in this clock
  // or has its complete bit. Completions may come in any order, so several
  // slots can wait with their bits set and then commit one a clock.
  slot_t commit_slot;
  logic commit_bypass;
  logic commit_error;
  logic [ID_W-1:0] commit_id;

  // The bypass is decided per port, beside the arbiter, so that the wide
  // record select stays off the commit path.
  logic result_match;
  logic [WAIT_PORTS-1:0] wait_match;

  assign commit_slot = commit_ptr_q[SLOT_W-1:0];
  assign result_match = (result.record.seq[SLOT_W-1:0] == commit_slot);
  assign wait_match = {
    overrun_b.record.seq[SLOT_W-1:0] == commit_slot,
    overrun_a.record.seq[SLOT_W-1:0] == commit_slot,
    late.record.seq[SLOT_W-1:0] == commit_slot
  };
  assign commit_bypass = (result.valid && result_match)
                      || (held_take && |(held_select & wait_match));

  assign commit_now = (commit_ptr_q != alloc_ptr_q) && (commit_bypass || complete_q[commit_slot]);
  assign commit_error = commit_bypass ? cmpl_error : error_q[commit_slot];
  assign commit_id = commit_bypass ? cmpl_id : dwell_id_q[commit_slot];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      complete_q   <= '0;
      commit_ptr_q <= '0;
    end else begin
      if (cmpl_take && !(commit_now && commit_bypass)) begin
        complete_q[cmpl_slot] <= 1'b1;
      end
      if (commit_now) begin
        complete_q[commit_slot] <= 1'b0;
        commit_ptr_q <= commit_ptr_q + 1'b1;
      end
    end
  end

  // Commit strobe, one clock after the commit
  logic commit_q;
  logic commit_error_q;
  logic [ID_W-1:0] commit_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_q       <= 1'b0;
      commit_error_q <= 1'b0;
      commit_id_q    <= '0;
    end else begin
      commit_q <= commit_now;
      if (commit_now) begin
        commit_error_q <= commit_error;
        commit_id_q    <= commit_id;
      end
    end
  end

  // Outputs that could start a transfer are held low in the clock that reset
  // is first seen, before the registers clear.
  assign res_strobe_o = commit_q && rst_ni;
  assign res_dwell_id_o = commit_id_q;
  assign res_error_o = commit_error_q;
  assign stat.commit = commit_q;
  assign stat.commit_id = commit_id_q;
  assign stat.commit_error = commit_error_q;

  // Latency of a result, measured in the clock of its strobe. The end cycle
  // of the latest result waits here for its commit.
  logic latency_wait_q;
  slot_t latency_slot_q;
  logic latency_commit;
  logic latency_arm_q;
  logic [31:0] end_cycle_q;
  logic latency_valid_q;
  logic [31:0] latency_q;

  assign latency_commit = commit_now && (result.valid ? result_match
                                         : (latency_wait_q && latency_slot_q == commit_slot));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_wait_q  <= 1'b0;
      latency_slot_q  <= '0;
      latency_arm_q   <= 1'b0;
      end_cycle_q     <= '0;
      latency_valid_q <= 1'b0;
      latency_q       <= '0;
    end else begin
      if (result.valid) begin
        end_cycle_q    <= result.record.end_cycle;
        latency_slot_q <= result.record.seq[SLOT_W-1:0];
        latency_wait_q <= !latency_commit;
      end else if (latency_commit) begin
        latency_wait_q <= 1'b0;
      end
      latency_arm_q   <= latency_commit;
      latency_valid_q <= latency_arm_q;
      if (latency_arm_q) begin
        latency_q <= cfg.cycle - end_cycle_q;
      end
    end
  end

  assign stat.latency = latency_q;
  assign stat.latency_valid = latency_valid_q;

  // Overrun event
  logic overrun_event_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      overrun_event_q <= 1'b0;
    end else begin
      overrun_event_q <= cmpl_overrun;
    end
  end

  assign stat.overrun_event = overrun_event_q;

  // RING MASK
  // Registered, so the size decode stays off the address paths. A write of
  // RING_LOG2_SIZE takes effect one clock later.
  logic [INDEX_W-1:0] ring_mask_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_mask_q <= '0;
    end else begin
      for (int bit_index = 0; bit_index < INDEX_W; bit_index++) begin
        ring_mask_q[bit_index] <= (5'(bit_index) < cfg.ring_log2_size);
      end
    end
  end

  // SPECTRUM DUMP
  logic                  dump_burst_valid;
  logic [AXI_ADDR_W-1:0] dump_burst_addr;
  logic [           7:0] dump_burst_len;
  logic [      ID_W-1:0] dump_burst_id;
  logic                  dump_take;
  logic                  dump_read;
  logic [AXI_DATA_W-1:0] dump_data;
  logic                  dump_hold;
  logic [     SEQ_W-1:0] dump_hold_seq;
  // Checker taps
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  dump_streaming;
  logic                  dump_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  fg_dma_dump #(
    .FIFO_DEPTH(DUMP_FIFO_DEPTH),
    .BURST_MAX (DUMP_BURST)
  ) u_dump (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dump         (dump),
    .ring_enable_i(cfg.ring_enable),
    .ring_mask_i  (ring_mask_q),
    .ring_tail_i  (cfg.ring_tail),
    .dump_base_i  (cfg.dump_base),
    .dump_stride_i(cfg.dump_stride),
    .burst_valid_o(dump_burst_valid),
    .burst_addr_o (dump_burst_addr),
    .burst_len_o  (dump_burst_len),
    .burst_id_o   (dump_burst_id),
    .burst_take_i (dump_take),
    .read_i       (dump_read),
    .read_data_o  (dump_data),
    .response_i   (b_handshake && b_dump),
    .hold_o       (dump_hold),
    .hold_seq_o   (dump_hold_seq),
    .cut_o        (dump_cut),
    .cut_seq_o    (dump_cut_seq),
    .written_o    (dump_written),
    .streaming_o  (dump_streaming),
    .overflow_o   (dump_overflow)
  );

  // ADDRESS ISSUE
  // Dump bursts go first, because their FIFO can overflow and a held record
  // cannot. A record waits while its own dump is being written, and a result
  // while its staged beats are being written.
  logic [SEQ_W-1:0] tail_distance;
  logic ring_room;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic record_ready;
  logic aw_start;
  logic awvalid_q;
  logic aw_dump_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic [ID_W-1:0] aw_id_q;
  logic [INDEX_W-1:0] ring_index;
  logic [AXI_ADDR_W-SLOT_SHIFT-1:0] ring_row;

  assign tail_distance = issue_ptr_q - cfg.ring_tail;
  assign ring_room = ((tail_distance & ~ring_mask_q) == '0);
  assign ring_index = issue_ptr_q & ring_mask_q;
  assign ring_row = cfg.ring_base[AXI_ADDR_W-1:SLOT_SHIFT] + ring_index;

  assign record_ready = cfg.ring_enable && ring_room
                     && (issue_ptr_q != commit_ptr_q)
                     && !(stage_busy_q && stage_slot_q == issue_ptr_q[SLOT_W-1:0])
                     && !(dump_hold && dump_hold_seq == issue_ptr_q);
  assign aw_start = !awvalid_q && (record_ready || dump_burst_valid)
                 && (outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign dump_take = aw_start && dump_burst_valid;
  assign aw_handshake = axi.awvalid && axi.awready;
  assign b_handshake = axi.bvalid && axi.bready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awvalid_q     <= 1'b0;
      aw_dump_q     <= 1'b0;
      awaddr_q      <= '0;
      awlen_q       <= '0;
      aw_id_q       <= '0;
      issue_ptr_q   <= '0;
      outstanding_q <= '0;
    end else begin
      if (aw_start) begin
        awvalid_q <= 1'b1;
        aw_dump_q <= dump_burst_valid;
        if (dump_burst_valid) begin
          awaddr_q <= dump_burst_addr;
          awlen_q  <= dump_burst_len;
          aw_id_q  <= dump_burst_id;
        end else begin
          awaddr_q <= {ring_row, SLOT_SHIFT'(0)};
          awlen_q  <= AW_LEN;
          aw_id_q  <= dwell_id_q[issue_ptr_q[SLOT_W-1:0]];
        end
      end else if (aw_handshake) begin
        awvalid_q <= 1'b0;
      end
      if (aw_handshake && !aw_dump_q) begin
        issue_ptr_q <= issue_ptr_q + 1'b1;
      end
      if (aw_handshake && !b_handshake) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (b_handshake && !aw_handshake) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  assign axi.awvalid = awvalid_q && rst_ni;
  assign axi.awaddr  = awaddr_q;
  assign axi.awlen   = awlen_q;
  assign axi.awsize  = AW_SIZE_16B;
  assign axi.awburst = AW_BURST_INCR;
  assign axi.awcache = AW_CACHE;
  assign axi.awprot  = AW_PROT;

  // BURST QUEUES
  // Every issued burst enters two queues in address order: one for its data
  // beats and one for its response, which carries the address and dwell ID
  // for error capture. Both hold at most the outstanding bursts.
  logic [OUTSTANDING_MAX-1:0] data_dump_q;
  logic [OUTSTANDING_MAX-1:0][BEAT_W-1:0] data_last_q;
  logic [BURST_TAG_W-1:0] data_wr_q;
  logic [BURST_TAG_W-1:0] data_rd_q;
  logic [BURST_COUNT_W-1:0] data_count_q;
  logic data_pop;

  logic [OUTSTANDING_MAX-1:0] resp_dump_q;
  logic [OUTSTANDING_MAX-1:0][AXI_ADDR_W-1:0] resp_addr_q;
  logic [OUTSTANDING_MAX-1:0][ID_W-1:0] resp_id_q;
  logic [BURST_TAG_W-1:0] resp_wr_q;
  logic [BURST_TAG_W-1:0] resp_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      data_wr_q    <= '0;
      data_rd_q    <= '0;
      data_count_q <= '0;
      resp_wr_q    <= '0;
      resp_rd_q    <= '0;
    end else begin
      if (aw_handshake) begin
        data_wr_q <= data_wr_q + 1'b1;
        resp_wr_q <= resp_wr_q + 1'b1;
      end
      if (data_pop) begin
        data_rd_q <= data_rd_q + 1'b1;
      end
      if (aw_handshake && !data_pop) begin
        data_count_q <= data_count_q + 1'b1;
      end else if (data_pop && !aw_handshake) begin
        data_count_q <= data_count_q - 1'b1;
      end
      if (b_handshake) begin
        resp_rd_q <= resp_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_handshake) begin
      data_dump_q[data_wr_q] <= aw_dump_q;
      data_last_q[data_wr_q] <= BEAT_W'(awlen_q);
      resp_dump_q[resp_wr_q] <= aw_dump_q;
      resp_addr_q[resp_wr_q] <= awaddr_q;
      resp_id_q[resp_wr_q]   <= aw_id_q;
    end
  end

  assign b_dump = resp_dump_q[resp_rd_q];

  // WRITE DATA
  logic wvalid;
  logic [BEAT_ADDR_W-1:0] read_beat;
  slot_t read_slot;

  fg_dma_wdata #(
    .BEATS    (BEATS),
    .BURST_MAX(DUMP_BURST)
  ) u_wdata (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .burst_valid_i(data_count_q != '0),
    .burst_dump_i (data_dump_q[data_rd_q]),
    .burst_last_i (data_last_q[data_rd_q]),
    .burst_pop_o  (data_pop),
    .record_read_o(ram_rd_en),
    .record_beat_o(read_beat),
    .record_slot_o(read_slot),
    .record_data_i(ram_rd_data),
    .dump_read_o  (dump_read),
    .dump_data_i  (dump_data),
    .wvalid_o     (wvalid),
    .wready_i     (axi.wready),
    .wdata_o      (axi.wdata),
    .wlast_o      (axi.wlast)
  );

  assign ram_rd_addr = BUFFER_ADDR_W'({read_beat, read_slot});
  assign axi.wvalid = wvalid && rst_ni;
  assign axi.wstrb = '1;

  // RESPONSE AND RETIRE
  // An error response still retires its record, so a faulty slave never
  // stalls the ring. An error on a dump burst is reported the same way and
  // retires nothing.
  logic bready_q;
  logic bus_error_q;
  logic [1:0] bus_resp_q;
  logic [AXI_ADDR_W-1:0] bus_addr_q;
  logic [ID_W-1:0] bus_id_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bready_q    <= 1'b0;
      head_ptr_q  <= '0;
      bus_error_q <= 1'b0;
      bus_resp_q  <= '0;
      bus_addr_q  <= '0;
      bus_id_q    <= '0;
    end else begin
      bready_q    <= 1'b1;
      bus_error_q <= b_handshake && axi.bresp[1];
      if (retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
      if (b_handshake && axi.bresp[1]) begin
        bus_resp_q <= axi.bresp;
        bus_addr_q <= resp_addr_q[resp_rd_q];
        bus_id_q   <= resp_id_q[resp_rd_q];
      end
    end
  end

  assign axi.bready = bready_q && rst_ni;

  // STATUS
  assign stat.ring_head = head_ptr_q;
  assign stat.ring_issue = issue_ptr_q;
  assign stat.slots_free = free_count_q;
  assign stat.bus_error = bus_error_q;
  assign stat.bus_resp = bus_resp_q;
  assign stat.bus_addr = bus_addr_q;
  assign stat.bus_id = bus_id_q;

endmodule
