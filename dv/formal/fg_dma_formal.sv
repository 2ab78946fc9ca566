// Proof harness for the record buffer and the ring writer.
module fg_dma_formal
  import fg_pkg::*;
#(
  parameter int unsigned N     = 10,
  parameter int unsigned M_MAX = 3
) (
  input logic                clk_i,
  input logic                rst_ni,
  input logic                alloc_i,
  input logic                result_valid_i,
  input record_t             result_record_i,
  input logic    [      2:0] wait_valid_i,     // late, overrun_a, overrun_b
  input record_t [      2:0] wait_record_i,
  input logic                ring_enable_i,
  input logic    [SEQ_W-1:0] tail_step_i,
  input logic    [     31:0] cycle_i,
  input logic                awready_i,
  input logic                wready_i,
  input logic                bvalid_i,
  input logic    [      1:0] bresp_i
);

  // UNIT UNDER PROOF
  fg_slot_if slot ();
  fg_cmpl_if result ();
  fg_cmpl_if late ();
  fg_cmpl_if overrun_a ();
  fg_cmpl_if overrun_b ();
  fg_dump_if dump ();
  fg_export_if cov_export ();
  fg_cfg_if cfg ();
  fg_axi_wr_if axi ();
  fg_stat_if stat ();

  logic            res_strobe;
  logic [ID_W-1:0] res_dwell_id;
  logic            res_error;

  fg_dma #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_dma (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot          (slot),
    .result        (result),
    .late          (late),
    .overrun_a     (overrun_a),
    .overrun_b     (overrun_b),
    .dump          (dump),
    .cov_export    (cov_export),
    .cfg           (cfg),
    .axi           (axi),
    .stat          (stat),
    .res_strobe_o  (res_strobe),
    .res_dwell_id_o(res_dwell_id),
    .res_error_o   (res_error)
  );

  // RESET AT THE FIRST CLOCK
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  logic checking;

  assign checking = !first_q && rst_ni;

  // RING SETTINGS
  // Base and size are fixed for the run. Software frees only records that
  // have retired, so the tail moves forward and never passes the head.
  localparam int unsigned LOG2_MAX = 16;

  logic [AXI_ADDR_W-1:0] ring_base_q;
  logic [           4:0] ring_log2_q;
  logic [     SEQ_W-1:0] tail_q;
  logic [     SEQ_W-1:0] ring_size;

  always_ff @(posedge clk_i) begin
    ring_base_q <= ring_base_q;
    ring_log2_q <= ring_log2_q;
  end

  always_comb begin
    assume (ring_log2_q <= 5'(LOG2_MAX));
    assume (ring_base_q[7:0] == '0);
  end

  assign ring_size = SEQ_W'(1) << ring_log2_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else begin
      tail_q <= tail_q + tail_step_i;
    end
  end

  always_comb begin
    assume (tail_step_i <= stat.ring_head - tail_q);
  end

  assign cfg.next_set       = '0;
  assign cfg.active_set     = '0;
  assign cfg.next_profile_ok = '0;
  assign cfg.cycle          = cycle_i;
  assign cfg.ring_enable    = ring_enable_i;
  assign cfg.ring_base      = ring_base_q;
  assign cfg.ring_log2_size = ring_log2_q;
  assign cfg.ring_tail      = tail_q;
  assign cfg.dump_base      = '0;
  assign cfg.dump_stride    = '0;
  assign cfg.export_base    = '0;
  assign cfg.export_stride  = '0;

  // The dump path is cut free in the job file, so its bursts may come at
  // any time. The dump port itself stays idle.
  assign dump.start         = 1'b0;
  assign dump.request       = 1'b0;
  assign dump.seq           = '0;
  assign dump.dwell_id      = '0;
  assign dump.valid         = 1'b0;
  assign dump.code          = '0;
  assign dump.last          = 1'b0;

  // Export bursts, holds and notes are cut free like the dump's. The export
  // port stays idle.
  assign cov_export.ahead         = 1'b0;
  assign cov_export.ahead_seq     = '0;
  assign cov_export.ahead_request = 1'b0;
  assign cov_export.take          = 1'b0;
  assign cov_export.header_valid  = 1'b0;
  assign cov_export.seq           = '0;
  assign cov_export.dwell_id      = '0;
  assign cov_export.flags         = '0;
  assign cov_export.exponent      = '0;
  assign cov_export.snapshots     = '0;
  assign cov_export.start_time    = '0;
  assign cov_export.end_time      = '0;
  assign cov_export.entry_valid   = 1'b0;
  assign cov_export.entry         = '0;
  assign cov_export.entry_last    = 1'b0;

  // SLOT RESERVATION
  logic [SEQ_W-1:0] reserved;  // reserved and not retired

  assign reserved   = slot.next_seq - stat.ring_head;
  assign slot.alloc = alloc_i;

  always_comb begin
    if (alloc_i) begin
      assume (slot.free);
    end
  end

  // COMPLETIONS
  // Each reserved number completes once, on one port, with its dwell ID
  // equal to the low bits of its sequence number so that the strobe shows
  // which record commits. Completions come in any order, results included,
  // and results are at least a record's beat count apart. A waiting
  // completion holds its record until it is taken.
  localparam int unsigned PORTS = 4;  // result, late, overrun_a, overrun_b
  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned BEAT_ADDR_W = $clog2(BEATS);

  logic    [PORTS-1:0]            port_valid;
  logic    [PORTS-1:0]            port_ready;
  record_t [PORTS-1:0]            port_record;
  logic    [SLOTS-1:0]            done_q;  // completed, by slot
  logic    [SLOTS-1:0]            error_q;  // completed as late or overrun
  logic    [      2:0]            wait_hold_q;
  logic    [      2:0][SEQ_W-1:0] wait_seq_q;

  assign result.valid     = result_valid_i;
  assign result.kind      = CMPL_RESULT;
  assign result.record    = result_record_i;

  assign late.valid       = wait_valid_i[0];
  assign late.kind        = CMPL_LATE;
  assign late.record      = wait_record_i[0];
  assign overrun_a.valid  = wait_valid_i[1];
  assign overrun_a.kind   = CMPL_OVERRUN;
  assign overrun_a.record = wait_record_i[1];
  assign overrun_b.valid  = wait_valid_i[2];
  assign overrun_b.kind   = CMPL_OVERRUN;
  assign overrun_b.record = wait_record_i[2];

  assign port_valid       = {wait_valid_i, result_valid_i};
  assign port_ready       = {overrun_b.ready, overrun_a.ready, late.ready, result.ready};
  assign port_record      = {wait_record_i, result_record_i};

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      if (port_valid[p]) begin
        assume (port_record[p].dwell_id == ID_W'(port_record[p].seq));
        assume (port_record[p].seq - stat.ring_head < reserved);
        assume (!done_q[port_record[p].seq[SLOT_W-1:0]]);
        for (int o = p + 1; o < PORTS; o++) begin
          if (port_valid[o]) begin
            assume (port_record[o].seq != port_record[p].seq);
          end
        end
      end
    end
    if (result_valid_i) begin
      assume (!u_dma.u_records.stage_busy_q
              || u_dma.u_records.stage_beat_q == BEAT_ADDR_W'(BEATS - 1));
    end
    for (int w = 0; w < 3; w++) begin
      if (wait_hold_q[w]) begin
        assume (wait_valid_i[w] && wait_record_i[w].seq == wait_seq_q[w]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_hold_q <= '0;
    end else begin
      for (int w = 0; w < 3; w++) begin
        wait_hold_q[w] <= wait_valid_i[w] && !port_ready[w+1];
        wait_seq_q[w]  <= wait_record_i[w].seq;
      end
    end
  end

  // Completed slots, cleared when their record retires
  logic retire;

  assign retire = axi.bvalid && axi.bready && u_dma.u_writer.b_source == '0;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q  <= '0;
      error_q <= '0;
    end else begin
      for (int p = 0; p < PORTS; p++) begin
        if (port_valid[p] && port_ready[p]) begin
          done_q[port_record[p].seq[SLOT_W-1:0]]  <= 1'b1;
          error_q[port_record[p].seq[SLOT_W-1:0]] <= p != 0;
        end
      end
      if (retire) begin
        done_q[stat.ring_head[SLOT_W-1:0]] <= 1'b0;
      end
    end
  end

  // WRITE SLAVE
  // Responses come in order, one per burst whose last beat has been taken.
  logic [SEQ_W-1:0] aw_count_q;
  logic [SEQ_W-1:0] wlast_count_q;
  logic [SEQ_W-1:0] b_count_q;

  assign axi.awready = awready_i;
  assign axi.wready  = wready_i;
  assign axi.bvalid  = bvalid_i;
  assign axi.bresp   = bresp_i;

  always_comb begin
    if (bvalid_i) begin
      assume (b_count_q != aw_count_q && b_count_q != wlast_count_q);
      assume (aw_count_q - b_count_q <= SEQ_W'(4) && wlast_count_q - b_count_q <= SEQ_W'(4));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_count_q    <= '0;
      wlast_count_q <= '0;
      b_count_q     <= '0;
    end else begin
      aw_count_q    <= aw_count_q + SEQ_W'(axi.awvalid && axi.awready);
      wlast_count_q <= wlast_count_q + SEQ_W'(axi.wvalid && axi.wready && axi.wlast);
      b_count_q     <= b_count_q + SEQ_W'(axi.bvalid && axi.bready);
    end
  end

  // ORDER OF COMMIT, ISSUE AND RETIRE
  logic [SEQ_W-1:0] commit_count_q;  // strobes seen
  logic [SEQ_W-1:0] issue_count_q;  // record bursts issued
  logic [SEQ_W-1:0] retire_count_q;
  logic             record_aw;
  logic [SEQ_W-1:0] committed;

  assign record_aw = axi.awvalid && axi.awready && u_dma.u_writer.aw_source_q == '0;
  assign committed = commit_count_q + SEQ_W'(res_strobe);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      commit_count_q <= '0;
      issue_count_q  <= '0;
      retire_count_q <= '0;
    end else begin
      commit_count_q <= committed;
      issue_count_q  <= issue_count_q + SEQ_W'(record_aw);
      retire_count_q <= retire_count_q + SEQ_W'(retire);
    end
  end

  logic [AXI_ADDR_W-1:0] ring_address;

  assign ring_address = ring_base_q + (AXI_ADDR_W'(issue_count_q & (ring_size - 1'b1)) << $clog2(
    RECORD_BYTES
  ));

  always_comb begin
    if (checking) begin
      a_reserved_bound : assert (reserved <= SEQ_W'(SLOTS));
      a_free_count : assert (slot.free_count == (SLOT_W + 1)'(SEQ_W'(SLOTS) - reserved));
      a_head_port : assert (stat.ring_head == retire_count_q);
      a_issue_port : assert (stat.ring_issue == issue_count_q);
      a_commit_bounds : assert (committed - stat.ring_head <= reserved);
      a_issue_bounds : assert (issue_count_q - stat.ring_head <= committed - stat.ring_head);
      if (res_strobe) begin
        a_commit_in_order : assert (res_dwell_id == ID_W'(commit_count_q));
        a_commit_completed : assert (done_q[commit_count_q[SLOT_W-1:0]]);
        a_commit_error : assert (res_error == error_q[commit_count_q[SLOT_W-1:0]]);
      end
      if (record_aw) begin
        a_issue_committed : assert (issue_count_q != committed);
        a_issue_written :
        assert (!(u_dma.u_records.stage_busy_q
                  && u_dma.u_records.stage_slot == issue_count_q[SLOT_W-1:0]));
        a_issue_address : assert (axi.awaddr == ring_address);
        a_issue_room : assert (issue_count_q - tail_q < ring_size);
      end
      if (retire) begin
        a_retire_issued : assert (retire_count_q != issue_count_q);
      end
      // The export's hold is free, so this holds for any export timing.
      if (u_dma.u_writer.aw_start && u_dma.u_writer.bulk_take == '0) begin
        a_issue_export_held :
        assert (!(u_dma.u_writer.bulk_hold[1] && u_dma.u_writer.bulk_hold_seq[1] == issue_count_q));
      end
    end
  end

  // STRENGTHENING FOR INDUCTION
  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned TAG_W = $clog2(OUTSTANDING_MAX);

  logic             settled_q;  // the registered ring mask has been loaded
  logic             slots_match;
  logic [SEQ_W-1:0] records_open;

  always_ff @(posedge clk_i) begin
    settled_q <= rst_ni && !first_q;
  end

  logic [SLOTS-1:0] slot_ok;
  logic [SEQ_W-1:0] stage_age;  // of the result being written, from the head

  assign stage_age = SEQ_W'(SLOT_W'(u_dma.u_records.stage_slot - stat.ring_head[SLOT_W-1:0]));

  for (genvar i = 0; i < SLOTS; i++) begin : g_slot
    logic [SLOT_W-1:0] offset;
    logic [ SEQ_W-1:0] age;
    logic              is_committed;
    logic              is_reserved;

    assign offset = SLOT_W'(i) - stat.ring_head[SLOT_W-1:0];
    assign age = SEQ_W'(offset);
    assign is_committed = age < committed - stat.ring_head;
    assign is_reserved = age < reserved;
    assign slot_ok[i]   = is_committed ? (!u_dma.u_records.complete_q[i] && done_q[i])
                        : is_reserved ? (u_dma.u_records.complete_q[i] == done_q[i]
                                         && (!u_dma.u_records.complete_q[i]
                                             || (u_dma.u_records.dwell_id_q[i]
                                                 == ID_W'(stat.ring_head + age)
                                                 && u_dma.u_records.error_q[i] == error_q[i])))
                        : (!u_dma.u_records.complete_q[i] && !done_q[i]);
  end

  assign slots_match = &slot_ok;

  always_comb begin
    records_open = '0;
    for (int k = 0; k < OUTSTANDING_MAX; k++) begin
      if (k < int'(u_dma.u_writer.outstanding_q)
          && u_dma.u_writer.resp_source_q[TAG_W'(u_dma.u_writer.resp_rd_q + TAG_W'(k))] == '0) begin
        records_open = records_open + 1'b1;
      end
    end
  end

  always_comb begin
    if (checking) begin
      a_slots_match : assert (slots_match);
      a_commit_pointer : assert (u_dma.u_records.commit_ptr_q == committed);
      a_mask : assert (!settled_q || u_dma.u_writer.ring_mask_q == ring_size - 1'b1);
      a_tail_behind :
      assert (stat.ring_head - tail_q <= issue_count_q - tail_q
                              && issue_count_q - tail_q <= ring_size);
      a_outstanding :
      assert (SEQ_W'(u_dma.u_writer.outstanding_q) == aw_count_q - b_count_q
                              && u_dma.u_writer.outstanding_q <= 3'(OUTSTANDING_MAX));
      a_pending_slot :
      assert (!u_dma.u_writer.awvalid_q || u_dma.u_writer.outstanding_q < 3'(OUTSTANDING_MAX));
      a_response_queue :
      assert (u_dma.u_writer.resp_wr_q
              == TAG_W'(u_dma.u_writer.resp_rd_q + TAG_W'(u_dma.u_writer.outstanding_q)));
      a_records_open : assert (records_open == issue_count_q - retire_count_q);
      if (u_dma.u_records.stage_busy_q) begin
        a_stage_done :
        assert (done_q[u_dma.u_records.stage_slot] && !error_q[u_dma.u_records.stage_slot]);
        a_stage_open : assert (stage_age >= issue_count_q - stat.ring_head && stage_age < reserved);
        a_stage_seq : assert (u_dma.u_records.stage_seq_q == stat.ring_head + stage_age);
      end
      if (u_dma.u_records.held_lock_q) begin
        a_held_lock :
        assert ((u_dma.u_records.held_port_q & wait_hold_q) != '0
                && (u_dma.u_records.held_port_q & (u_dma.u_records.held_port_q - 1'b1)) == '0);
      end
      if (u_dma.u_writer.awvalid_q && u_dma.u_writer.aw_source_q == '0) begin
        a_pending_committed : assert (u_dma.u_writer.issue_ptr_q != u_dma.u_records.commit_ptr_q);
        a_pending_written :
        assert (!(u_dma.u_records.stage_busy_q
                  && u_dma.u_records.stage_slot == u_dma.u_writer.issue_ptr_q[SLOT_W-1:0]));
        a_pending_address : assert (u_dma.u_writer.awaddr_q == ring_address);
        a_pending_room : assert (issue_count_q - tail_q < ring_size);
      end
    end
  end

  // REACHABILITY
  always_comb begin
    if (checking) begin
      c_retire : cover (retire);
      c_late_commit : cover (res_strobe && res_error);
      c_ring_wait :
      cover (u_dma.u_writer.issue_ptr_q != u_dma.u_records.commit_ptr_q
             && !u_dma.u_writer.ring_room);
      c_result_waits :
      cover (result_valid_i && result_record_i.seq != u_dma.u_records.commit_ptr_q);
      c_commit_run :
      cover (res_strobe && u_dma.u_records.commit_now && !u_dma.u_records.commit_bypass);
      c_record_turn :
      cover (u_dma.u_writer.aw_start && u_dma.u_writer.record_next_q && u_dma.u_writer.bulk_valid != '0);
    end
  end

endmodule
