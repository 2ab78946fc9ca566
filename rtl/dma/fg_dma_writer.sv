// AXI4 write engine of the record writer, shared by the ring and the bulk sources.
module fg_dma_writer
  import fg_pkg::*;
#(
    parameter int unsigned BEATS = 9,  // beats of a record
    parameter int unsigned BULK_SOURCES = 2,
    parameter int unsigned BURST_MAX = 16,  // beats of a bulk burst
    localparam int unsigned SOURCE_W = $clog2(BULK_SOURCES + 1)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
           fg_cfg_if.reader                     cfg,
           fg_record_if.writer                  ring,
           fg_bulk_if.writer                    bulk           [BULK_SOURCES],
           fg_axi_wr_if.master                  axi,
    output logic               [     SEQ_W-1:0] ring_mask_o,
    output logic               [     SEQ_W-1:0] ring_head_o,
    output logic               [     SEQ_W-1:0] ring_issue_o,
    // every write response, with its burst's address and ID
    output logic                                response_o,
    output logic               [           1:0] response_code_o,
    output logic               [AXI_ADDR_W-1:0] response_addr_o,
    output logic               [      ID_W-1:0] response_id_o
);

  localparam int unsigned BEAT_W = $clog2(BURST_MAX);  // beat within any burst
  localparam int unsigned SLOT_SHIFT = $clog2(RECORD_BYTES);
  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned OUTSTANDING_W = $clog2(OUTSTANDING_MAX + 1);
  localparam int unsigned BURST_TAG_W = $clog2(OUTSTANDING_MAX);
  localparam int unsigned BURST_COUNT_W = BURST_TAG_W + 1;
  localparam int unsigned INDEX_W = SEQ_W;
  localparam logic [SOURCE_W-1:0] SOURCE_RING = '0;  // bulk source k is k + 1
  localparam logic [7:0] AW_LEN = 8'(BEATS - 1);
  localparam logic [2:0] AW_SIZE_16B = 3'd4;
  localparam logic [1:0] AW_BURST_INCR = 2'b01;
  localparam logic [3:0] AW_CACHE = 4'b0011;  // bufferable, modifiable
  localparam logic [2:0] AW_PROT = 3'b000;

  logic aw_handshake;
  logic b_handshake;
  logic [SOURCE_W-1:0] b_source;  // source of the burst that has its response

  // BULK PORTS
  logic [BULK_SOURCES-1:0] bulk_valid;
  logic [BULK_SOURCES-1:0][AXI_ADDR_W-1:0] bulk_addr;
  logic [BULK_SOURCES-1:0][7:0] bulk_len;
  logic [BULK_SOURCES-1:0][ID_W-1:0] bulk_id;
  logic [BULK_SOURCES-1:0] bulk_take;
  logic [BULK_SOURCES-1:0] bulk_read;
  logic [BULK_SOURCES-1:0][AXI_DATA_W-1:0] bulk_data;
  logic [BULK_SOURCES-1:0] bulk_hold;
  logic [BULK_SOURCES-1:0][SEQ_W-1:0] bulk_hold_seq;

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_bulk
    assign bulk_valid[source] = bulk[source].valid;
    assign bulk_addr[source] = bulk[source].addr;
    assign bulk_len[source] = bulk[source].len;
    assign bulk_id[source] = bulk[source].id;
    assign bulk_data[source] = bulk[source].data;
    assign bulk_hold[source] = bulk[source].hold;
    assign bulk_hold_seq[source] = bulk[source].hold_seq;
    assign bulk[source].take = bulk_take[source];
    assign bulk[source].read = bulk_read[source];
    assign bulk[source].response = b_handshake && (b_source == SOURCE_W'(source + 1));
    assign bulk[source].error = axi.bresp[1];
  end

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

  assign ring_mask_o = ring_mask_q;

  // ADDRESS ISSUE
  // Bulk bursts go first, the lowest source first, because the dump queues
  // its beats in a FIFO that can overflow and a held record cannot. A record
  // that was ready when a bulk address was issued goes next, so a stream of
  // bulk bursts delays a record by one burst at most. A record waits until
  // the buffer has written it and while a bulk source holds its sequence
  // number.
  logic [SEQ_W-1:0] issue_ptr_q;
  logic [SEQ_W-1:0] tail_distance;
  logic ring_room;
  logic [OUTSTANDING_W-1:0] outstanding_q;
  logic record_held;
  logic record_ready;
  logic record_next_q;  // a record was ready at the last bulk address
  logic bulk_any;
  logic [BULK_SOURCES-1:0] bulk_grant;
  logic aw_start;
  logic awvalid_q;
  logic [SOURCE_W-1:0] aw_source_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [7:0] awlen_q;
  logic [ID_W-1:0] aw_id_q;
  logic [INDEX_W-1:0] ring_index;
  logic [AXI_ADDR_W-SLOT_SHIFT-1:0] ring_row;

  assign tail_distance = issue_ptr_q - cfg.ring_tail;
  assign ring_room = ((tail_distance & ~ring_mask_q) == '0);
  assign ring_index = issue_ptr_q & ring_mask_q;
  assign ring_row = cfg.ring_base[AXI_ADDR_W-1:SLOT_SHIFT] + ring_index;

  always_comb begin
    record_held = 1'b0;
    for (int source = 0; source < BULK_SOURCES; source++) begin
      if (bulk_hold[source] && bulk_hold_seq[source] == issue_ptr_q) begin
        record_held = 1'b1;
      end
    end
  end

  // The grant depends on registers only. A record turn that finds the record
  // no longer ready (ring disabled, tail moved back) lapses after one clock.
  always_comb begin
    bulk_grant = '0;
    for (int source = 0; source < BULK_SOURCES; source++) begin
      if (bulk_valid[source] && bulk_grant == '0 && !record_next_q) begin
        bulk_grant[source] = 1'b1;
      end
    end
  end

  assign bulk_any = |bulk_grant;
  assign record_ready = cfg.ring_enable && ring_room
                     && (issue_ptr_q != ring.written_seq)
                     && !record_held;
  assign aw_start = !awvalid_q && (record_ready || bulk_any)
                 && (outstanding_q < OUTSTANDING_W'(OUTSTANDING_MAX));
  assign bulk_take = aw_start ? bulk_grant : '0;
  assign aw_handshake = axi.awvalid && axi.awready;
  assign b_handshake = axi.bvalid && axi.bready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      record_next_q <= 1'b0;
    end else if (aw_start) begin
      record_next_q <= bulk_any && record_ready;
    end else if (!record_ready) begin
      record_next_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awvalid_q     <= 1'b0;
      aw_source_q   <= SOURCE_RING;
      awaddr_q      <= '0;
      awlen_q       <= '0;
      aw_id_q       <= '0;
      issue_ptr_q   <= '0;
      outstanding_q <= '0;
    end else begin
      if (aw_start) begin
        awvalid_q   <= 1'b1;
        aw_source_q <= SOURCE_RING;
        awaddr_q    <= {ring_row, SLOT_SHIFT'(0)};
        awlen_q     <= AW_LEN;
        for (int source = 0; source < BULK_SOURCES; source++) begin
          if (bulk_grant[source]) begin
            aw_source_q <= SOURCE_W'(source + 1);
            awaddr_q    <= bulk_addr[source];
            awlen_q     <= bulk_len[source];
            aw_id_q     <= bulk_id[source];
          end
        end
      end else if (aw_handshake) begin
        awvalid_q <= 1'b0;
      end
      if (aw_handshake && aw_source_q == SOURCE_RING) begin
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
  // beats and one for its response, which carries the address and a bulk
  // burst's dwell ID for error capture. Both hold at most the outstanding
  // bursts.
  logic [OUTSTANDING_MAX-1:0][SOURCE_W-1:0] data_source_q;
  logic [OUTSTANDING_MAX-1:0][BEAT_W-1:0] data_last_q;
  logic [BURST_TAG_W-1:0] data_wr_q;
  logic [BURST_TAG_W-1:0] data_rd_q;
  logic [BURST_COUNT_W-1:0] data_count_q;
  logic data_pop;

  logic [OUTSTANDING_MAX-1:0][SOURCE_W-1:0] resp_source_q;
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
      data_source_q[data_wr_q] <= aw_source_q;
      data_last_q[data_wr_q]   <= BEAT_W'(awlen_q);
      resp_source_q[resp_wr_q] <= aw_source_q;
      resp_addr_q[resp_wr_q]   <= awaddr_q;
      resp_id_q[resp_wr_q]     <= aw_id_q;
    end
  end

  assign b_source = resp_source_q[resp_rd_q];

  // WRITE DATA
  logic wvalid;

  fg_dma_wdata #(
      .BEATS       (BEATS),
      .BURST_MAX   (BURST_MAX),
      .BULK_SOURCES(BULK_SOURCES)
  ) u_wdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .burst_valid_i (data_count_q != '0),
      .burst_source_i(data_source_q[data_rd_q]),
      .burst_last_i  (data_last_q[data_rd_q]),
      .burst_pop_o   (data_pop),
      .record_read_o (ring.read),
      .record_beat_o (ring.read_beat),
      .record_slot_o (ring.read_slot),
      .record_data_i (ring.read_data),
      .bulk_read_o   (bulk_read),
      .bulk_data_i   (bulk_data),
      .wvalid_o      (wvalid),
      .wready_i      (axi.wready),
      .wdata_o       (axi.wdata),
      .wlast_o       (axi.wlast)
  );

  assign axi.wvalid = wvalid && rst_ni;
  assign axi.wstrb  = '1;

  // RESPONSE AND RETIRE
  // An error response still retires its record, so a faulty slave never
  // stalls the ring. An error on a bulk burst is reported the same way and
  // retires nothing.
  logic bready_q;
  logic [SEQ_W-1:0] head_ptr_q;
  logic retire;

  assign retire = b_handshake && (b_source == SOURCE_RING);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bready_q   <= 1'b0;
      head_ptr_q <= '0;
    end else begin
      bready_q <= 1'b1;
      if (retire) begin
        head_ptr_q <= head_ptr_q + 1'b1;
      end
    end
  end

  assign axi.bready = bready_q && rst_ni;
  assign ring.retire = retire;

  // OUTPUTS
  // A record's dwell ID comes from the buffer, which keeps it until the
  // record retires.
  assign ring_head_o = head_ptr_q;
  assign ring_issue_o = issue_ptr_q;
  assign response_o = b_handshake;
  assign response_code_o = axi.bresp;
  assign response_addr_o = resp_addr_q[resp_rd_q];
  assign response_id_o = (b_source == SOURCE_RING) ? ring.head_id : resp_id_q[resp_rd_q];

endmodule
