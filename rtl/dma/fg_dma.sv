// Record writer: record buffer, spectrum dump, covariance export and the AXI4 write engine they share.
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
         fg_export_if.dst                       cov_export,
         fg_cfg_if.reader                       cfg,
         fg_axi_wr_if.master                    axi,
         fg_stat_if.dma                         stat,
  output logic                                  res_strobe_o,
  output logic               [fg_pkg::ID_W-1:0] res_dwell_id_o,
  output logic                                  res_error_o
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned DUMP_FIFO_DEPTH = 64;  // beats, behind the RAM wrapper
  localparam int unsigned BURST_MAX = 16;  // beats of a bulk burst
  localparam int unsigned BULK_SOURCES = 2;
  localparam int unsigned BULK_DUMP = 0;  // bulk source of the spectrum dump
  localparam int unsigned BULK_EXPORT = 1;  // bulk source of the covariance export
  localparam int unsigned EXPORT_OPEN_MAX = 2;  // export bursts without a response
  localparam logic [FLAG_W-1:0] NOTE_FLAGS = (FLAG_W'(1) << FLAG_DUMP_CUT)
                                           | (FLAG_W'(1) << FLAG_EXPORT_SKIP)
                                           | (FLAG_W'(1) << FLAG_EXPORT_ERROR);  // flags set by notes

  fg_record_if #(.BEATS(BEATS)) ring ();
  fg_bulk_if bulk[BULK_SOURCES] ();

  // RECORD BUFFER
  fg_dma_records #(
    .N           (N),
    .M_MAX       (M_MAX),
    .BULK_SOURCES(BULK_SOURCES),
    .NOTE_FLAGS  (NOTE_FLAGS),
    .COUNT_SOURCE(BULK_DUMP)
  ) u_records (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .slot           (slot),
    .result         (result),
    .late           (late),
    .overrun_a      (overrun_a),
    .overrun_b      (overrun_b),
    .ring           (ring),
    .bulk           (bulk),
    .cycle_i        (cfg.cycle),
    .res_strobe_o   (res_strobe_o),
    .res_dwell_id_o (res_dwell_id_o),
    .res_error_o    (res_error_o),
    .commit_o       (stat.commit),
    .latency_o      (stat.latency),
    .latency_valid_o(stat.latency_valid),
    .overrun_event_o(stat.overrun_event)
  );

  // SPECTRUM DUMP
  logic [SEQ_W-1:0] ring_mask;
  // Checker taps
  /* verilator lint_off UNUSEDSIGNAL */
  logic             dump_streaming;
  logic             dump_overflow;
  /* verilator lint_on UNUSEDSIGNAL */

  fg_dma_dump #(
    .FIFO_DEPTH(DUMP_FIFO_DEPTH),
    .BURST_MAX (BURST_MAX)
  ) u_dump (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .dump         (dump),
    .ring_enable_i(cfg.ring_enable),
    .ring_mask_i  (ring_mask),
    .ring_tail_i  (cfg.ring_tail),
    .ring_issue_i (stat.ring_issue),
    .dump_base_i  (cfg.dump_base),
    .dump_stride_i(cfg.dump_stride),
    .burst        (bulk[BULK_DUMP]),
    .streaming_o  (dump_streaming),
    .overflow_o   (dump_overflow)
  );

  // COVARIANCE EXPORT
  fg_dma_export #(
    .N        (N),
    .BURST_MAX(BURST_MAX),
    .OPEN_MAX (EXPORT_OPEN_MAX)
  ) u_export (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cov_export     (cov_export),
    .ring_enable_i  (cfg.ring_enable),
    .ring_mask_i    (ring_mask),
    .ring_tail_i    (cfg.ring_tail),
    .ring_issue_i   (stat.ring_issue),
    .export_base_i  (cfg.export_base),
    .export_stride_i(cfg.export_stride),
    .burst          (bulk[BULK_EXPORT]),
    .skip_o         (stat.export_skip)
  );

  // WRITE ENGINE
  logic                  response;
  logic [           1:0] response_code;
  logic [AXI_ADDR_W-1:0] response_addr;
  logic [      ID_W-1:0] response_id;

  fg_dma_writer #(
    .BEATS       (BEATS),
    .BULK_SOURCES(BULK_SOURCES),
    .BURST_MAX   (BURST_MAX)
  ) u_writer (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg            (cfg),
    .ring           (ring),
    .bulk           (bulk),
    .axi            (axi),
    .ring_mask_o    (ring_mask),
    .ring_head_o    (stat.ring_head),
    .ring_issue_o   (stat.ring_issue),
    .response_o     (response),
    .response_code_o(response_code),
    .response_addr_o(response_addr),
    .response_id_o  (response_id)
  );

  // BUS ERRORS
  fg_dma_status u_status (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .response_i     (response),
    .response_code_i(response_code),
    .response_addr_i(response_addr),
    .response_id_i  (response_id),
    .bus_error_o    (stat.bus_error),
    .bus_resp_o     (stat.bus_resp),
    .bus_addr_o     (stat.bus_addr),
    .bus_id_o       (stat.bus_id)
  );

  // STATUS
  assign stat.slots_free = slot.free_count;

  // CHECKER TAPS
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BULK_SOURCES-1:0] bulk_take;
  logic [BULK_SOURCES-1:0] note_valid;
  logic [BULK_SOURCES-1:0][SEQ_W-1:0] note_seq;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_tap
    assign bulk_take[source]  = bulk[source].take;
    assign note_valid[source] = bulk[source].note_valid;
    assign note_seq[source]   = bulk[source].note_seq;
  end

endmodule
