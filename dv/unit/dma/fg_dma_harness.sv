// Clock, record writer and memory slave shared by the record writer's testbenches.

module fg_dma_harness
  import fg_pkg::*;
#(
    parameter int unsigned N     = 16,
    parameter int unsigned M_MAX = 6
) (
    output logic                         clk,
    output logic        [          31:0] cycle,
    input  logic                         rst_n,
    // unit ports
           fg_slot_if                    slot,
           fg_cmpl_if                    result,
           fg_cmpl_if                    late,
           fg_cmpl_if                    overrun_a,
           fg_cmpl_if                    overrun_b,
           fg_dump_if                    dump,
           fg_export_if                  cov_export,
           fg_axi_wr_if                  axi,
           fg_stat_if                    stat,
    output logic                         res_strobe,
    output logic        [      ID_W-1:0] res_dwell_id,
    output logic                         res_error,
    // configuration
    input  logic                         ring_enable,
    input  logic        [AXI_ADDR_W-1:0] ring_base,
    input  logic        [           4:0] ring_log2,
    input  logic        [     SEQ_W-1:0] tail,
    input  logic        [AXI_ADDR_W-1:0] dump_base,
    input  logic        [          31:0] dump_stride,
    input  logic        [AXI_ADDR_W-1:0] export_base,
    input  logic        [          31:0] export_stride,
    // memory slave settings
    input  int                           aw_ready_pct,
    input  int                           w_ready_pct,
    input  int                           b_delay_max,
    input  int                           error_pct,
    input  logic                         error_at,
    input  logic        [AXI_ADDR_W-1:0] error_addr,
    input  logic                         stall
);

  // CLOCK
  initial begin
    clk   = 1'b0;
    cycle = '0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  fg_cfg_if cfg ();

  fg_dma #(
      .N    (N),
      .M_MAX(M_MAX)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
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

  // MEMORY SLAVE
  fg_axi_mem_model u_mem (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .awvalid     (axi.awvalid),
      .awready     (axi.awready),
      .awaddr      (axi.awaddr),
      .awlen       (axi.awlen),
      .wvalid      (axi.wvalid),
      .wready      (axi.wready),
      .wdata       (axi.wdata),
      .wlast       (axi.wlast),
      .bvalid      (axi.bvalid),
      .bready      (axi.bready),
      .bresp       (axi.bresp),
      .aw_ready_pct(aw_ready_pct),
      .w_ready_pct (w_ready_pct),
      .b_delay_max (b_delay_max),
      .error_pct   (error_pct),
      .error_at    (error_at),
      .error_addr  (error_addr),
      .stall       (stall)
  );

  // CONFIGURATION AND OTHER UNITS
  assign cfg.cycle = cycle;
  assign cfg.ring_enable = ring_enable;
  assign cfg.ring_base = ring_base;
  assign cfg.ring_log2_size = ring_log2;
  assign cfg.ring_tail = tail;
  assign cfg.dump_base = dump_base;
  assign cfg.dump_stride = dump_stride;
  assign cfg.export_base = export_base;
  assign cfg.export_stride = export_stride;
  assign cfg.next_set = '0;
  assign cfg.active_set = '0;
  assign cfg.next_profile_ok = '0;
  assign cfg.apply = 1'b0;
  assign stat.dwell_active = 1'b0;
  assign stat.late_event = 1'b0;
  assign stat.late_count = '0;
  assign stat.rate_drop = 1'b0;
  assign stat.stage_a_busy = 1'b0;
  assign stat.stage_b_busy = 1'b0;

  // STIMULUS AND READ-BACK
  function automatic record_t random_record(input logic [SEQ_W-1:0] seq);
    record_t record;
    logic [$bits(record_t)-1:0] bits;
    for (int i = 0; i < $bits(record_t); i += 32) begin
      bits[i+:32] = $urandom();
    end
    record = record_t'(bits);
    record.seq = seq;
    return record;
  endfunction

  // Memory is kept in 16-byte words, and a word never written reads as unknown.
  function automatic longint word_key(input logic [AXI_ADDR_W-1:0] addr, input int beat);
    return longint'({24'd0, addr >> 4}) + longint'(beat);
  endfunction

  function automatic bit written(input logic [AXI_ADDR_W-1:0] addr, input int beat);
    return u_mem.mem.exists(word_key(addr, beat));
  endfunction

  function automatic logic [AXI_DATA_W-1:0] read_word(input logic [AXI_ADDR_W-1:0] addr,
                                                      input int beat);
    return written(addr, beat) ? u_mem.mem[word_key(addr, beat)] : 'x;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] ring_word(input int index, input int beat);
    return read_word(ring_base + AXI_ADDR_W'(index) * RECORD_BYTES, beat);
  endfunction

endmodule
