// Assertions on the record buffer and the AXI4 write master.
module fg_dma_chk
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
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
  // record buffer
  input logic                  alloc,
  input logic [      SLOT_W:0] free_count,
  input logic                  result_valid,
  input logic [           2:0] wait_valid,  // late, overrun_a, overrun_b
  input logic [           2:0] wait_ready,
  input record_t [         2:0] wait_record,
  input cmpl_kind_e [      2:0] wait_kind,
  input cmpl_kind_e            result_kind,
  input logic                  held_lock,
  input logic [           2:0] held_port,
  input logic                  stage_busy,
  input logic [           3:0] stage_beat,
  input logic [    SLOT_W-1:0] stage_slot,
  input logic                  cmpl_take,
  input logic [     SEQ_W-1:0] cmpl_seq,
  input logic                  cmpl_error,
  input logic [      ID_W-1:0] cmpl_id,
  input logic [     SLOTS-1:0] complete,
  input logic                  commit_now,
  input logic                  commit_bypass,
  input logic [     SEQ_W-1:0] alloc_ptr,
  input logic [     SEQ_W-1:0] commit_ptr,
  input logic [     SEQ_W-1:0] issue_ptr,
  input logic [     SEQ_W-1:0] head_ptr,
  input logic                  aw_start,
  input logic                  aw_dump,
  input logic                  retire,
  input logic [     SEQ_W-1:0] ring_tail,
  input logic [           4:0] ring_log2_size,
  input logic [AXI_ADDR_W-1:0] ring_base,
  input logic [     SEQ_W-1:0] ring_mask,
  input logic                  res_strobe,
  input logic [      ID_W-1:0] res_dwell_id,
  input logic                  res_error,
  // spectrum dump
  input logic                  dump_start,
  input logic                  dump_valid,
  input logic                  dump_streaming,
  input logic                  dump_overflow,
  input logic                  dump_hold,
  input logic [     SEQ_W-1:0] dump_hold_seq,
  input logic                  dump_burst_valid,
  input logic                  dump_take
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned DUMP_BURST = 16;
  localparam int unsigned LEN_QUEUE = 8;

  // PROTOCOL BOOKKEEPING
  logic [31:0] aw_count_q;
  logic [31:0] w_burst_count_q;
  logic [31:0] b_count_q;
  logic [7:0] w_beat_q;
  logic [SLOTS-1:0] committed_q;
  logic [LEN_QUEUE-1:0][7:0] len_q;  // awlen of the bursts whose data is not sent
  logic [2:0] len_wr_q;
  logic [2:0] len_rd_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_count_q      <= '0;
      w_burst_count_q <= '0;
      b_count_q       <= '0;
      w_beat_q        <= '0;
      committed_q     <= '0;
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
      if (retire) begin
        committed_q[head_ptr[SLOT_W-1:0]] <= 1'b0;
      end
      if (commit_now) begin
        committed_q[commit_ptr[SLOT_W-1:0]] <= 1'b1;
      end
    end
  end

  // Shadow of the record buffer: counts of every pointer's event, and the
  // completion of each slot until it retires
  logic [SEQ_W-1:0] alloc_count_q;
  logic [SEQ_W-1:0] commit_count_q;
  logic [SEQ_W-1:0] issue_count_q;
  logic [SEQ_W-1:0] retire_count_q;
  logic [SLOTS-1:0] done_q;
  logic [SLOTS-1:0] done_error_q;
  logic [SLOTS-1:0][ID_W-1:0] done_id_q;
  logic [SLOT_W-1:0] cmpl_slot;
  logic [SLOT_W-1:0] commit_slot;
  logic [SLOT_W-1:0] strobe_slot;
  logic [SLOT_W-1:0] head_slot;

  assign cmpl_slot   = cmpl_seq[SLOT_W-1:0];
  assign commit_slot = commit_ptr[SLOT_W-1:0];
  assign strobe_slot = commit_slot - 1'b1;
  assign head_slot   = head_ptr[SLOT_W-1:0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      alloc_count_q  <= '0;
      commit_count_q <= '0;
      issue_count_q  <= '0;
      retire_count_q <= '0;
      done_q         <= '0;
    end else begin
      alloc_count_q  <= alloc_count_q + SEQ_W'(alloc);
      commit_count_q <= commit_count_q + SEQ_W'(commit_now);
      issue_count_q  <= issue_count_q + SEQ_W'(awvalid && awready && !aw_dump);
      retire_count_q <= retire_count_q + SEQ_W'(retire);
      if (retire) begin
        done_q[head_slot] <= 1'b0;
      end
      if (cmpl_take) begin
        done_q[cmpl_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmpl_take) begin
      done_error_q[cmpl_slot] <= cmpl_error;
      done_id_q[cmpl_slot]    <= cmpl_id;
    end
  end

  // ADDRESS CHANNEL
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid && !awready |=> awvalid && $stable(
    {awaddr, awlen, awsize, awburst, awcache, awprot}
  ))
  else $error("awvalid dropped or AW payload changed before awready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> awsize == 3'd4 && awburst == 2'b01 && awcache == 4'b0011 && awprot == 3'b000
             && awaddr[7:0] == '0
             && (aw_dump ? awlen < 8'(DUMP_BURST) : awlen == 8'(BEATS - 1)))
  else $error("AW attributes differ from the record or dump burst");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    awvalid |-> 9'(awaddr[11:4]) + 9'(awlen) < 9'd256)
  else $error("burst crosses a 4 KB boundary");

  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_count_q - b_count_q <= OUTSTANDING_MAX)
  else $error("more than four bursts outstanding");

  // DATA CHANNEL
  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid && !wready |=> wvalid && $stable(
    {wdata, wstrb, wlast}
  ))
  else $error("wvalid dropped or W payload changed before wready");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wvalid |-> wstrb == '1 && wlast == (w_beat_q == len_q[len_rd_q]))
  else $error("wlast not on the last beat of the burst, or a strobe is low");

  assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid |-> aw_count_q > w_burst_count_q)
  else $error("write data before its address was issued");

  // RESPONSE CHANNEL
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    bvalid && bready |-> b_count_q < w_burst_count_q)
  else $error("write response without a completed burst");

  // RECORD BUFFER
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> free_count != '0)
  else $error("slot reserved with none free");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmpl_take |-> (cmpl_seq - commit_ptr) < (alloc_ptr - commit_ptr)
               && !complete[cmpl_seq[SLOT_W-1:0]])
  else $error("completion of a slot that is not reserved or already complete");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_now |-> !committed_q[commit_ptr[SLOT_W-1:0]])
  else $error("slot committed twice");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid |-> commit_now && commit_bypass)
  else $error("result did not commit in the clock it completed");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (alloc_ptr - head_ptr) <= SLOTS && (alloc_ptr - commit_ptr) <= (alloc_ptr - issue_ptr)
    && (alloc_ptr - issue_ptr) <= (alloc_ptr - head_ptr))
  else $error("sequence pointers out of order");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take |-> ((issue_ptr - ring_tail) >> ring_log2_size) == 0)
  else $error("record issued more than the ring size ahead of the tail");

  // COMMIT, ISSUE AND RETIRE
  // The same properties as the induction proof of the record buffer.
  a_pointer_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    alloc_ptr == alloc_count_q && commit_ptr == commit_count_q
    && issue_ptr == issue_count_q && head_ptr == retire_count_q)
  else $error("a sequence pointer differs from the count of its events");

  a_free_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    {1'b0, free_count} == (SLOT_W + 2)'(SLOTS) - (SLOT_W + 2)'(alloc_ptr - head_ptr))
  else $error("free slot count differs from the reserved slots");

  a_commit_completed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_now |-> done_q[commit_slot] || (cmpl_take && cmpl_slot == commit_slot))
  else $error("slot committed before it completed");

  a_commit_strobe :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    res_strobe |-> res_dwell_id == done_id_q[strobe_slot]
                && res_error == done_error_q[strobe_slot] && $past(commit_now))
  else $error("result strobe does not carry the committed slot's ID and qualifier");

  a_commit_any_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    commit_ptr != alloc_ptr && done_q[commit_slot] |-> commit_now)
  else $error("the oldest completed slot did not commit");

  a_issue_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take |-> issue_ptr != commit_ptr)
  else $error("record issued before it committed");

  a_issue_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take |=> awaddr == {
      $past(ring_base[AXI_ADDR_W-1:8]) + (AXI_ADDR_W - 8)'($past(issue_ptr & ring_mask)), 8'h00
    })
  else $error("record address differs from its ring index");

  a_issue_written :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take |-> !(stage_busy && stage_slot == issue_ptr[SLOT_W-1:0]))
  else $error("record issued before its staged beats were written");

  a_retire_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> head_ptr != issue_ptr)
  else $error("record retired before it was issued");

  // COMPLETION INTAKE
  a_result_spacing :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid |-> !stage_busy || stage_beat == 4'(BEATS - 1))
  else $error("result while the previous one is still being written");

  a_result_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    result_valid |-> result_kind == CMPL_RESULT)
  else $error("result port carries another completion kind");

  a_late_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_valid[0] |-> wait_kind[0] == CMPL_LATE || wait_kind[0] == CMPL_PROFILE)
  else $error("late port carries a result or an overrun");

  a_overrun_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wait_valid[1] || wait_valid[2] |-> (!wait_valid[1] || wait_kind[1] == CMPL_OVERRUN)
                                   && (!wait_valid[2] || wait_kind[2] == CMPL_OVERRUN))
  else $error("overrun port carries another completion kind");

  for (genvar port = 0; port < 3; port++) begin : g_held
    a_held_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      wait_valid[port] && !wait_ready[port] |=> wait_valid[port] && $stable(
      wait_record[port]
    ))
    else $error("held completion dropped or changed before it was taken");
  end

  a_held_lock :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_lock |-> $onehot(held_port) && (held_port & wait_valid) != '0)
  else $error("partly written completion left its port");

  a_held_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    cmpl_take |-> cmpl_error == !result_valid)
  else $error("late, overrun or profile record without the error qualifier");

  c_held_paused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held_lock && result_valid);

  c_commit_waiting :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    commit_now && !commit_bypass && $past(commit_now && commit_bypass));

  // SPECTRUM DUMP
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take |-> !(dump_hold && dump_hold_seq == issue_ptr))
  else $error("record issued before the last response of its dump");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_take |-> dump_burst_valid && aw_start)
  else $error("dump burst claimed without being offered");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_start |-> !dump_streaming)
  else $error("dump start while the previous grid is still streaming");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_overflow |=> !dump_streaming)
  else $error("dump kept streaming after an overflow");

  assert property (@(posedge clk_i) disable iff (!rst_ni) dump_streaming |-> dump_hold)
  else $error("dump streaming without holding its record");

  c_dump_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) dump_overflow);

  c_dump_hold :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    dump_hold && !dump_streaming && dump_hold_seq == issue_ptr && issue_ptr != commit_ptr);

  c_dump_interleave :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    aw_start && !dump_take && dump_hold && dump_valid);

endmodule

bind fg_dma fg_dma_chk #(
  .N    (N),
  .M_MAX(M_MAX)
) u_fg_dma_chk (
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
  .wvalid          (axi.wvalid),
  .wready          (axi.wready),
  .wdata           (axi.wdata),
  .wstrb           (axi.wstrb),
  .wlast           (axi.wlast),
  .bvalid          (axi.bvalid),
  .bready          (axi.bready),
  .alloc           (slot.alloc),
  .free_count      (free_count_q),
  .result_valid    (result.valid),
  .wait_valid      (wait_valid),
  .wait_ready      ({overrun_b.ready, overrun_a.ready, late.ready}),
  .wait_record     ({overrun_b.record, overrun_a.record, late.record}),
  .wait_kind       ({overrun_b.kind, overrun_a.kind, late.kind}),
  .result_kind     (result.kind),
  .held_lock       (held_lock_q),
  .held_port       (held_port_q),
  .stage_busy      (stage_busy_q),
  .stage_beat      (4'(stage_beat_q)),
  .stage_slot      (stage_slot_q),
  .cmpl_take       (cmpl_take),
  .cmpl_seq        (cmpl_seq),
  .cmpl_error      (cmpl_error),
  .cmpl_id         (cmpl_id),
  .complete        (complete_q),
  .commit_now      (commit_now),
  .commit_bypass   (commit_bypass),
  .alloc_ptr       (alloc_ptr_q),
  .commit_ptr      (commit_ptr_q),
  .issue_ptr       (issue_ptr_q),
  .head_ptr        (head_ptr_q),
  .aw_start        (aw_start),
  .aw_dump         (aw_dump_q),
  .retire          (retire),
  .ring_tail       (cfg.ring_tail),
  .ring_log2_size  (cfg.ring_log2_size),
  .ring_base       (cfg.ring_base),
  .ring_mask       (ring_mask_q),
  .res_strobe      (res_strobe_o),
  .res_dwell_id    (res_dwell_id_o),
  .res_error       (res_error_o),
  .dump_start      (dump.start),
  .dump_valid      (dump.valid),
  .dump_streaming  (dump_streaming),
  .dump_overflow   (dump_overflow),
  .dump_hold       (dump_hold),
  .dump_hold_seq   (dump_hold_seq),
  .dump_burst_valid(dump_burst_valid),
  .dump_take       (dump_take)
);
