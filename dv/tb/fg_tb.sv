// Top-level testbench: the block, its bus models and a command interpreter.
module fg_tb
  import fg_pkg::*;
#(
  parameter int unsigned N     = 10,
  parameter int unsigned M_MAX = 3
) ();

  localparam int unsigned B = record_beats(N, M_MAX);
  localparam int unsigned X = 2 + (N * (N + 1) + 3) / 4;  // export beats
  localparam longint unsigned CYCLE_LIMIT_DEFAULT = 64'd2_000_000;
  localparam int unsigned WAIT_LIMIT = 2_000_000;
  localparam int unsigned TIMED_LEAD = 100;  // clocks a timed write holds the bus ahead

  // REGISTER OFFSETS USED BY THE TESTBENCH
  localparam logic [11:0] REG_LATENCY = 12'h018;
  localparam logic [11:0] REG_RING_BASE_LO = 12'h090;
  localparam logic [11:0] REG_RING_BASE_HI = 12'h094;
  localparam logic [11:0] REG_RING_LOG2_SIZE = 12'h098;
  localparam logic [11:0] REG_RING_HEAD = 12'h09C;
  localparam logic [11:0] REG_RING_TAIL = 12'h0A0;
  localparam logic [11:0] REG_DUMP_BASE_LO = 12'h0A8;
  localparam logic [11:0] REG_DUMP_BASE_HI = 12'h0AC;
  localparam logic [11:0] REG_DUMP_STRIDE = 12'h0B0;
  localparam logic [11:0] REG_EXPORT_BASE_LO = 12'h0B4;
  localparam logic [11:0] REG_EXPORT_BASE_HI = 12'h0B8;
  localparam logic [11:0] REG_EXPORT_STRIDE = 12'h0BC;
  localparam logic [11:0] REG_BUS_ERR_ADDR_LO = 12'h0C0;
  localparam logic [11:0] REG_BUS_ERR_ADDR_HI = 12'h0C4;
  localparam logic [11:0] REG_BUS_ERR_INFO = 12'h0C8;
  localparam logic [11:0] REG_CFG_COMMIT = 12'h088;

  // CLOCK, RESET AND TIME
  logic clk;
  logic rst_ni;
  longint unsigned cycle;
  longint unsigned cycle_limit = CYCLE_LIMIT_DEFAULT;

  initial begin
    clk   = 1'b0;
    cycle = 0;
    // The count steps on the falling edge, so every process woken by a
    // rising edge reads the same value.
    forever begin
      #1 clk = 1'b1;
      #1 clk = 1'b0;
      cycle++;
    end
  end

  // PORTS OF THE BLOCK
  logic                   s_axis_tvalid;
  logic [       N*32-1:0] s_axis_tdata;
  logic [            1:0] s_axis_tuser;
  logic                   pps;
  logic                   s_axil_awvalid;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr;
  logic                   s_axil_wvalid;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata;
  logic [            3:0] s_axil_wstrb;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid;
  logic                   m_axi_bready;
  logic [            1:0] m_axi_bresp;
  logic                   irq;
  logic                   res_strobe;
  logic [       ID_W-1:0] res_dwell_id;
  logic                   res_error;

  // BLOCK UNDER TEST
  if (N == 10) begin : g_small
    fg_doa_small u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser),
      .pps_i           (pps),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bresp_i   (m_axi_bresp),
      .irq_o           (irq),
      .res_strobe_o    (res_strobe),
      .res_dwell_id_o  (res_dwell_id),
      .res_error_o     (res_error)
    );
  end else begin : g_large
    fg_doa_large u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_ni),
      .s_axis_tvalid_i (s_axis_tvalid),
      .s_axis_tdata_i  (s_axis_tdata),
      .s_axis_tuser_i  (s_axis_tuser),
      .pps_i           (pps),
      .s_axil_awvalid_i(s_axil_awvalid),
      .s_axil_awready_o(s_axil_awready),
      .s_axil_awaddr_i (s_axil_awaddr),
      .s_axil_wvalid_i (s_axil_wvalid),
      .s_axil_wready_o (s_axil_wready),
      .s_axil_wdata_i  (s_axil_wdata),
      .s_axil_wstrb_i  (s_axil_wstrb),
      .s_axil_bvalid_o (s_axil_bvalid),
      .s_axil_bready_i (s_axil_bready),
      .s_axil_bresp_o  (s_axil_bresp),
      .s_axil_arvalid_i(s_axil_arvalid),
      .s_axil_arready_o(s_axil_arready),
      .s_axil_araddr_i (s_axil_araddr),
      .s_axil_rvalid_o (s_axil_rvalid),
      .s_axil_rready_i (s_axil_rready),
      .s_axil_rdata_o  (s_axil_rdata),
      .s_axil_rresp_o  (s_axil_rresp),
      .m_axi_awvalid_o (m_axi_awvalid),
      .m_axi_awready_i (m_axi_awready),
      .m_axi_awaddr_o  (m_axi_awaddr),
      .m_axi_awlen_o   (m_axi_awlen),
      .m_axi_awsize_o  (m_axi_awsize),
      .m_axi_awburst_o (m_axi_awburst),
      .m_axi_awcache_o (m_axi_awcache),
      .m_axi_awprot_o  (m_axi_awprot),
      .m_axi_wvalid_o  (m_axi_wvalid),
      .m_axi_wready_i  (m_axi_wready),
      .m_axi_wdata_o   (m_axi_wdata),
      .m_axi_wstrb_o   (m_axi_wstrb),
      .m_axi_wlast_o   (m_axi_wlast),
      .m_axi_bvalid_i  (m_axi_bvalid),
      .m_axi_bready_o  (m_axi_bready),
      .m_axi_bresp_i   (m_axi_bresp),
      .irq_o           (irq),
      .res_strobe_o    (res_strobe),
      .res_dwell_id_o  (res_dwell_id),
      .res_error_o     (res_error)
    );
  end

  // BUS MODELS
  fg_tb_axil u_axil (
    .clk_i    (clk),
    .awvalid_o(s_axil_awvalid),
    .awready_i(s_axil_awready),
    .awaddr_o (s_axil_awaddr),
    .wvalid_o (s_axil_wvalid),
    .wready_i (s_axil_wready),
    .wdata_o  (s_axil_wdata),
    .wstrb_o  (s_axil_wstrb),
    .bvalid_i (s_axil_bvalid),
    .bready_o (s_axil_bready),
    .bresp_i  (s_axil_bresp),
    .arvalid_o(s_axil_arvalid),
    .arready_i(s_axil_arready),
    .araddr_o (s_axil_araddr),
    .rvalid_i (s_axil_rvalid),
    .rready_o (s_axil_rready),
    .rdata_i  (s_axil_rdata),
    .rresp_i  (s_axil_rresp)
  );

  fg_tb_axi_mem #(
    .EXPORT_BEATS(X)
  ) u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_ni),
    .awvalid_i(m_axi_awvalid),
    .awready_o(m_axi_awready),
    .awaddr_i (m_axi_awaddr),
    .awlen_i  (m_axi_awlen),
    .awsize_i (m_axi_awsize),
    .awburst_i(m_axi_awburst),
    .awcache_i(m_axi_awcache),
    .awprot_i (m_axi_awprot),
    .wvalid_i (m_axi_wvalid),
    .wready_o (m_axi_wready),
    .wdata_i  (m_axi_wdata),
    .wstrb_i  (m_axi_wstrb),
    .wlast_i  (m_axi_wlast),
    .bvalid_o (m_axi_bvalid),
    .bready_i (m_axi_bready),
    .bresp_o  (m_axi_bresp)
  );

  fg_tb_snap #(
    .N(N)
  ) u_snap (
    .clk_i   (clk),
    .tvalid_o(s_axis_tvalid),
    .tdata_o (s_axis_tdata),
    .tuser_o (s_axis_tuser),
    .pps_o   (pps)
  );

  fg_tb_records #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_records (
    .clk_i(clk)
  );

  // RESULT STROBE AND LATENCY
  longint unsigned strobe_cycle[int unsigned];  // clock of each strobe, by record ordinal

  always @(posedge clk) begin
    int unsigned index;
    int unsigned beat;
    bit          timed;
    int unsigned latency;
    if (rst_ni === 1'b1 && res_strobe === 1'b1) begin
      index   = u_records.next_strobe;
      strobe_cycle[index] = cycle;
      beat    = index < u_records.expected.size() ? u_records.expected_last_beat(index) : 0;
      timed   = u_snap.beat_cycle.exists(beat);
      latency = timed ? int'(cycle - u_snap.beat_cycle[beat]) : 0;
      u_records.check_strobe(res_dwell_id, res_error, timed, latency);
    end
  end

  // RING READER
  // Software's view of the ring: poll the head, read each new record from
  // memory, hand it to the checker and free its slot.
  bit reader_on = 1'b0;
  bit reader_busy = 1'b0;
  int unsigned reader_delay = 0;  // clocks spent on each record before it is freed
  int unsigned reader_poll = 50;  // clocks between head polls
  longint unsigned ring_first_beat = 0;  // ring base in 16-byte beats
  int unsigned ring_log2 = 0;
  logic [31:0] reader_tail = '0;

  function automatic void check_okay(input string what, input logic [1:0] resp);
    if (resp !== 2'b00) begin
      $display("TB_ERROR %s: response %0d", what, resp);
      u_axil.errors++;
    end
  endfunction

  task automatic read_ring();
    logic [31:0] head;
    logic [1:0] resp;
    logic [AXI_DATA_W-1:0] beat[B];
    logic [AXI_DATA_W-1:0] export_beat[X];
    longint unsigned first_beat;
    int unsigned slot;
    int unsigned dump_beats;
    bit dump_in_order;
    int unsigned errors_before;
    u_axil.read(REG_RING_HEAD, head, resp);
    check_okay("RING_HEAD read", resp);
    while (reader_tail != head && reader_on) begin
      slot    = int'(reader_tail & ((32'd1 << ring_log2) - 1));
      first_beat = ring_first_beat + 64'(slot) * 64'(RECORD_BYTES / 16);
      for (int unsigned i = 0; i < B; i++) beat[i] = u_mem.read_beat(first_beat + 64'(i));
      dump_beats = u_mem.dump_written(slot, dump_in_order);
      errors_before = u_records.errors;
      u_records.check_memory(reader_tail, beat, dump_beats, dump_in_order);

      // export of the same slot
      first_beat = u_mem.export_first_beat(slot);
      for (int unsigned i = 0; i < X; i++) export_beat[i] = u_mem.read_beat(first_beat + 64'(i));
      u_records.check_export(reader_tail, beat[0], export_beat,
                             u_mem.export_holds(slot, reader_tail), u_mem.export_whole(slot),
                             errors_before);

      repeat (reader_delay) @(posedge clk);
      reader_tail++;
      u_mem.free_slot(slot);
      u_axil.write(REG_RING_TAIL, reader_tail, 4'hF, resp);
      check_okay("RING_TAIL write", resp);
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (reader_on) begin
        reader_busy = 1'b1;
        read_ring();
        reader_busy = 1'b0;
        repeat (reader_poll) @(posedge clk);
      end
    end
  end

  // Set the reader's next record and write the same value to RING_TAIL.
  task automatic set_tail(input logic [31:0] tail);
    logic [1:0] resp;
    reader_tail = tail;
    u_axil.write(REG_RING_TAIL, tail, 4'hF, resp);
    check_okay("RING_TAIL write", resp);
  endtask

  task automatic stop_reader();
    reader_on = 1'b0;
    while (reader_busy) @(posedge clk);
  endtask

  task automatic ring_setup(input logic [AXI_ADDR_W-1:0] base, input int unsigned log2,
                            input logic [31:0] tail);
    logic [1:0] resp;
    ring_first_beat = 64'(base[AXI_ADDR_W-1:4]);
    ring_log2 = log2;
    reader_tail = tail;
    u_mem.set_ring(base, log2);
    u_axil.write(REG_RING_BASE_LO, base[31:0], 4'hF, resp);
    check_okay("RING_BASE_LO write", resp);
    u_axil.write(REG_RING_BASE_HI, 32'(base[39:32]), 4'hF, resp);
    check_okay("RING_BASE_HI write", resp);
    u_axil.write(REG_RING_LOG2_SIZE, log2, 4'hF, resp);
    check_okay("RING_LOG2_SIZE write", resp);
    u_axil.write(REG_RING_TAIL, tail, 4'hF, resp);
    check_okay("RING_TAIL write", resp);
  endtask

  // SPECTRUM DUMP
  longint unsigned dump_first_beat = 0;  // dump base in 16-byte beats
  longint unsigned dump_stride = 0;

  task automatic dump_setup(input logic [AXI_ADDR_W-1:0] base, input longint unsigned stride);
    logic [1:0] resp;
    dump_first_beat = 64'(base[AXI_ADDR_W-1:4]);
    dump_stride = stride;
    u_mem.set_dump(base, stride);
    u_axil.write(REG_DUMP_BASE_LO, base[31:0], 4'hF, resp);
    check_okay("DUMP_BASE_LO write", resp);
    u_axil.write(REG_DUMP_BASE_HI, 32'(base[39:32]), 4'hF, resp);
    check_okay("DUMP_BASE_HI write", resp);
    u_axil.write(REG_DUMP_STRIDE, 32'(stride), 4'hF, resp);
    check_okay("DUMP_STRIDE write", resp);
  endtask

  // COVARIANCE EXPORT
  task automatic export_setup(input logic [AXI_ADDR_W-1:0] base, input longint unsigned stride);
    logic [1:0] resp;
    u_mem.set_export(base, stride);
    u_axil.write(REG_EXPORT_BASE_LO, base[31:0], 4'hF, resp);
    check_okay("EXPORT_BASE_LO write", resp);
    u_axil.write(REG_EXPORT_BASE_HI, 32'(base[39:32]), 4'hF, resp);
    check_okay("EXPORT_BASE_HI write", resp);
    u_axil.write(REG_EXPORT_STRIDE, 32'(stride), 4'hF, resp);
    check_okay("EXPORT_STRIDE write", resp);
  endtask

  // Compare the dump of a record with a file of code ranges: the number of
  // codes, then the lowest and highest code of each, in grid order.
  task automatic check_dump(input logic [31:0] seq, input string path);
    int                     handle;
    int unsigned            count;
    int unsigned            wrong;
    logic            [31:0] low;
    logic            [31:0] high;
    logic            [31:0] code;
    logic            [31:0] slot;
    longint unsigned        first_beat;
    handle = $fopen(path, "r");
    if (handle == 0 || $fscanf(handle, "%d", count) != 1) begin
      $display("TB_ERROR cannot read %s", path);
      u_records.errors++;
      return;
    end
    slot = seq & ((32'd1 << ring_log2) - 1);
    first_beat = (dump_first_beat + 64'(slot) * (dump_stride >> 4)) % (64'd1 << (AXI_ADDR_W - 4));
    wrong = 0;
    for (int unsigned i = 0; i < (count + 3) / 4 * 4; i++) begin
      code = u_mem.read_beat(first_beat + 64'(i / 4)) [32*(i%4)+:32];
      if (i < count) void'($fscanf(handle, "%h %h", low, high));
      else begin
        low  = '0;
        high = '0;
      end
      if (code < low || code > high) begin
        if (wrong < 5)
          $display(
              "TB_ERROR dump of seq %0d: code %0d is 0x%08h, expected 0x%08h to 0x%08h",
              seq,
              i,
              code,
              low,
              high
          );
        wrong++;
      end
    end
    $fclose(handle);
    $display("TB_INFO dump of seq %0d: %0d codes, %0d outside their range", seq, count, wrong);
    if (wrong != 0) u_records.errors++;
  endtask

  // Compare the bus-error capture registers with the first error response
  // that the memory model sent.
  task automatic check_bus_error();
    logic [31:0] info;
    if (!u_mem.first_error_seen) begin
      $display("TB_ERROR no error response was sent");
      u_records.errors++;
      return;
    end
    u_axil.read_check(REG_BUS_ERR_ADDR_LO, u_mem.first_error_addr[31:0], '1, 2'b00);
    u_axil.read_check(REG_BUS_ERR_ADDR_HI, 32'(u_mem.first_error_addr[39:32]), '1, 2'b00);
    if (!u_mem.first_error_id_known) begin
      $display("TB_ERROR first error at 0x%010h: the dwell ID was never written",
               u_mem.first_error_addr);
      u_records.errors++;
      return;
    end
    info = {14'd0, u_mem.first_error_resp, u_mem.first_error_id};
    u_axil.read_check(REG_BUS_ERR_INFO, info, '1, 2'b00);
    $display("TB_INFO first error response %0d at 0x%010h, dwell ID %0d (%s burst)",
             u_mem.first_error_resp, u_mem.first_error_addr, u_mem.first_error_id,
             u_mem.kind_name(u_mem.first_error_kind));
  endtask

  // WRITE MASTER ACTIVITY
  // Clocks with a valid on the address or data channel, so that a test can
  // show that no burst was even offered while it held the ring.
  int unsigned aw_clocks = 0;
  int unsigned w_clocks = 0;
  int unsigned aw_mark = 0;
  int unsigned w_mark = 0;
  int unsigned record_mark = 0;

  always @(posedge clk) begin
    if (rst_ni === 1'b1 && m_axi_awvalid === 1'b1) aw_clocks++;
    if (rst_ni === 1'b1 && m_axi_wvalid === 1'b1) w_clocks++;
  end

  task automatic check_bus_quiet();
    if (aw_clocks != aw_mark || w_clocks != w_mark) begin
      $display("TB_ERROR write master active while held: %0d address and %0d data clocks",
               aw_clocks - aw_mark, w_clocks - w_mark);
      u_records.errors++;
    end else begin
      $display("TB_INFO %0d: write master quiet since the mark", cycle);
    end
  endtask

  task automatic check_ring_quiet();
    if (u_mem.record_bursts != record_mark) begin
      $display("TB_ERROR %0d record bursts while the ring was held",
               u_mem.record_bursts - record_mark);
      u_records.errors++;
    end else begin
      $display("TB_INFO %0d: no record burst since the mark", cycle);
    end
  endtask

  // STROBE CLOCKS
  // A window bounds the clock of one strobe against the clock in which a beat
  // of the stream was sampled, or against an earlier strobe. Records that wait
  // together for the record path may be written in any order, so their
  // windows form a group with one exact clock per strobe for each write
  // order, and the group passes when every strobe of one order fits.
  typedef struct {
    int unsigned index;
    bit          after_strobe;
    int unsigned reference;
    int          low;
    int          high;
    int          group;
    int          order;
  } window_t;

  window_t windows[$];

  function automatic bit strobe_offset(input window_t window, output longint offset);
    longint unsigned anchor;
    offset = 0;
    if (!strobe_cycle.exists(window.index)) return 1'b0;
    if (window.after_strobe ? !strobe_cycle.exists(window.reference) :
        !u_snap.beat_cycle.exists(window.reference))
      return 1'b0;
    anchor = window.after_strobe ? strobe_cycle[window.reference] :
        u_snap.beat_cycle[window.reference];
    offset = longint'(strobe_cycle[window.index]) - longint'(anchor);
    return 1'b1;
  endfunction

  task automatic check_strobe_clocks();
    longint offset;
    string  what;
    bit     grouped[int];
    bit     orders[int];
    bit     fits;
    bit     found;
    string  seen;
    foreach (windows[i]) begin
      if (windows[i].group >= 0) begin
        grouped[windows[i].group] = 1'b1;
        continue;
      end
      what = windows[i].after_strobe ? $sformatf("strobe %0d", windows[i].reference) :
          $sformatf("beat %0d", windows[i].reference);
      if (!strobe_offset(windows[i], offset)) begin
        $display("TB_ERROR strobe %0d or %s never seen, expected %0d to %0d clocks apart",
                 windows[i].index, what, windows[i].low, windows[i].high);
        u_records.errors++;
      end else if (offset < windows[i].low || offset > windows[i].high) begin
        $display("TB_ERROR strobe %0d comes %0d clocks after %s, expected %0d to %0d",
                 windows[i].index, offset, what, windows[i].low, windows[i].high);
        u_records.errors++;
      end else begin
        $display("TB_INFO strobe %0d comes %0d clocks after %s", windows[i].index, offset,
                 what);
      end
    end

    // groups of write orders
    foreach (grouped[group]) begin
      orders.delete();
      foreach (windows[i]) if (windows[i].group == group) orders[windows[i].order] = 1'b1;
      found = 1'b0;
      foreach (orders[order]) begin
        fits = 1'b1;
        foreach (windows[i])
          if (windows[i].group == group && windows[i].order == order)
            if (!strobe_offset(windows[i], offset) || offset != windows[i].low) fits = 1'b0;
        if (fits && !found) begin
          found = 1'b1;
          $display("TB_INFO strobes of group %0d come in the clocks of write order %0d", group,
                   order);
        end
      end
      seen = "";
      foreach (windows[i])
        if (windows[i].group == group && windows[i].order == 0)
          seen = {seen, strobe_offset(windows[i], offset) ?
                  $sformatf(" strobe %0d at beat %0d + %0d (order 0: %0d)", windows[i].index,
                            windows[i].reference, offset, windows[i].low) :
                  $sformatf(" strobe %0d never seen", windows[i].index)};
      if (!found) begin
        $display("TB_ERROR strobes of group %0d fit no write order:%s", group, seen);
        u_records.errors++;
      end else begin
        $display("TB_INFO group %0d:%s", group, seen);
      end
    end
  endtask

  // TIMED WRITES
  // A register write with its address and data handshakes at given offsets
  // from the clock in which a beat is sampled. The beat's clock is predicted
  // from the launch of its stream and checked once the beat has come, so a
  // write that missed its clocks fails the test instead of testing another
  // offset.
  longint unsigned stream_cycle = 0;  // clock of the last stream launch

  task automatic write_at(input string what, input logic [11:0] address, input logic [31:0] data,
                          input int unsigned line, input int unsigned rel, input int aw_offset,
                          input int w_offset, input logic [1:0] expected_resp = 2'b00);
    longint unsigned beat;
    longint unsigned now;
    longint          aw_wait;
    longint          w_wait;
    int unsigned     aw_at;
    int unsigned     w_at;
    int unsigned     waited;
    longint          lead;
    logic [1:0]      resp;
    beat = stream_cycle + rel;
    now = cycle;
    aw_wait = longint'(beat) + aw_offset - longint'(now) - 1;
    w_wait = longint'(beat) + w_offset - longint'(now) - 1;
    if (aw_wait < 0 || w_wait < 0) begin
      $display("TB_ERROR %s at beat %0d: clock %0d has passed", what, line,
               aw_wait < w_wait ? aw_offset : w_offset);
      u_records.errors++;
      return;
    end

    // The bus model gives up on a timed write after a bounded wait, so a
    // write far ahead idles here until shortly before its first handshake.
    lead = aw_wait < w_wait ? aw_wait : w_wait;
    if (lead > TIMED_LEAD) begin
      repeat (lead - TIMED_LEAD) @(posedge clk);
      now = cycle;
      aw_wait = longint'(beat) + aw_offset - longint'(now) - 1;
      w_wait = longint'(beat) + w_offset - longint'(now) - 1;
    end
    u_axil.write_timed(address, data, int'(aw_wait), int'(w_wait), aw_at, w_at, resp);
    if (resp !== expected_resp) begin
      $display("TB_ERROR %s write: response %0d, expected %0d", what, resp, expected_resp);
      u_axil.errors++;
    end
    waited = 0;
    while (!u_snap.beat_cycle.exists(line) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!u_snap.beat_cycle.exists(line) || u_snap.beat_cycle[line] != beat) begin
      $display("TB_ERROR %s at beat %0d: the beat came in clock %0d, not %0d", what, line,
               u_snap.beat_cycle.exists(line) ? u_snap.beat_cycle[line] : 0, beat);
      u_records.errors++;
    end else if (longint'(now + aw_at) != longint'(beat) + aw_offset ||
                 longint'(now + w_at) != longint'(beat) + w_offset) begin
      $display("TB_ERROR %s at beat %0d: handshakes %0d and %0d clocks after it, not %0d and %0d",
               what, line, longint'(now + aw_at) - longint'(beat),
               longint'(now + w_at) - longint'(beat), aw_offset, w_offset);
      u_records.errors++;
    end else begin
      $display("TB_INFO %s at beat %0d: address %0d, data %0d clocks after it", what, line,
               aw_offset, w_offset);
    end
  endtask

  // A register read with its address handshake at an offset from the clock in
  // which a beat is sampled, checked as write_at checks its handshakes.
  task automatic read_at(input logic [11:0] address, input logic [31:0] expected,
                         input logic [31:0] mask, input logic [1:0] expected_resp,
                         input int unsigned line, input int unsigned rel, input int ar_offset);
    longint unsigned beat;
    longint unsigned now;
    longint          ar_wait;
    int unsigned     ar_at;
    int unsigned     waited;
    logic [31:0]     data;
    logic [1:0]      resp;
    beat = stream_cycle + rel;
    now = cycle;
    ar_wait = longint'(beat) + ar_offset - longint'(now) - 1;
    if (ar_wait < 0) begin
      $display("TB_ERROR read 0x%03h at beat %0d: clock %0d has passed", address, line,
               ar_offset);
      u_records.errors++;
      return;
    end
    if (ar_wait > TIMED_LEAD) begin
      repeat (ar_wait - TIMED_LEAD) @(posedge clk);
      now = cycle;
      ar_wait = longint'(beat) + ar_offset - longint'(now) - 1;
    end
    u_axil.read_timed(address, int'(ar_wait), ar_at, data, resp);
    if (resp !== expected_resp) begin
      $display("TB_ERROR read 0x%03h at beat %0d: response %0d, expected %0d", address, line,
               resp, expected_resp);
      u_axil.errors++;
    end else if (((data ^ expected) & mask) !== 32'h0) begin
      $display("TB_ERROR read 0x%03h at beat %0d: 0x%08h, expected 0x%08h under mask 0x%08h",
               address, line, data, expected, mask);
      u_axil.errors++;
    end
    waited = 0;
    while (!u_snap.beat_cycle.exists(line) && waited < WAIT_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!u_snap.beat_cycle.exists(line) || u_snap.beat_cycle[line] != beat) begin
      $display("TB_ERROR read 0x%03h at beat %0d: the beat came in clock %0d, not %0d", address,
               line, u_snap.beat_cycle.exists(line) ? u_snap.beat_cycle[line] : 0, beat);
      u_records.errors++;
    end else if (longint'(now + ar_at) != longint'(beat) + ar_offset) begin
      $display("TB_ERROR read 0x%03h at beat %0d: handshake %0d clocks after it, not %0d",
               address, line, longint'(now + ar_at) - longint'(beat), ar_offset);
      u_records.errors++;
    end else begin
      $display("TB_INFO read 0x%03h at beat %0d: address %0d clocks after it", address, line,
               ar_offset);
    end
  endtask

  // RESET
  task automatic apply_reset(input int unsigned clocks, input bit scramble);
    stop_reader();
    u_axil.acquire();
    u_snap.stop();
    windows.delete();
    @(posedge clk);
    rst_ni <= 1'b0;
    u_axil.idle();
    // Clear the memory model and the record checker only once the block is in
    // reset, because a burst accepted before it may still send data, and a
    // record may still commit, until then.
    @(posedge clk);
    u_mem.clear();
    u_records.restart();
    strobe_cycle.delete();
    if (scramble && clocks > 2) begin
      // Random values on every input from the second clock of reset on, and
      // idle inputs in its last clock.
      fork
        u_snap.scramble(clocks - 2);
        u_axil.scramble(clocks - 2);
      join
      @(posedge clk);
    end else begin
      repeat (clocks > 0 ? clocks - 1 : 0) @(posedge clk);
    end
    // The bus is already idle here. Idling it again in this clock would put two
    // nonblocking writes on one valid, which one simulator does not order.
    rst_ni <= 1'b1;
    u_snap.restart();
    u_axil.release_bus();
  endtask

  // INTERPRETER STATE
  string work = ".";
  int unsigned commands = 0;
  string current_op = "";
  bit trace = 1'b0;  // print every command with its clock

  // WATCHDOG
  initial begin
    forever begin
      @(posedge clk);
      if (cycle > cycle_limit) begin
        $display("TB_ERROR watchdog: no end after %0d clocks, in command %0d (%s)", cycle,
                 commands, current_op);
        $display("TB_INFO %0d strobes, %0d records checked, %0d bursts written, %0d beats",
                 u_records.strobes_seen, u_records.records_checked, u_mem.bursts_done,
                 u_snap.beats_driven);
        $display("TEST FAILED");
        $fatal(1, "watchdog");
      end
    end
  end

  // COMMAND INTERPRETER
  function automatic int unsigned total_errors();
    return u_axil.errors + u_mem.errors + u_snap.errors + u_records.errors;
  endfunction

  task automatic wait_for(input string what, input int unsigned target);
    int unsigned waited;
    waited = 0;
    forever begin
      if (what == "records" && u_records.records_checked >= target) break;
      if (what == "strobes" && u_records.strobes_seen >= target) break;
      if (what == "stream" && !u_snap.playing) break;
      if (waited >= WAIT_LIMIT) begin
        $display("TB_ERROR waited %0d clocks for %s to reach %0d", waited, what, target);
        u_records.errors++;
        break;
      end
      @(posedge clk);
      waited++;
    end
  endtask

  task automatic run_script(input string path);
    int                 handle;
    string              op;
    logic        [39:0] address;
    logic        [31:0] data;
    logic        [31:0] mask;
    logic        [31:0] value;
    logic        [ 3:0] strobes;
    logic        [ 1:0] resp;
    logic        [ 1:0] exp_resp;
    int unsigned        count;
    int unsigned        arg;
    int                 offset;
    int                 second;
    string              name;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TB_ERROR cannot open %s", path);
      u_records.errors++;
      return;
    end
    forever begin
      if ($fscanf(handle, "%s", op) != 1) break;
      commands++;
      current_op = op;
      if (trace) $display("TB_CMD %0d: %s", cycle, op);
      case (op)
        "wr": begin
          void'($fscanf(handle, "%h %h", address, data));
          u_axil.write(address[11:0], data, 4'hF, resp);
          if (resp !== 2'b00) begin
            $display("TB_ERROR write 0x%03h: response %0d", address[11:0], resp);
            u_axil.errors++;
          end
        end
        "wrx": begin
          void'($fscanf(handle, "%h %h %h %h", address, data, strobes, exp_resp));
          u_axil.write(address[11:0], data, strobes, resp);
          if (resp !== exp_resp) begin
            $display("TB_ERROR write 0x%03h: response %0d, expected %0d", address[11:0], resp,
                     exp_resp);
            u_axil.errors++;
          end
        end
        "rd": begin
          void'($fscanf(handle, "%h %h %h", address, data, mask));
          u_axil.read_check(address[11:0], data, mask, 2'b00);
        end
        "rdx": begin
          void'($fscanf(handle, "%h %h %h %h", address, data, mask, exp_resp));
          u_axil.read_check(address[11:0], data, mask, exp_resp);
        end
        "poll": begin
          longint unsigned deadline;
          void'($fscanf(handle, "%h %h %h %d", address, data, mask, count));
          deadline = cycle + 64'(count);
          do begin
            u_axil.read(address[11:0], value, resp);
          end while (((value & mask) !== (data & mask) || resp !== 2'b00) && cycle < deadline);
          if ((value & mask) !== (data & mask) || resp !== 2'b00) begin
            $display("TB_ERROR poll 0x%03h: 0x%08h, response %0d after %0d clocks, expected 0x%08h",
                     address[11:0], value & mask, resp, count, data & mask);
            u_axil.errors++;
          end
        end
        "rdp": begin
          void'($fscanf(handle, "%h", address));
          u_axil.read(address[11:0], value, resp);
          $display("TB_INFO register 0x%03h = 0x%08h (response %0d)", address[11:0], value, resp);
        end
        "jitter": void'($fscanf(handle, "%d", u_axil.jitter));
        "ring": begin
          void'($fscanf(handle, "%h %d %h", address, arg, data));
          ring_setup(address, arg, data);
        end
        "dump": begin
          void'($fscanf(handle, "%h %h", address, data));
          dump_setup(address, 64'(data));
        end
        "export": begin
          void'($fscanf(handle, "%h %h", address, data));
          export_setup(address, 64'(data));
        end
        "exports": begin
          void'($fscanf(handle, "%s", name));
          u_records.load_exports({work, "/", name});
        end
        "export_count": begin
          void'($fscanf(handle, "%d", count));
          u_records.check_export_count(count);
        end
        "check_dump": begin
          void'($fscanf(handle, "%h %s", data, name));
          check_dump(data, {work, "/", name});
        end
        "tail": begin
          void'($fscanf(handle, "%h", data));
          set_tail(data);
        end
        "bus_mark": begin
          aw_mark     = aw_clocks;
          w_mark      = w_clocks;
          record_mark = u_mem.record_bursts;
        end
        "bus_quiet": check_bus_quiet();
        "ring_quiet": check_ring_quiet();
        "reader": void'($fscanf(handle, "%d %d %d", reader_on, reader_delay, reader_poll));
        "stream": begin
          void'($fscanf(handle, "%s", name));
          stream_cycle = cycle;
          fork
            u_snap.play({work, "/", name});
          join_none
          // let the source start before the next command
          @(posedge clk);
          while (!u_snap.playing) @(posedge clk);
        end
        "wait_stream": wait_for("stream", 0);
        "wait": begin
          void'($fscanf(handle, "%d", count));
          repeat (count) @(posedge clk);
        end
        "wait_records": begin
          void'($fscanf(handle, "%d", count));
          wait_for("records", count);
        end
        "wait_strobes": begin
          void'($fscanf(handle, "%d", count));
          wait_for("strobes", count);
        end
        "pps_beat": begin
          void'($fscanf(handle, "%d %d", arg, offset));
          u_snap.schedule_pps(arg, offset);
        end
        "pps": u_snap.pulse_after(0);
        "reset": begin
          void'($fscanf(handle, "%d %d", count, arg));
          apply_reset(count, arg != 0);
        end
        "bp": void'($fscanf(handle, "%d %d %d", u_mem.aw_stall, u_mem.w_stall, u_mem.b_stall));
        "check_bus_error": check_bus_error();
        "err": begin
          void'($fscanf(handle, "%d %h", arg, resp));
          u_mem.error_of[arg] = resp;
        end
        "err_addr": begin
          void'($fscanf(handle, "%h %h", address, resp));
          u_mem.error_at[64'(address)] = resp;
        end
        "blat": void'($fscanf(handle, "%d", u_mem.b_latency));
        "expect": begin
          void'($fscanf(handle, "%s", name));
          u_records.load({work, "/", name});
        end
        "irq": begin
          void'($fscanf(handle, "%d", arg));
          @(posedge clk);
          if (irq !== 1'(arg)) begin
            $display("TB_ERROR irq_o is %b, expected %0d", irq, arg);
            u_records.errors++;
          end
        end
        "latency": begin
          u_axil.read(REG_LATENCY, value, resp);
          if (!u_records.have_latency) begin
            $display("TB_ERROR LATENCY reads %0d, no result latency was measured", value);
            u_records.errors++;
          end else if (value != u_records.last_latency) begin
            $display("TB_ERROR LATENCY reads %0d, measured %0d", value, u_records.last_latency);
            u_records.errors++;
          end else begin
            $display("TB_INFO LATENCY register %0d clocks", value);
          end
        end
        "commit_at": begin
          void'($fscanf(handle, "%d %d %d %d", arg, count, offset, second));
          write_at("commit", REG_CFG_COMMIT, 32'd1, arg, count, offset, second);
        end
        "wr_at": begin
          void'($fscanf(handle, "%d %d %d %d %h %h %h", arg, count, offset, second, address, data,
                        exp_resp));
          write_at($sformatf("0x%03h", address[11:0]), address[11:0], data, arg, count, offset,
                   second, exp_resp);
        end
        "rd_at": begin
          void'($fscanf(handle, "%d %d %d %h %h %h %h", arg, count, offset, address, data, mask,
                        exp_resp));
          read_at(address[11:0], data, mask, exp_resp, arg, count, offset);
        end
        "tail_at": begin
          void'($fscanf(handle, "%d %d %d %h", arg, count, offset, data));
          write_at("tail", REG_RING_TAIL, data, arg, count, offset, offset);
        end
        "strobe_at": begin
          window_t window;
          void'($fscanf(handle, "%d %s %d %d %d", window.index, name, window.reference,
                        window.low, window.high));
          window.after_strobe = name == "strobe";
          window.group = -1;
          window.order = 0;
          windows.push_back(window);
        end
        "strobe_order": begin
          window_t window;
          void'($fscanf(handle, "%d %d %d %d %d", window.index, window.reference, window.low,
                        window.group, window.order));
          window.after_strobe = 1'b0;
          window.high = window.low;
          windows.push_back(window);
        end
        "strobe_clocks": check_strobe_clocks();
        "limit": void'($fscanf(handle, "%d", cycle_limit));
        "misses": void'($fscanf(handle, "%d", u_records.miss_limit));
        "note": begin
          void'($fscanf(handle, "%s", name));
          $display("TB_INFO %0d: %s", cycle, name);
        end
        "fail": begin
          void'($fscanf(handle, "%s", name));
          $display("TB_ERROR %s", name);
          u_records.errors++;
        end
        "end": break;
        default: begin
          $display("TB_ERROR unknown command %s", op);
          u_records.errors++;
          break;
        end
      endcase
      if (total_errors() > 20) begin
        $display("TB_ERROR too many errors, stopping");
        break;
      end
    end
    $fclose(handle);
  endtask

  initial begin
    int unsigned reset_clocks;
    if (!$value$plusargs("work=%s", work)) work = ".";
    trace = $test$plusargs("trace");
    reset_clocks = 5 + $urandom % 20;
    rst_ni = 1'b0;
    if ($test$plusargs("scramble_reset")) begin
      @(posedge clk);
      fork
        u_snap.scramble(reset_clocks);
        u_axil.scramble(reset_clocks);
      join
      @(posedge clk);
    end else begin
      repeat (reset_clocks) @(posedge clk);
    end
    rst_ni <= 1'b1;
    u_records.open_records({work, "/records.txt"});
    run_script({work, "/script.txt"});
    stop_reader();
    u_records.report();
    $display("TB_INFO %0d commands, %0d records checked, %0d strobes, %0d clocks", commands,
             u_records.records_checked, u_records.strobes_seen, cycle);
    $display("TB_INFO memory: %0d bursts, at most %0d outstanding", u_mem.bursts_accepted,
             u_mem.max_outstanding);
    if (total_errors() == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", total_errors());
      $fatal(1, "test failed");
    end
    $finish;
  end

endmodule
