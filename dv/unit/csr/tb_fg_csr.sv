// Register block testbench: map, access types, strobes, collisions, sets.

// The checks keep their own state in blocking variables at the clock edge,
// and only the signals that drive the unit use nonblocking assignments.
/* verilator lint_off BLKSEQ */

module tb_fg_csr
  import fg_pkg::*;
#(
  parameter int unsigned N                     = 16,
  parameter int unsigned M_MAX                 = 6,
  parameter int unsigned RECENTRE_ALONG_RESET  = 63,
  parameter int unsigned RECENTRE_ACROSS_RESET = 7
);

  localparam int unsigned K = N / 2;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  typedef enum int {
    ACCESS_RW,
    ACCESS_RO,
    ACCESS_W1C,
    ACCESS_RC,
    ACCESS_SPECIAL
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // writable bits of RW registers
    string           name;
  } reg_t;

  // CLOCK AND RESET
  logic clk;
  logic rst_n;
  logic [31:0] cycle;
  int failures;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // CYCLE WATCHDOG
  // A hang is a failure. The limit is far above the longest case.
  longint unsigned watchdog_clocks;
  longint unsigned watchdog_limit;

  initial begin
    watchdog_clocks = 0;
    watchdog_limit  = 64'd40_000_000;
    void'($value$plusargs("watchdog=%d", watchdog_limit));
  end

  always @(posedge clk) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > watchdog_limit) begin
      $error("watchdog: no end after %0d clocks", watchdog_clocks);
      $display("TEST FAILED");
      $finish;
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // INTERFACES AND DUT
  fg_axil_if axil ();
  fg_push_if push ();
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_stat_if stat ();
  fg_couple_if couple_port ();
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) coupled ();
  logic irq;

  fg_csr #(
      .N                    (N),
      .M_MAX                (M_MAX),
      .RECENTRE_ALONG_RESET (RECENTRE_ALONG_RESET),
      .RECENTRE_ACROSS_RESET(RECENTRE_ACROSS_RESET)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axil     (axil),
      .push     (push),
      .time_port(time_port),
      .cfg      (cfg),
      .couple   (couple_port),
      .stat     (stat),
      .irq_o    (irq)
  );

  fg_couple #(
      .N(N)
  ) u_couple (
      .clk_i (clk),
      .rst_ni(rst_n),
      .beat  (beat),
      .cal   (coupled),
      .port  (couple_port)
  );

  fg_axil_master bfm (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .awvalid(axil.awvalid),
      .awready(axil.awready),
      .awaddr (axil.awaddr),
      .wvalid (axil.wvalid),
      .wready (axil.wready),
      .wdata  (axil.wdata),
      .wstrb  (axil.wstrb),
      .bvalid (axil.bvalid),
      .bready (axil.bready),
      .bresp  (axil.bresp),
      .arvalid(axil.arvalid),
      .arready(axil.arready),
      .araddr (axil.araddr),
      .rvalid (axil.rvalid),
      .rready (axil.rready),
      .rdata  (axil.rdata),
      .rresp  (axil.rresp)
  );

  // MODELS OF THE OTHER UNITS
  // Status inputs are driven by the test, and the dwell queue answers each
  // push in the next clock with the response the test selects.
  localparam int unsigned EVENTS = 8;
  logic [EVENTS-1:0] event_manual;  // indexed by event_e
  logic [EVENTS-1:0] event_auto;
  logic [EVENTS-1:0] events;
  logic late_event;
  logic profile_event;
  logic [4:0] late_count;
  logic rate_drop;
  logic overrun_event;
  logic commit;
  logic latency_valid;
  logic [31:0] latency;
  logic [SEQ_W-1:0] ring_head;
  logic bus_error;
  logic [1:0] bus_resp;
  logic [AXI_ADDR_W-1:0] bus_addr;
  logic [ID_W-1:0] bus_id;
  logic apply_manual;
  logic apply_auto;
  logic [SEQ_W-1:0] start_seq;
  logic armed;
  logic [TIME_W-1:0] time_base;
  push_resp_e next_push_resp;
  logic [SEQ_W-1:0] next_push_seq;
  desc_t pushed_desc;
  int pushes;
  int arms;
  int disarms;

  assign stat.dwell_active = 1'b0;
  assign stat.late_event = late_event;
  assign stat.late_count = late_count;
  assign stat.profile_event = profile_event;
  assign stat.rate_drop = rate_drop;
  assign stat.stage_a_busy = 1'b1;
  assign stat.stage_b_busy = 1'b0;
  assign stat.overrun_event = overrun_event;
  assign stat.commit = commit;
  assign stat.latency = latency;
  assign stat.latency_valid = latency_valid;
  assign stat.ring_head = ring_head;
  assign stat.ring_issue = 32'h0000_0ABC;
  assign stat.slots_free = 6'd32;
  assign stat.bus_error = bus_error;
  assign stat.bus_resp = bus_resp;
  assign stat.bus_addr = bus_addr;
  assign stat.bus_id = bus_id;
  assign cfg.apply = apply_manual || apply_auto;
  assign cfg.start_seq = start_seq;
  assign time_port.armed = armed;
  assign time_port.now = time_base + TIME_W'(cycle);
  assign push.level = 5'd3;

  always @(posedge clk) begin
    push.resp_valid <= 1'b0;
    if (!rst_n) begin
      armed <= 1'b0;
      pushes = 0;
      arms = 0;
      disarms = 0;
    end else begin
      if (push.valid) begin
        push.resp_valid <= 1'b1;
        push.resp <= next_push_resp;
        push.resp_seq <= next_push_seq;
        pushed_desc = push.desc;
        pushes++;
      end
      if (time_port.arm) begin
        armed <= 1'b1;
        arms++;
      end
      if (time_port.disarm) begin
        armed <= 1'b0;
        disarms++;
      end
    end
  end

  // CALIBRATED BEATS
  // As in ingest, the beat of a start that applies an armed commit reaches
  // the coupling correction CAL_LATENCY clocks later with its load mark.
  // With hold_load set the mark waits for release_load instead.
  logic [CAL_LATENCY-1:0] claim_q;
  bit hold_load;
  bit load_waiting;
  bit load_release;
  int couple_writes;  // write pulses to the coupling correction
  int couple_loads;
  logic [31:0] loaded_cycle;
  logic [31:0] handshake_cycle;  // clock of the last write's address and data handshake

  always @(posedge clk) begin
    beat.valid <= 1'b0;
    beat.load <= 1'b0;
    if (!rst_n) begin
      claim_q <= '0;
      load_waiting = 1'b0;
      couple_writes = 0;
      couple_loads = 0;
    end else begin
      claim_q <= {claim_q[CAL_LATENCY-2:0], cfg.apply && cfg.set_armed};
      if (claim_q[CAL_LATENCY-1]) begin
        load_waiting = 1'b1;
      end
      if (load_waiting && (!hold_load || load_release)) begin
        beat.valid <= 1'b1;
        beat.load <= 1'b1;
        load_waiting = 1'b0;
        load_release = 1'b0;
      end
      if (couple_port.write) couple_writes++;
      if (couple_port.loaded) begin
        couple_loads++;
        loaded_cycle = cycle;
      end
      if (axil.awvalid && axil.awready && axil.wvalid && axil.wready) begin
        handshake_cycle = cycle;
      end
    end
  end

  assign beat.re = '0;
  assign beat.im = '0;
  assign beat.saturated = 1'b0;

  // PENDING TIME AFTER A WRITE
  // With pps_watch set, the pending time is compared with the data of a
  // PPS_TIME_LO write in the second clock after its handshake, the first
  // clock in which a pps_i pulse must load the new value.
  bit pps_watch = 1'b0;
  int pps_watch_seen;
  int pps_watch_wait;
  logic [31:0] pps_watch_data;

  always @(posedge clk) begin
    if (!rst_n) begin
      pps_watch_seen = 0;
      pps_watch_wait = 0;
    end else begin
      if (pps_watch_wait > 0) begin
        pps_watch_wait--;
        if (pps_watch_wait == 0) begin
          pps_watch_seen++;
          if (time_port.pending[31:0] !== pps_watch_data) begin
            fail($sformatf("pending time %h in the second clock after the write of %h",
                           time_port.pending[31:0], pps_watch_data));
          end
        end
      end
      if (pps_watch && axil.awvalid && axil.awready && axil.wvalid && axil.wready
          && axil.awaddr[11:2] == 10'(12'h058 >> 2) && axil.wstrb == 4'hF) begin
        pps_watch_wait = 2;
        pps_watch_data = axil.wdata;
      end
    end
  end

  task automatic release_load();
    load_release = 1'b1;
    wait (!load_release);
  endtask

  task automatic fail(input string message);
    $display("ERROR %0d: %s", cycle, message);
    failures++;
  endtask

  // REGISTER TABLE
  // Written from the register map of the interface specification.
  reg_t regs[$];

  function automatic void add(input logic [11:0] addr, input access_e access,
                              input logic [31:0] reset, input logic [31:0] mask, input string name);
    reg_t entry;
    entry.addr   = addr;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    entry.name   = name;
    regs.push_back(entry);
  endfunction

  localparam logic [31:0] RECENTRE_RESET_WORD = {
    9'd0, 7'(RECENTRE_ACROSS_RESET), 9'd0, 7'(RECENTRE_ALONG_RESET)
  };

  function automatic void build_table();
    regs.delete();
    add(12'h000, ACCESS_RO, {16'h4647, 4'd0, 4'(M_MAX), 8'(N)}, 0, "BUILD");
    add(12'h004, ACCESS_RW, 0, 32'h1, "CTRL");
    add(12'h008, ACCESS_RO, 32'h2, 0, "STATUS");
    add(12'h00C, ACCESS_W1C, 0, 32'hFF, "ERROR");
    add(12'h010, ACCESS_W1C, 0, 32'h7F, "IRQ_STATUS");
    add(12'h014, ACCESS_RW, 0, 32'h7F, "IRQ_ENABLE");
    add(12'h018, ACCESS_RO, 0, 0, "LATENCY");
    add(12'h020, ACCESS_RW, 0, 32'hFFFF_FFFF, "DESC_START_LO");
    add(12'h024, ACCESS_RW, 0, 32'hFFFF_FFFF, "DESC_START_HI");
    add(12'h028, ACCESS_RW, 0, 32'h1_FFFF, "DESC_SNAPSHOTS");
    add(12'h02C, ACCESS_RW, 0, 32'h1FF, "DESC_DECIM");
    add(12'h030, ACCESS_RW, 0, 32'hFFFF, "DESC_RHO");
    add(12'h034, ACCESS_RW, 0, 32'h7_0F73, "DESC_MODE");
    add(12'h038, ACCESS_RW, 0, 32'hFFFF, "DESC_ID");
    add(12'h03C, ACCESS_SPECIAL, 0, 0, "DESC_PUSH");
    add(12'h040, ACCESS_RO, 0, 0, "PUSH_SEQ");
    add(12'h044, ACCESS_RO, 32'h0020_0003, 0, "LEVELS");
    add(12'h050, ACCESS_SPECIAL, 0, 0, "TIME_LO");
    add(12'h054, ACCESS_SPECIAL, 0, 0, "TIME_HI");
    add(12'h058, ACCESS_RW, 0, 32'hFFFF_FFFF, "PPS_TIME_LO");
    add(12'h05C, ACCESS_RW, 0, 32'hFFFF_FFFF, "PPS_TIME_HI");
    add(12'h060, ACCESS_SPECIAL, 0, 0, "PPS_ARM");
    add(12'h070, ACCESS_RW, 32'h400, 32'hFFFF, "AUTO_THRESH");
    add(12'h074, ACCESS_RW, 32'h1_0000, 32'hFFFF_FFFF, "NOISE_FLOOR");
    add(12'h078, ACCESS_RW, 1, 32'hFFFF_FFFF, "SIGNAL_FLOOR");
    add(12'h07C, ACCESS_RW, 0, 32'hFFFF, "DEAD_FLOOR");
    add(12'h080, ACCESS_RW, 32'h9800_0000, 32'hFFFF_FFFF, "DEPTH_THRESH");
    add(12'h084, ACCESS_RW, 0, 32'h1, "COUNT_RULE");
    add(12'h08C, ACCESS_RW, 24, 32'h3F, "MERGE_SEP");
    add(12'h088, ACCESS_SPECIAL, 0, 0, "CFG_COMMIT");
    add(12'h090, ACCESS_RW, 0, 32'hFFFF_FF00, "RING_BASE_LO");
    add(12'h094, ACCESS_RW, 0, 32'hFF, "RING_BASE_HI");
    add(12'h098, ACCESS_RW, 0, 32'h1F, "RING_LOG2_SIZE");
    add(12'h09C, ACCESS_RO, 0, 0, "RING_HEAD");
    add(12'h0A0, ACCESS_RW, 0, 32'hFFFF_FFFF, "RING_TAIL");
    add(12'h0A4, ACCESS_RO, 32'hABC, 0, "RING_ISSUE");
    add(12'h0A8, ACCESS_RW, 0, 32'hFFFF_F000, "DUMP_BASE_LO");
    add(12'h0AC, ACCESS_RW, 0, 32'hFF, "DUMP_BASE_HI");
    add(12'h0B0, ACCESS_RW, 0, 32'hFFFF_F000, "DUMP_STRIDE");
    add(12'h0B4, ACCESS_RW, 0, 32'hFFFF_F000, "EXPORT_BASE_LO");
    add(12'h0B8, ACCESS_RW, 0, 32'hFF, "EXPORT_BASE_HI");
    add(12'h0BC, ACCESS_RW, 0, 32'hFFFF_F000, "EXPORT_STRIDE");
    add(12'h0C0, ACCESS_RO, 0, 0, "BUS_ERR_ADDR_LO");
    add(12'h0C4, ACCESS_RO, 0, 0, "BUS_ERR_ADDR_HI");
    add(12'h0C8, ACCESS_RO, 0, 0, "BUS_ERR_INFO");
    add(12'h0D0, ACCESS_RC, 0, 0, "CNT_PUSH_REFUSED");
    add(12'h0D4, ACCESS_RC, 0, 0, "CNT_LATE");
    add(12'h0D8, ACCESS_RC, 0, 0, "CNT_OVERRUN");
    add(12'h0DC, ACCESS_RC, 0, 0, "CNT_RATE_DROP");
    add(12'h0E0, ACCESS_RC, 0, 0, "CNT_RECORDS");
    add(12'h0E4, ACCESS_RC, 0, 0, "CNT_BUS_ERR");
    add(12'h0E8, ACCESS_RC, 0, 0, "CNT_PROFILE");
    add(12'h0EC, ACCESS_RC, 0, 0, "CNT_EXPORT_SKIP");
    add(12'h0F0, ACCESS_RW, 32'h4000, 32'hFFFF, "POL_RATIO");
    add(12'h0F4, ACCESS_RW, 32'd500, 32'hFFFF, "POL_EL_MIN");
    add(12'h0F8, ACCESS_RO, 0, 0, "COUPLE_STATUS");
    add(12'h0FC, ACCESS_RO, 0, 0, "COUPLE_SEQ");
    for (int p = 0; p < 4; p++) begin
      logic [11:0] base;
      base = 12'h100 + 12'(32 * p);
      add(base + 12'h00, ACCESS_RW, 0, 32'hFFFF, $sformatf("AZ_START[%0d]", p));
      add(base + 12'h04, ACCESS_RW, 0, 32'hFFFF, $sformatf("AZ_STEP[%0d]", p));
      add(base + 12'h08, ACCESS_RW, 0, 32'h3FF, $sformatf("AZ_COUNT[%0d]", p));
      add(base + 12'h0C, ACCESS_RW, 0, 32'hFFFF, $sformatf("EL_START[%0d]", p));
      add(base + 12'h10, ACCESS_RW, 0, 32'hFFFF, $sformatf("EL_STEP[%0d]", p));
      add(base + 12'h14, ACCESS_RW, 0, 32'h7F, $sformatf("EL_COUNT[%0d]", p));
      add(base + 12'h18, ACCESS_RW, 0, 32'h7F_FFFF, $sformatf("FINE[%0d]", p));
      add(base + 12'h1C, ACCESS_RW, 0, 32'h7F_FFFF, $sformatf("MID[%0d]", p));
    end
    for (int p = 0; p < 4; p++) begin
      add(12'h180 + 12'(4 * p), ACCESS_RW, RECENTRE_RESET_WORD, 32'h7F_007F,
          $sformatf("RECENTRE[%0d]", p));
    end
    for (int k = 0; k < int'(K); k++) begin
      add(12'h200 + 12'(4 * k), ACCESS_RW, 0, 32'hFFFF, $sformatf("ALPHA[%0d]", k));
    end
    for (int n = 0; n < int'(N); n++) begin
      add(12'h300 + 12'(8 * n), ACCESS_RW, 32'h1_0000, 32'h3_FFFF, $sformatf("CAL_RE[%0d]", n));
      add(12'h304 + 12'(8 * n), ACCESS_RW, 0, 32'h3_FFFF, $sformatf("CAL_IM[%0d]", n));
    end
    for (int m = 0; m < int'(N); m++) begin
      for (int n = 0; n < int'(N); n++) begin
        add(couple_addr(m, n, 0), ACCESS_RW, (m == n) ? 32'h1_0000 : 32'h0, 32'h3_FFFF,
            $sformatf("COUPLE_RE[%0d][%0d]", m, n));
        add(couple_addr(m, n, 1), ACCESS_RW, 0, 32'h3_FFFF, $sformatf("COUPLE_IM[%0d][%0d]", m, n));
      end
    end
  endfunction

  function automatic logic [11:0] couple_addr(input int m, input int n, input bit imag);
    return 12'h800 + 12'(8 * (int'(N) * m + n)) + (imag ? 12'h4 : 12'h0);
  endfunction

  function automatic bit mapped(input logic [11:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ACCESS HELPERS
  task automatic write_check(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strobe = 4'hF, input logic [1:0] expected = OKAY);
    logic [1:0] resp;
    bfm.write_strobe(addr, data, strobe, resp);
    if (resp !== expected) begin
      fail($sformatf("write 0x%03h: response %b, expected %b", addr, resp, expected));
    end
  endtask

  task automatic read_value(input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    bfm.read(addr, data, resp);
    if (resp !== OKAY) begin
      fail($sformatf("read 0x%03h: response %b", addr, resp));
    end
  endtask

  task automatic read_check(input logic [11:0] addr, input logic [31:0] expected,
                            input string what = "");
    logic [31:0] data;
    read_value(addr, data);
    if (data !== expected) begin
      fail($sformatf("read 0x%03h %s: %h, expected %h", addr, what, data, expected));
    end
  endtask

  typedef enum int {
    EVENT_LATE,
    EVENT_OVERRUN,
    EVENT_RATE,
    EVENT_COMMIT,
    EVENT_BUS,
    EVENT_LATENCY,
    EVENT_PROFILE,
    EVENT_EXPORT_SKIP,
    EVENT_NONE
  } event_e;

  event_e event_with_write;

  // Pulses the selected event in the clock in which a write whose address
  // and data were taken together takes effect.
  // A commit train runs while commit_train is set, and the commits from the
  // clock in which a paired write of CNT_RECORDS takes effect are counted.
  bit commit_train;
  bit train_clear_seen;
  int train_after_clear;

  always @(posedge clk) begin
    if (train_clear_seen && events[EVENT_COMMIT]) begin
      train_after_clear++;
    end
    event_auto <= '0;
    if (axil.awvalid && axil.awready && axil.wvalid && axil.wready) begin
      if (event_with_write != EVENT_NONE) begin
        event_auto[event_with_write] <= 1'b1;
      end
      if (commit_train && axil.awaddr == 12'h0E0) begin
        train_clear_seen = 1'b1;
      end
    end
    if (commit_train) begin
      event_auto[EVENT_COMMIT] <= 1'b1;
    end
  end

  assign events = event_manual | event_auto;
  assign late_event = events[EVENT_LATE];
  assign overrun_event = events[EVENT_OVERRUN];
  assign rate_drop = events[EVENT_RATE];
  assign commit = events[EVENT_COMMIT];
  assign bus_error = events[EVENT_BUS];
  assign latency_valid = events[EVENT_LATENCY];
  assign profile_event = events[EVENT_PROFILE];
  assign stat.export_skip = events[EVENT_EXPORT_SKIP];

  task automatic drive_event(input event_e which, input logic value);
    for (int index = 0; index < EVENTS; index++) begin
      if (index == int'(which)) begin
        event_manual[index] <= value;
      end
    end
  endtask

  task automatic pulse(input event_e which, input int clocks = 1);
    @(posedge clk);
    drive_event(which, 1'b1);
    repeat (clocks) @(posedge clk);
    drive_event(which, 1'b0);
  endtask

  // TESTS
  task automatic test_reset_values();
    foreach (regs[i]) begin
      if (regs[i].access != ACCESS_SPECIAL) begin
        read_check(regs[i].addr, regs[i].reset, regs[i].name);
      end
    end
    read_check(12'h03C, 32'h0, "DESC_PUSH");
    read_check(12'h054, 32'h0, "TIME_HI");
    read_check(12'h060, 32'h0, "PPS_ARM");
    read_check(12'h088, 32'h0, "CFG_COMMIT");
  endtask

  task automatic test_access_types();
    foreach (regs[i]) begin
      logic [31:0] data;
      logic [31:0] old_value;
      data = $urandom();
      case (regs[i].access)
        ACCESS_RW: begin
          write_check(regs[i].addr, data);
          read_check(regs[i].addr, data & regs[i].mask, regs[i].name);
          write_check(regs[i].addr, regs[i].reset);
        end
        ACCESS_RO: begin
          read_value(regs[i].addr, old_value);
          write_check(regs[i].addr, data);
          read_check(regs[i].addr, old_value, {regs[i].name, " after a write"});
        end
        ACCESS_RC: begin
          write_check(regs[i].addr, data);
          read_check(regs[i].addr, 32'h0, regs[i].name);
        end
        default: ;
      endcase
    end
  endtask

  task automatic test_unmapped();
    logic [11:0] addr;
    logic [31:0] data;
    logic [1:0] resp;
    int checked;
    checked = 0;
    for (int word = 0; word < 1024; word++) begin
      addr = 12'(4 * word);
      if (!mapped(
              addr
          ) && (word % 3 == 0 || addr < 12'h100 || addr[7:0] < 8'h10 ||
                (addr >= 12'h190 && addr < 12'h1A0) ||
                (addr >= 12'h200 + 12'(4 * K) && addr < 12'h220) ||
                (addr >= 12'h300 + 12'(8 * N) && addr < 12'h380))) begin
        bfm.read(addr, data, resp);
        if (resp !== SLVERR || data !== 32'h0) begin
          fail($sformatf("read of unmapped 0x%03h: %b %h", addr, resp, data));
        end
        write_check(addr, $urandom(), 4'hF, SLVERR);
        checked++;
      end
    end
    $display("unmapped addresses checked: %0d", checked);
  endtask

  task automatic test_strobes();
    logic [11:0] addrs[$];
    addrs = '{12'h020, 12'h0A0, 12'h074, 12'h058, 12'h090, 12'h118, 12'h184, 12'h300, 12'h80C};
    foreach (addrs[i]) begin
      logic [31:0] mask;
      logic [31:0] value;
      logic [31:0] data;
      logic [ 3:0] strobe;
      foreach (regs[j]) begin
        if (regs[j].addr == addrs[i]) begin
          mask = regs[j].mask;
        end
      end
      value = $urandom();
      write_check(addrs[i], value);
      for (int round = 0; round < 6; round++) begin
        data   = $urandom();
        strobe = 4'($urandom_range(0, 15));
        write_check(addrs[i], data, strobe);
        for (int lane = 0; lane < 4; lane++) begin
          if (strobe[lane]) begin
            value[8*lane+:8] = data[8*lane+:8];
          end
        end
        read_check(addrs[i], value & mask, $sformatf("strobe %b", strobe));
      end
    end

    // A write with no strobe changes nothing and pushes nothing.
    write_check(12'h03C, 32'h0, 4'h0);
    repeat (3) @(posedge clk);
    if (pushes != 0) begin
      fail("push on a write with no strobe");
    end
  endtask

  task automatic test_w1c();
    // Every source sets its bits
    pulse(EVENT_LATE);
    pulse(EVENT_OVERRUN);
    pulse(EVENT_RATE);
    bus_resp <= 2'b10;
    bus_addr <= 40'h12_3456_7800;
    bus_id   <= 16'hBEEF;
    pulse(EVENT_BUS);
    pulse(EVENT_PROFILE);
    ring_head <= ring_head + 1;
    repeat (2) @(posedge clk);
    read_check(12'h00C, 32'hF8, "ERROR after events");
    read_check(12'h010, 32'h6F, "IRQ_STATUS after events");

    // Clear a subset, then by byte lane
    write_check(12'h00C, 32'h08);
    read_check(12'h00C, 32'hF0, "ERROR after clearing LATE");
    write_check(12'h00C, 32'hFFFF_FFFF, 4'h2);
    read_check(12'h00C, 32'hF0, "ERROR after a clear in another lane");
    write_check(12'h00C, 32'h80);
    read_check(12'h00C, 32'h70, "ERROR after clearing PROFILE");
    write_check(12'h010, 32'h40);
    read_check(12'h010, 32'h2F, "IRQ_STATUS after clearing PROFILE");
    write_check(12'h00C, 32'hFFFF_FFFF);
    read_check(12'h00C, 32'h0, "ERROR cleared");

    // Set and clear in one clock: the bit stays set
    bfm.order = 0;
    write_check(12'h00C, 32'hFF);
    event_with_write = EVENT_LATE;
    write_check(12'h00C, 32'h08);
    event_with_write = EVENT_NONE;
    read_check(12'h00C, 32'h08, "ERROR.LATE set during its clear");
    event_with_write = EVENT_RATE;
    write_check(12'h010, 32'h20);
    event_with_write = EVENT_NONE;
    read_check(12'h010, 32'h2F, "IRQ_STATUS.RATE set during its clear");
    event_with_write = EVENT_PROFILE;
    write_check(12'h00C, 32'h80);
    event_with_write = EVENT_NONE;
    read_check(12'h00C, 32'hC8, "ERROR.PROFILE set during its clear");
    event_with_write = EVENT_PROFILE;
    write_check(12'h010, 32'h40);
    event_with_write = EVENT_NONE;
    read_check(12'h010, 32'h6F, "IRQ_STATUS.PROFILE set during its clear");
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
    read_check(12'h010, 32'h0, "IRQ_STATUS cleared");
  endtask

  task automatic test_irq();
    write_check(12'h014, 32'h04);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq with no status");
    pulse(EVENT_LATE);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq from a disabled bit");
    pulse(EVENT_OVERRUN);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("no irq from an enabled bit");
    write_check(12'h014, 32'h0);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq after disable");
    write_check(12'h014, 32'h7F);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("no irq after enable");
    write_check(12'h010, 32'h7F);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq after the status was cleared");
    write_check(12'h014, 32'h40);
    pulse(EVENT_PROFILE);
    repeat (3) @(posedge clk);
    if (irq !== 1'b1) fail("no irq from PROFILE");
    write_check(12'h010, 32'h40);
    repeat (3) @(posedge clk);
    if (irq !== 1'b0) fail("irq after PROFILE was cleared");
    write_check(12'h014, 32'h0);
    write_check(12'h00C, 32'hFF);
  endtask

  task automatic test_counters();
    int late_total;
    int saved_order;
    for (int index = 0; index < 8; index++) begin
      write_check(12'h0D0 + 12'(4 * index), 32'h0);
    end
    late_total = 0;
    repeat (5) begin
      int count;
      count = $urandom_range(1, 16);
      late_count <= 5'(count);
      pulse(EVENT_LATE);
      late_total += count;
    end
    pulse(EVENT_OVERRUN, 3);
    pulse(EVENT_RATE, 4);
    pulse(EVENT_COMMIT, 7);
    pulse(EVENT_BUS, 2);
    pulse(EVENT_PROFILE, 5);
    pulse(EVENT_EXPORT_SKIP, 6);
    next_push_resp = PUSH_FULL;
    write_check(12'h03C, 32'h1);
    write_check(12'h03C, 32'h1);
    read_check(12'h0D0, 32'd2, "CNT_PUSH_REFUSED");
    read_check(12'h0D4, 32'(late_total), "CNT_LATE");
    read_check(12'h0D8, 32'd3, "CNT_OVERRUN");
    read_check(12'h0DC, 32'd4, "CNT_RATE_DROP");
    read_check(12'h0E0, 32'd7, "CNT_RECORDS");
    read_check(12'h0E4, 32'd2, "CNT_BUS_ERR");
    read_check(12'h0E8, 32'd5, "CNT_PROFILE");
    read_check(12'h0EC, 32'd6, "CNT_EXPORT_SKIP");
    read_check(12'h0EC, 32'd6, "CNT_EXPORT_SKIP read twice");
    read_check(12'h00C, 32'hF9, "ERROR after counter events");

    // A profile event in the clock of the clear is counted.
    saved_order = bfm.order;
    bfm.order = 0;
    event_with_write = EVENT_PROFILE;
    write_check(12'h0E8, 32'h0);
    event_with_write = EVENT_NONE;
    read_check(12'h0E8, 32'd1, "CNT_PROFILE cleared with an event");
    read_check(12'h0E4, 32'd2, "CNT_BUS_ERR beside a CNT_PROFILE clear");
    event_with_write = EVENT_EXPORT_SKIP;
    write_check(12'h0EC, 32'h0);
    event_with_write = EVENT_NONE;
    read_check(12'h0EC, 32'd1, "CNT_EXPORT_SKIP cleared with an event");
    read_check(12'h0E8, 32'd1, "CNT_PROFILE beside a CNT_EXPORT_SKIP clear");
    write_check(12'h0EC, 32'h0, 4'h4);
    read_check(12'h0EC, 32'd0, "CNT_EXPORT_SKIP cleared by one lane");
    bfm.order = saved_order;

    // Clear while counting: events from the clearing clock on are kept.
    saved_order = bfm.order;
    bfm.order = 0;
    train_clear_seen = 1'b0;
    train_after_clear = 0;
    commit_train = 1'b1;
    repeat (5) @(posedge clk);
    write_check(12'h0E0, 32'h0);
    repeat (8) @(posedge clk);
    commit_train = 1'b0;
    repeat (3) @(posedge clk);
    if (!train_clear_seen || train_after_clear < 8) fail("commit train");
    read_check(12'h0E0, 32'(train_after_clear), "CNT_RECORDS cleared while counting");
    bfm.order = saved_order;
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
  endtask

  task automatic test_push();
    desc_t expected;
    expected.start_time = {$urandom(), $urandom()};
    expected.snapshots = LEN_W'($urandom());
    expected.decim = DECIM_W'($urandom());
    expected.rho = RHO_W'($urandom());
    expected.profile = PROFILE_W'($urandom());
    expected.sources = SRC_W'($urandom());
    expected.sweeps = SWEEP_W'($urandom());
    expected.dump = 1'($urandom());
    expected.cov_export = 1'($urandom());
    expected.track = 1'($urandom());
    expected.dwell_id = ID_W'($urandom());
    write_check(12'h020, expected.start_time[31:0]);
    write_check(12'h024, expected.start_time[63:32]);
    write_check(12'h028, 32'(expected.snapshots));
    write_check(12'h02C, 32'(expected.decim));
    write_check(12'h030, 32'(expected.rho));
    write_check(12'h034, {
                13'd0,
                expected.track,
                expected.cov_export,
                expected.dump,
                4'd0,
                expected.sweeps,
                1'b0,
                expected.sources,
                2'd0,
                expected.profile
                });
    write_check(12'h038, 32'(expected.dwell_id));
    for (int round = 0; round < 8; round++) begin
      int old_value;
      push_resp_e resp;
      resp = push_resp_e'(round % 4);
      next_push_resp = resp;
      next_push_seq = $urandom();
      old_value = pushes;
      write_check(12'h03C, $urandom());
      if (pushes != old_value + 1) fail("push count");
      if (pushed_desc !== expected) fail("pushed descriptor differs from the staging registers");
      read_check(12'h03C, {23'd0, 1'b1, 5'd0, 3'(resp)}, "DESC_PUSH response");
      if (resp == PUSH_OK) begin
        read_check(12'h040, next_push_seq, "PUSH_SEQ");
      end
    end
    read_check(12'h00C, 32'h07, "ERROR after refused pushes");
    read_check(12'h010, 32'h10, "IRQ_STATUS.PUSH");
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
  endtask

  task automatic test_push_data_first();
    // The data of a push taken before its address must leave DESC_ID, which
    // the address held from the previous write still names, unchanged.
    int saved_order;
    int old_value;
    saved_order = bfm.order;
    next_push_resp = PUSH_OK;
    next_push_seq = 32'h0000_0456;
    write_check(12'h038, 32'h0000_1234);
    bfm.order = 2;
    bfm.fixed_gap = 3;
    old_value = pushes;
    write_check(12'h03C, 32'h0000_5A5A);
    if (pushes != old_value + 1) fail("push count after a push with data first");
    if (pushed_desc.dwell_id !== ID_W'(16'h1234)) begin
      fail($sformatf("dwell ID %h pushed with data first, expected 1234", pushed_desc.dwell_id));
    end
    read_check(12'h038, 32'h0000_1234, "DESC_ID after a push with data first");

    // Another register written with data first after DESC_ID
    write_check(12'h038, 32'h0000_4321);
    write_check(12'h020, 32'hFFFF_0F0F);
    bfm.order = saved_order;
    bfm.fixed_gap = -1;
    read_check(12'h038, 32'h0000_4321, "DESC_ID after DESC_START_LO with data first");
    read_check(12'h020, 32'hFFFF_0F0F, "DESC_START_LO with data first");
    read_check(12'h03C, {23'd0, 1'b1, 5'd0, 3'(PUSH_OK)}, "DESC_PUSH after a push with data first");
    read_check(12'h040, 32'h0000_0456, "PUSH_SEQ after a push with data first");
  endtask

  task automatic test_export();
    logic [31:0] base_lo;
    logic [31:0] base_hi;
    logic [31:0] stride;

    // Export base and stride reach the record writer with bits [11:0] clear.
    base_lo = $urandom();
    base_hi = $urandom();
    stride  = $urandom();
    write_check(12'h0B4, base_lo);
    write_check(12'h0B8, base_hi);
    write_check(12'h0BC, stride);
    if (cfg.export_base !== {base_hi[7:0], base_lo[31:12], 12'h000}) begin
      fail($sformatf("cfg.export_base %h", cfg.export_base));
    end
    if (cfg.export_stride !== {stride[31:12], 12'h000}) begin
      fail($sformatf("cfg.export_stride %h", cfg.export_stride));
    end
    read_check(12'h0B4, {base_lo[31:12], 12'h000}, "EXPORT_BASE_LO");
    read_check(12'h0B8, 32'(base_hi[7:0]), "EXPORT_BASE_HI");
    read_check(12'h0BC, {stride[31:12], 12'h000}, "EXPORT_STRIDE");
    read_check(12'h0A8, 32'h0, "DUMP_BASE_LO beside the export base");
    read_check(12'h0B0, 32'h0, "DUMP_STRIDE beside the export stride");
    write_check(12'h0B4, 32'h0);
    write_check(12'h0B8, 32'h0);
    write_check(12'h0BC, 32'h0);

    // DESC_MODE bit 17 alone, then by its own byte lane
    write_check(12'h034, 32'h0002_0000);
    read_check(12'h034, 32'h0002_0000, "DESC_MODE export bit");
    if (push.desc.cov_export !== 1'b1 || push.desc.dump !== 1'b0) fail("descriptor export bit");
    write_check(12'h034, 32'h0001_0000, 4'h3);
    read_check(12'h034, 32'h0002_0000, "DESC_MODE export bit kept by other lanes");
    write_check(12'h034, 32'h0001_0000, 4'h4);
    read_check(12'h034, 32'h0001_0000, "DESC_MODE dump without export");
    if (push.desc.cov_export !== 1'b0 || push.desc.dump !== 1'b1) fail("descriptor dump bit");
    write_check(12'h034, 32'h0);
  endtask

  task automatic test_track();
    // DESC_MODE bit 18 alone, by its own byte lane, and beside the dump bit,
    // which the queue and not the register refuses
    write_check(12'h034, 32'h0004_0000);
    read_check(12'h034, 32'h0004_0000, "DESC_MODE track bit");
    if (push.desc.track !== 1'b1 || push.desc.dump !== 1'b0 || push.desc.cov_export !== 1'b0) begin
      fail("descriptor track bit");
    end
    write_check(12'h034, 32'h0000_0F00, 4'h3);
    read_check(12'h034, 32'h0004_0F00, "DESC_MODE track bit kept by other lanes");
    write_check(12'h034, 32'h0005_0000, 4'h4);
    read_check(12'h034, 32'h0005_0F00, "DESC_MODE track and dump");
    if (push.desc.track !== 1'b1 || push.desc.dump !== 1'b1) fail("descriptor track with dump");
    write_check(12'h034, 32'hFFFB_FFFF, 4'h4);
    read_check(12'h034, 32'h0003_0F00, "DESC_MODE track cleared");
    if (push.desc.track !== 1'b0) fail("descriptor track bit cleared");

    // The queue refuses track with dump as out of range, and takes track alone.
    write_check(12'h0D0, 32'h0);
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
    write_check(12'h034, 32'h0005_0000);
    next_push_resp = PUSH_RANGE;
    write_check(12'h03C, 32'h1);
    if (pushed_desc.track !== 1'b1 || pushed_desc.dump !== 1'b1) fail("track push with dump");
    read_check(12'h03C, {23'd0, 1'b1, 5'd0, 3'(PUSH_RANGE)}, "DESC_PUSH after track with dump");
    read_check(12'h0D0, 32'd1, "CNT_PUSH_REFUSED after track with dump");
    read_check(12'h00C, 32'h04, "ERROR after track with dump");
    read_check(12'h010, 32'h10, "IRQ_STATUS.PUSH after track with dump");
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
    write_check(12'h034, 32'h0004_0000);
    next_push_resp = PUSH_OK;
    next_push_seq = 32'h0000_0123;
    write_check(12'h03C, 32'h1);
    if (pushed_desc.track !== 1'b1 || pushed_desc.dump !== 1'b0) fail("track push alone");
    read_check(12'h03C, {23'd0, 1'b1, 5'd0, 3'(PUSH_OK)}, "DESC_PUSH after track alone");
    read_check(12'h040, 32'h0000_0123, "PUSH_SEQ after track alone");
    read_check(12'h0D0, 32'd1, "CNT_PUSH_REFUSED after track alone");
    read_check(12'h00C, 32'h00, "ERROR after track alone");
    write_check(12'h034, 32'h0);
  endtask

  task automatic test_pps();
    write_check(12'h058, 32'h89AB_CDEF);
    write_check(12'h05C, 32'h0123_4567);
    if (time_port.pending !== 64'h0123_4567_89AB_CDEF) fail("pending time");
    write_check(12'h060, 32'h1);
    repeat (2) @(posedge clk);
    read_check(12'h060, 32'h1, "PPS_ARM armed");
    read_check(12'h008, 32'h0A, "STATUS armed");
    write_check(12'h060, 32'h2);
    repeat (2) @(posedge clk);
    read_check(12'h060, 32'h0, "PPS_ARM disarmed");
    write_check(12'h060, 32'h3);
    repeat (2) @(posedge clk);
    read_check(12'h060, 32'h0, "PPS_ARM after arm and disarm");
    write_check(12'h060, 32'h0);
    if (arms != 1 || disarms != 2) fail($sformatf("%0d arm and %0d disarm pulses", arms, disarms));
  endtask

  task automatic test_pps_data_first();
    // A write of PPS_TIME_LO must show on the pending time in the second
    // clock after its handshake, and data taken before its address must
    // leave PPS_TIME_LO, which the held address still names, unchanged.
    int saved_order;
    saved_order = bfm.order;
    bfm.order = 0;
    pps_watch = 1'b1;
    write_check(12'h058, 32'h0BAD_F00D);
    repeat (2) @(posedge clk);
    pps_watch = 1'b0;
    if (pps_watch_seen != 1) fail("pending time not sampled after a write of PPS_TIME_LO");
    bfm.order = 2;
    bfm.fixed_gap = 3;
    write_check(12'h05C, 32'h0000_0042);
    bfm.order = saved_order;
    bfm.fixed_gap = -1;
    read_check(12'h058, 32'h0BAD_F00D, "PPS_TIME_LO after PPS_TIME_HI with data first");
    read_check(12'h05C, 32'h0000_0042, "PPS_TIME_HI with data first");
    if (time_port.pending !== 64'h0000_0042_0BAD_F00D) begin
      fail($sformatf("pending time %h after a write with data first", time_port.pending));
    end
  endtask

  task automatic test_time();
    // The low half wraps near the clock of each TIME_LO read, so halves
    // taken in different clocks would be off by 2^32.
    logic [31:0] low;
    logic [31:0] high;
    logic [TIME_W-1:0] seen;
    logic [TIME_W-1:0] first;
    logic [TIME_W-1:0] last;
    for (int trial = 0; trial < 16; trial++) begin
      @(posedge clk);
      time_base = 64'h0000_0004_FFFF_FFFF - TIME_W'(cycle) - TIME_W'(trial % 8);
      first = time_base + TIME_W'(cycle);
      read_value(12'h050, low);
      read_value(12'h054, high);
      last = time_base + TIME_W'(cycle);
      seen = {high, low};
      if (seen < first || seen > last) begin
        fail($sformatf("time read %h outside %h to %h", seen, first, last));
      end
    end
  endtask

  task automatic test_latency_and_bus();
    latency <= 32'd29980;
    pulse(EVENT_LATENCY);
    latency <= 32'd1;
    repeat (2) @(posedge clk);
    read_check(12'h018, 32'd29980, "LATENCY");

    write_check(12'h00C, 32'hFF);
    bus_resp <= 2'b11;
    bus_addr <= 40'hAB_CDEF_0100;
    bus_id   <= 16'h1234;
    pulse(EVENT_BUS);
    bus_resp <= 2'b10;
    bus_addr <= 40'h11_2222_3300;
    bus_id   <= 16'h5678;
    pulse(EVENT_BUS);
    read_check(12'h0C0, 32'hCDEF_0100, "BUS_ERR_ADDR_LO");
    read_check(12'h0C4, 32'h0000_00AB, "BUS_ERR_ADDR_HI");
    read_check(12'h0C8, 32'h0003_1234, "BUS_ERR_INFO");
    write_check(12'h00C, 32'h20);
    pulse(EVENT_BUS);
    read_check(12'h0C0, 32'h2222_3300, "BUS_ERR_ADDR_LO after clear");
    read_check(12'h0C8, 32'h0002_5678, "BUS_ERR_INFO after clear");
    write_check(12'h00C, 32'hFF);
    write_check(12'h010, 32'hFF);
  endtask

  // Configuration set model
  dwell_cfg_t model_working;
  dwell_cfg_t model_pending;
  dwell_cfg_t model_active;
  bit model_armed;

  function automatic dwell_cfg_t reset_set();
    dwell_cfg_t set;
    set = '0;
    set.thresh.auto_thresh = 16'h0400;
    set.thresh.noise_floor = 32'h1_0000;
    set.thresh.signal_floor = 1;
    set.thresh.depth_thresh = 32'h9800_0000;
    set.thresh.merge_sep = 6'd24;
    set.thresh.pol_ratio = 16'h4000;
    set.thresh.pol_el_min = 16'd500;
    for (int n = 0; n < int'(N); n++) begin
      set.cal[n][0] = 18'h1_0000;
    end
    for (int p = 0; p < PROFILES; p++) begin
      set.grid[p].recentre_along  = 7'(RECENTRE_ALONG_RESET);
      set.grid[p].recentre_across = 7'(RECENTRE_ACROSS_RESET);
    end
    return set;
  endfunction

  // The profile check of the interface specification.
  function automatic logic profile_valid(input grid_t grid);
    longint fine;
    longint mid;
    longint rows;
    longint along;
    longint across;
    longint widest;
    fine   = longint'(grid.fine_size);
    mid    = longint'(grid.mid_size);
    rows   = longint'(grid.el_count);
    along  = longint'(grid.recentre_along);
    across = longint'(grid.recentre_across);
    widest = (along > across) ? along : across;
    if (grid.az_count == 0 || rows < 1 || rows > 64) return 1'b0;
    if (grid.az_step == 0 || grid.az_start > 35999) return 1'b0;
    if (longint'(grid.az_count) * longint'(grid.az_step) > 36000) return 1'b0;
    if (rows > 1 && grid.el_step == 0) return 1'b0;
    if (longint'(grid.el_start) + (rows - 1) * longint'(grid.el_step) > 9000) return 1'b0;
    if (fine % 2 != 1 || fine < 3 || fine > 63 || grid.fine_step == 0) return 1'b0;
    if (mid != 0 && (mid % 2 != 1 || mid < 3 || mid > 63 || grid.mid_step == 0)) return 1'b0;
    if ((fine - 1) * longint'(grid.fine_step) > (rows - 1) * longint'(grid.el_step)) return 1'b0;
    if (mid != 0 && (mid - 1) * longint'(grid.mid_step) > (rows - 1) * longint'(grid.el_step)) begin
      return 1'b0;
    end
    if (along != 0) begin
      if (along % 2 != 1 || along < 3 || along > 63) return 1'b0;
      if (across % 2 != 1 || across < 3 || across > 63) return 1'b0;
      if ((widest - 1) * longint'(grid.fine_step) > (rows - 1) * longint'(grid.el_step)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [PROFILES-1:0] profiles_valid(input dwell_cfg_t set);
    logic [PROFILES-1:0] valid;
    for (int p = 0; p < PROFILES; p++) begin
      valid[p] = profile_valid(set.grid[p]);
    end
    return valid;
  endfunction

  // A grid whose steps are the largest that stay within the circle, below
  // the zenith and inside the elevation range, or smaller. Then at most one
  // term is moved to its edge or one past it.
  function automatic void edge_grid(inout grid_t grid);
    longint span;
    int room;
    grid.az_count  = 10'($urandom_range(1, 1023));
    grid.az_step   = 16'(36000 / int'(grid.az_count));
    grid.az_start  = 16'($urandom_range(0, 35999));
    grid.el_count  = 7'($urandom_range(2, 64));
    grid.el_start  = 16'($urandom_range(0, 8000));
    room = (9000 - int'(grid.el_start)) / (int'(grid.el_count) - 1);
    grid.el_step   = 16'(($urandom_range(0, 2) != 0) ? room : $urandom_range(1, room));
    grid.fine_size = 7'(2 * $urandom_range(1, 31) + 1);
    grid.mid_size  = ($urandom_range(0, 1) != 0) ? 7'd0 : 7'(2 * $urandom_range(1, 31) + 1);
    if ($urandom_range(0, 1) != 0) begin
      grid.az_step = 16'($urandom_range(1, int'(grid.az_step)));
    end
    case ($urandom_range(0, 7))
      0: grid.fine_size = 7'(2 * $urandom_range(32, 63) + 1);
      1: grid.mid_size = 7'(2 * $urandom_range(0, 63));
      2: grid.el_count = 7'($urandom_range(65, 127));
      3: grid.el_count = 7'(1);
      4: begin  // exact fit of the fine window
        grid.el_step = 16'(int'(grid.fine_size - 1) * $urandom_range(1, 20));
        grid.el_count = 7'($urandom_range(2, 64));
        grid.el_start = 16'(0);
      end
      default: ;
    endcase
    span = longint'(grid.el_count - 1) * longint'(grid.el_step);
    grid.fine_step = 16'(span / longint'(grid.fine_size - 1));
    if (grid.mid_size > 1) begin
      grid.mid_step = 16'(span / longint'(grid.mid_size - 1));
    end
    case ($urandom_range(0, 15))
      0: grid.az_step = 16'(36000 / int'(grid.az_count) + 1);
      1: grid.az_step = 16'($urandom_range(0, 1));
      2: grid.az_start = 16'($urandom_range(35999, 36000));
      3: grid.el_start = 16'(9000 - span + longint'($urandom_range(0, 1)));
      4: grid.el_step = 16'(int'(grid.el_step) + 1);
      5: grid.el_step = 16'(0);
      6: grid.fine_step = 16'(int'(grid.fine_step) + 1);
      7: grid.fine_step = 16'($urandom_range(0, 1));
      8: grid.mid_step = 16'(int'(grid.mid_step) + 1);
      9: grid.mid_step = 16'($urandom_range(0, 1));
      default: ;
    endcase
  endfunction

  // Re-centre sizes that fit the elevation range of the grid, or smaller,
  // then at most one moved to its edge, one past it, or to an even size.
  function automatic void edge_recentre(inout grid_t grid);
    longint span;
    int fit;  // largest odd size that fits
    span = longint'(grid.el_count) > 0 ? longint'(grid.el_count - 1) * longint'(grid.el_step) : 0;
    fit = 63;
    if (grid.fine_step != 0 && span / longint'(grid.fine_step) + 1 < 63) begin
      fit = int'(span / longint'(grid.fine_step)) + 1;
    end
    if (fit % 2 == 0) fit--;
    if (fit < 3) fit = 3;
    grid.recentre_along  = 7'(2 * $urandom_range(1, (fit - 1) / 2) + 1);
    grid.recentre_across = 7'(2 * $urandom_range(1, (fit - 1) / 2) + 1);
    case ($urandom_range(0, 17))
      0: begin
        grid.recentre_along  = 7'd0;
        grid.recentre_across = 7'($urandom());
      end
      1: grid.recentre_along = 7'(fit);
      2: grid.recentre_across = 7'(fit);
      3: grid.recentre_along = 7'(fit + 2);
      4: grid.recentre_across = 7'(fit + 2);
      5: grid.recentre_along = 7'(2 * $urandom_range(1, 63));
      6: grid.recentre_across = 7'(2 * $urandom_range(0, 63));
      7: grid.recentre_along = ($urandom_range(0, 1) != 0) ? 7'd1 : 7'($urandom_range(65, 127));
      8: grid.recentre_across = ($urandom_range(0, 1) != 0) ? 7'd1 : 7'($urandom_range(65, 127));
      default: ;
    endcase
  endfunction

  // Reserved bits are written with random values and must read as zero.
  task automatic write_recentre(input int p, input grid_t grid);
    write_check(12'h180 + 12'(4 * p), {
                9'($urandom()), grid.recentre_across, 9'($urandom()), grid.recentre_along
                });
  endtask

  task automatic write_random_set();
    for (int p = 0; p < 4; p++) begin
      logic [11:0] base;
      grid_t grid;
      base = 12'h100 + 12'(32 * p);
      grid.az_start = 16'($urandom());
      grid.az_step = ($urandom_range(0, 1) != 0) ? 16'd200 : 16'($urandom_range(1, 999));
      grid.az_count = ($urandom_range(0, 1) != 0) ? 10'd180 : 10'($urandom());
      grid.el_start = 16'($urandom());
      grid.el_step = 16'($urandom());
      grid.el_count = 7'($urandom());
      grid.fine_step = 16'($urandom());
      grid.fine_size = 7'($urandom());
      grid.mid_step = 16'($urandom());
      grid.mid_size = 7'($urandom());
      grid.recentre_along = ($urandom_range(0, 3) != 0) ? 7'($urandom()) : 7'd0;
      grid.recentre_across = 7'($urandom());
      if ($urandom_range(0, 2) != 0) begin
        edge_grid(grid);
        edge_recentre(grid);
      end
      grid.full_circle = (32'(grid.az_step) * 32'(grid.az_count) == 36000);
      write_check(base + 12'h00, 32'(grid.az_start));
      write_check(base + 12'h04, 32'(grid.az_step));
      write_check(base + 12'h08, 32'(grid.az_count));
      write_check(base + 12'h0C, 32'(grid.el_start));
      write_check(base + 12'h10, 32'(grid.el_step));
      write_check(base + 12'h14, 32'(grid.el_count));
      write_check(base + 12'h18, {9'd0, grid.fine_size, grid.fine_step});
      write_check(base + 12'h1C, {9'd0, grid.mid_size, grid.mid_step});
      write_recentre(p, grid);
      model_working.grid[p] = grid;
    end
    for (int k = 0; k < int'(K); k++) begin
      model_working.alpha[k] = 16'($urandom());
      write_check(12'h200 + 12'(4 * k), 32'(model_working.alpha[k]));
    end
    for (int n = 0; n < int'(N); n++) begin
      model_working.cal[n][0] = 18'($urandom());
      model_working.cal[n][1] = 18'($urandom());
      write_check(12'h300 + 12'(8 * n), 32'(model_working.cal[n][0]));
      write_check(12'h304 + 12'(8 * n), 32'(model_working.cal[n][1]));
    end
    model_working.thresh.auto_thresh  = 16'($urandom());
    model_working.thresh.noise_floor  = $urandom();
    model_working.thresh.signal_floor = $urandom();
    model_working.thresh.dead_floor   = 16'($urandom());
    model_working.thresh.depth_thresh = $urandom();
    model_working.thresh.count_rule   = 1'($urandom());
    model_working.thresh.merge_sep    = 6'($urandom());
    model_working.thresh.pol_ratio    = 16'($urandom());
    model_working.thresh.pol_el_min   = 16'($urandom());
    write_check(12'h070, 32'(model_working.thresh.auto_thresh));
    write_check(12'h074, model_working.thresh.noise_floor);
    write_check(12'h078, model_working.thresh.signal_floor);
    write_check(12'h07C, 32'(model_working.thresh.dead_floor));
    write_check(12'h080, model_working.thresh.depth_thresh);
    write_check(12'h084, 32'(model_working.thresh.count_rule));
    write_check(12'h08C, {$urandom_range(0, 3), 26'd0, model_working.thresh.merge_sep});
    read_check(12'h08C, 32'(model_working.thresh.merge_sep), "MERGE_SEP working");
    write_check(12'h0F0, {16'($urandom()), model_working.thresh.pol_ratio});
    write_check(12'h0F4, {16'($urandom()), model_working.thresh.pol_el_min});
    read_check(12'h0F0, 32'(model_working.thresh.pol_ratio), "POL_RATIO working");
    read_check(12'h0F4, 32'(model_working.thresh.pol_el_min), "POL_EL_MIN working");
  endtask

  int valid_profiles = 0;
  int checked_profiles = 0;

  task automatic check_sets(input string when);
    dwell_cfg_t expected_next;
    expected_next = model_armed ? model_pending : model_active;
    if (cfg.next_set !== expected_next) fail({"next_set ", when});
    if (cfg.active_set !== model_active) fail({"active_set ", when});
    valid_profiles += $countones(profiles_valid(expected_next));
    checked_profiles += PROFILES;
    if (cfg.next_profile_ok !== profiles_valid(expected_next)) begin
      fail($sformatf("next_profile_ok %b, expected %b %s", cfg.next_profile_ok,
                     profiles_valid(expected_next), when));
    end
    if (cfg.next_set.thresh.merge_sep !== expected_next.thresh.merge_sep
        || cfg.active_set.thresh.merge_sep !== model_active.thresh.merge_sep) begin
      fail({"MERGE_SEP in the sets ", when});
    end
    if (cfg.next_set.thresh.pol_ratio !== expected_next.thresh.pol_ratio
        || cfg.active_set.thresh.pol_ratio !== model_active.thresh.pol_ratio
        || cfg.next_set.thresh.pol_el_min !== expected_next.thresh.pol_el_min
        || cfg.active_set.thresh.pol_el_min !== model_active.thresh.pol_el_min) begin
      fail({"POL_RATIO or POL_EL_MIN in the sets ", when});
    end
    read_check(12'h088, 32'(model_armed), {"CFG_COMMIT ", when});
  endtask

  // Dwells are at least 64 beats long, so in the block a claimed set is
  // always loaded before the next start. The starts here keep to that.
  task automatic apply_now();
    @(posedge clk);
    while (claim_q != '0 || beat.load || (load_waiting && !hold_load)) begin
      @(posedge clk);
    end
    apply_manual <= 1'b1;
    @(posedge clk);
    apply_manual <= 1'b0;
    model_active = model_armed ? model_pending : model_active;
    model_armed  = 1'b0;
    @(posedge clk);
  endtask

  logic apply_with_write;

  // Raises apply in the clock in which a write whose address and data were
  // taken together takes effect.
  always @(posedge clk) begin
    apply_auto <= 1'b0;
    if (apply_with_write && axil.awvalid && axil.awready && axil.wvalid && axil.wready) begin
      apply_auto <= 1'b1;
    end
  end

  task automatic test_sets();
    model_working = reset_set();
    model_pending = reset_set();
    model_active  = reset_set();
    model_armed   = 1'b0;
    check_sets("after reset");

    write_random_set();
    check_sets("after working writes");
    write_check(12'h088, 32'h1);
    model_pending = model_working;
    model_armed   = 1'b1;
    check_sets("after commit");
    read_check(12'h008, 32'h12, "STATUS pending");
    apply_now();
    check_sets("after apply");

    // A commit without a pending set and an apply in the same clock: the
    // dwell keeps the active set and the new set waits.
    write_random_set();
    bfm.order = 0;
    apply_with_write = 1'b1;
    write_check(12'h088, 32'h1);
    apply_with_write = 1'b0;
    model_pending = model_working;
    model_armed = 1'b1;
    check_sets("after commit with apply");

    // A second commit while one is pending and an apply in the same clock:
    // the dwell takes the older pending set.
    write_random_set();
    apply_with_write = 1'b1;
    write_check(12'h088, 32'h1);
    apply_with_write = 1'b0;
    model_active = model_pending;
    model_pending = model_working;
    model_armed = 1'b1;
    check_sets("after a second commit with apply");
    apply_now();
    check_sets("after the last apply");

    // Readback of the working set
    for (int p = 0; p < PROFILES; p++) begin
      read_check(12'h180 + 12'(4 * p), {
                 9'd0, model_working.grid[p].recentre_across, 9'd0, model_working.grid[p].recentre_along
                 }, $sformatf("RECENTRE[%0d] working", p));
    end
    foreach (regs[i]) begin
      if (regs[i].addr >= 12'h300 && regs[i].addr < 12'h300 + 12'(8 * N)) begin
        int n;
        n = int'(regs[i].addr[7:3]);
        read_check(regs[i].addr, 32'(model_working.cal[n][regs[i].addr[2]]), regs[i].name);
      end
    end
  endtask

  // Grids at the edges of the profile check, through commit and apply.
  task automatic test_profile_check();
    for (int round = 0; round < 24; round++) begin
      for (int p = 0; p < PROFILES; p++) begin
        logic [11:0] base;
        grid_t grid;
        base = 12'h100 + 12'(32 * p);
        grid = model_working.grid[p];
        edge_grid(grid);
        edge_recentre(grid);
        grid.full_circle = (32'(grid.az_step) * 32'(grid.az_count) == 36000);
        write_check(base + 12'h00, 32'(grid.az_start));
        write_check(base + 12'h04, 32'(grid.az_step));
        write_check(base + 12'h08, 32'(grid.az_count));
        write_check(base + 12'h0C, 32'(grid.el_start));
        write_check(base + 12'h10, 32'(grid.el_step));
        write_check(base + 12'h14, 32'(grid.el_count));
        write_check(base + 12'h18, {9'd0, grid.fine_size, grid.fine_step});
        write_check(base + 12'h1C, {9'd0, grid.mid_size, grid.mid_step});
        write_recentre(p, grid);
        model_working.grid[p] = grid;
      end
      write_check(12'h088, 32'h1);
      model_pending = model_working;
      model_armed   = 1'b1;
      check_sets($sformatf("after profile round %0d", round));
      if (round % 2 == 0) begin
        apply_now();
        check_sets($sformatf("after profile round %0d applied", round));
      end
    end
    $display("profile checks: %0d of %0d profiles valid", valid_profiles, checked_profiles);
  endtask

  // Each range of the profile check at its edge, one value inside and one
  // outside, on profile 2 of a grid that is otherwise valid.
  task automatic write_grid(input int p, input grid_t grid);
    logic [11:0] base;
    base = 12'h100 + 12'(32 * p);
    grid.full_circle = (32'(grid.az_step) * 32'(grid.az_count) == 36000);
    write_check(base + 12'h00, 32'(grid.az_start));
    write_check(base + 12'h04, 32'(grid.az_step));
    write_check(base + 12'h08, 32'(grid.az_count));
    write_check(base + 12'h0C, 32'(grid.el_start));
    write_check(base + 12'h10, 32'(grid.el_step));
    write_check(base + 12'h14, 32'(grid.el_count));
    write_check(base + 12'h18, {9'd0, grid.fine_size, grid.fine_step});
    write_check(base + 12'h1C, {9'd0, grid.mid_size, grid.mid_step});
    write_recentre(p, grid);
    model_working.grid[p] = grid;
  endtask

  task automatic test_profile_edges();
    grid_t base;
    grid_t grid;
    grid_t cases[$];
    logic expect_valid[$];
    logic [6:0] across_any[] = '{7'd0, 7'd1, 7'd2, 7'd64, 7'd65, 7'd127};
    logic [6:0] sizes[] = '{7'd1, 7'd2, 7'd3, 7'd20, 7'd62, 7'd63, 7'd64, 7'd65, 7'd127};
    logic sizes_valid[] = '{1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0};
    base = '0;
    base.az_start  = 16'd0;
    base.az_step   = 16'd200;
    base.az_count  = 10'd180;
    base.el_start  = 16'd0;
    base.el_step   = 16'd200;
    base.el_count  = 7'd46;
    base.fine_size = 7'd41;
    base.fine_step = 16'd20;
    base.mid_size  = 7'd0;
    base.mid_step  = 16'd0;

    // azimuth product 36000 (250 x 144) and 36001 (259 x 139)
    grid = base;
    grid.az_count = 10'd250;
    grid.az_step = 16'd144;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.az_count = 10'd259;
    grid.az_step = 16'd139;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.az_count = 10'd1023;
    grid.az_step = 16'd35;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.az_step = 16'd36;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.az_count = 10'd1;
    grid.az_step = 16'd36000;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.az_step = 16'd36001;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // azimuth step 1 and 0
    grid = base;
    grid.az_count = 10'd1;
    grid.az_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.az_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // azimuth start 35999 and 36000
    grid = base;
    grid.az_start = 16'd35999;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.az_start = 16'd36000;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.az_start = 16'd65535;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // elevation top 9000 and 9001
    grid = base;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.el_start = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid = base;
    grid.el_start = 16'd8998;
    grid.el_count = 7'd2;
    grid.el_step = 16'd2;
    grid.fine_size = 7'd3;
    grid.fine_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.el_step = 16'd3;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.el_start = 16'd8999;
    grid.el_step = 16'd1;
    grid.fine_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.el_start = 16'd9001;
    grid.el_count = 7'd1;
    grid.el_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid = base;
    grid.el_start = 16'd65535;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // elevation step 1 and 0 with two rows
    grid = base;
    grid.el_count = 7'd2;
    grid.el_step = 16'd2;
    grid.fine_size = 7'd3;
    grid.fine_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.el_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.el_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // fine step 1 and 0
    grid = base;
    grid.fine_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.fine_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // middle step 1 and 0, and the middle window at its fit
    grid = base;
    grid.mid_size = 7'd3;
    grid.mid_step = 16'd1;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.mid_step = 16'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.mid_size = 7'd63;
    grid.mid_step = 16'd145;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.mid_step = 16'd146;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // re-centre pass off with any RECENTRE_ACROSS
    grid = base;
    foreach (across_any[i]) begin
      grid.recentre_across = across_any[i];
      cases.push_back(grid);
      expect_valid.push_back(1'b1);
    end

    // re-centre sizes 3 and 63 taken, 1, 65 and even sizes refused, in each field
    foreach (sizes[i]) begin
      grid = base;
      grid.recentre_along  = sizes[i];
      grid.recentre_across = 7'd3;
      cases.push_back(grid);
      expect_valid.push_back(sizes_valid[i]);
      grid.recentre_along  = 7'd3;
      grid.recentre_across = sizes[i];
      cases.push_back(grid);
      expect_valid.push_back(sizes_valid[i]);
    end
    grid = base;
    grid.recentre_along  = 7'd63;
    grid.recentre_across = 7'd63;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.recentre_across = 7'd0;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    // re-centre window at its fit in each orientation and one over, by the
    // fine step (60 x 150 = 9000) and by the elevation span (62 x 1 = 62)
    grid = base;
    grid.fine_step = 16'd150;
    grid.recentre_along  = 7'd61;
    grid.recentre_across = 7'd3;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.recentre_along  = 7'd3;
    grid.recentre_across = 7'd61;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.recentre_along  = 7'd61;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.fine_step = 16'd151;
    grid.recentre_along  = 7'd61;
    grid.recentre_across = 7'd3;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.recentre_along  = 7'd3;
    grid.recentre_across = 7'd61;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.fine_step = 16'd150;
    grid.recentre_along  = 7'd63;
    grid.recentre_across = 7'd3;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.recentre_along  = 7'd3;
    grid.recentre_across = 7'd63;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid = base;
    grid.el_count = 7'd2;
    grid.el_step = 16'd62;
    grid.fine_size = 7'd3;
    grid.fine_step = 16'd1;
    grid.recentre_along  = 7'd63;
    grid.recentre_across = 7'd3;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.el_step = 16'd61;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);
    grid.el_step = 16'd62;
    grid.recentre_along  = 7'd3;
    grid.recentre_across = 7'd63;
    cases.push_back(grid);
    expect_valid.push_back(1'b1);
    grid.el_step = 16'd61;
    cases.push_back(grid);
    expect_valid.push_back(1'b0);

    foreach (cases[i]) begin
      if (profile_valid(cases[i]) !== expect_valid[i]) begin
        fail($sformatf("profile edge %0d: testbench check disagrees with the case", i));
      end
      write_grid(2, cases[i]);
      write_check(12'h088, 32'h1);
      model_pending = model_working;
      model_armed   = 1'b1;
      check_sets($sformatf("after profile edge %0d", i));
      if (cfg.next_profile_ok[2] !== expect_valid[i]) begin
        fail($sformatf("profile edge %0d: bit %b, expected %b", i, cfg.next_profile_ok[2],
                       expect_valid[i]));
      end
      apply_now();
      check_sets($sformatf("after profile edge %0d applied", i));
    end
  endtask

  task automatic test_same_register();
    // A read and a write of one register taken in the same clock: the read
    // returns the value before the write.
    logic [31:0] data;
    logic [ 1:0] resp;
    write_check(12'h0A0, 32'h1111_1111);
    bfm.order = 0;
    fork
      write_check(12'h0A0, 32'h2222_2222);
      bfm.read(12'h0A0, data, resp);
    join
    if (bfm.write_taken_clock != bfm.read_taken_clock) begin
      fail("read and write not taken in one clock");
    end
    if (bfm.response_delay_max == 0) begin
      if (bfm.write_done_clock - bfm.write_taken_clock != 2
          || bfm.read_done_clock - bfm.read_taken_clock != 2) begin
        fail("write or read response not two clocks after its request");
      end
      write_check(12'h03C, 32'h1);
      if (bfm.write_done_clock - bfm.write_taken_clock != 4) begin
        fail("push response not four clocks after its request");
      end
    end
    if (data !== 32'h1111_1111 || resp !== OKAY) begin
      fail($sformatf("read with a write returned %h", data));
    end
    read_check(12'h0A0, 32'h2222_2222, "RING_TAIL after the write");
  endtask

  // COUPLING WINDOW
  // The pending set is modelled from the accepted writes, and every refused
  // write must leave it as it was and send no write pulse.
  localparam logic [31:0] STATUS_ARMED = 32'h1;
  localparam logic [31:0] STATUS_CLAIMED = 32'h2;
  localparam logic [31:0] STATUS_REFUSED = 32'h4;
  localparam logic [31:0] STATUS_EVER = 32'h100;

  logic [31:0] couple_model[2][N*N];

  function automatic void couple_model_reset();
    for (int index = 0; index < int'(N * N); index++) begin
      couple_model[0][index] = (index % int'(N) == index / int'(N)) ? 32'h1_0000 : 32'h0;
      couple_model[1][index] = 32'h0;
    end
  endfunction

  function automatic logic [31:0] merge_lanes(input logic [31:0] old, input logic [31:0] data,
                                              input logic [3:0] strobe);
    logic [31:0] merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strobe[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return merged & 32'h3_FFFF;
  endfunction

  // A coupling write with the response the model expects.
  task automatic couple_write(input int index, input bit imag, input logic [31:0] data,
                              input bit refused, input logic [3:0] strobe = 4'hF);
    int pulses;
    logic [11:0] addr;
    addr = couple_addr(index / int'(N), index % int'(N), imag);
    pulses = couple_writes;
    write_check(addr, data, strobe, refused ? SLVERR : OKAY);
    repeat (2) @(posedge clk);
    if (refused && couple_writes != pulses) begin
      fail($sformatf("refused coupling write 0x%03h sent a write pulse", addr));
    end
    if (!refused) begin
      couple_model[imag][index] = merge_lanes(couple_model[imag][index], data, strobe);
      if (couple_writes != pulses + (strobe != 4'h0 ? 1 : 0)) begin
        fail($sformatf("coupling write 0x%03h sent %0d write pulses", addr,
                       couple_writes - pulses));
      end
    end
  endtask

  task automatic couple_check(input int index, input bit imag, input string when);
    read_check(couple_addr(index / int'(N), index % int'(N), imag), couple_model[imag][index],
               when);
  endtask

  task automatic status_check(input logic [31:0] status, input logic [31:0] seq,
                              input string when);
    read_check(12'h0F8, status, {"COUPLE_STATUS ", when});
    read_check(12'h0FC, seq, {"COUPLE_SEQ ", when});
  endtask

  // A start in the sequencer, with the sequence number it would announce.
  task automatic start_dwell(input logic [SEQ_W-1:0] seq);
    start_seq <= seq;
    apply_now();
  endtask

  task automatic wait_load();
    int count;
    count = 0;
    while (load_waiting || claim_q != '0 || beat.load) begin
      @(posedge clk);
      count++;
      if (count > 100) begin
        fail("claimed coupling set never loaded");
        return;
      end
    end
    repeat (2) @(posedge clk);
  endtask

  task automatic test_couple_window();
    logic [31:0] old_value;
    logic [31:0] data;
    logic [ 1:0] resp;
    int index;
    do_reset(3);
    couple_model_reset();
    hold_load = 1'b0;
    status_check(0, 0, "after reset");

    // Random writes with random strobes, and their readback
    for (int round = 0; round < 40; round++) begin
      index = $urandom_range(0, N * N - 1);
      couple_write(index, bit'(round % 2), $urandom(), 0, 4'($urandom_range(0, 15)));
      couple_check(index, bit'(round % 2), "after a write");
    end

    // The reads answer two clocks later than other reads, and a read taken
    // with a write of the same coefficient returns the value before it.
    if (bfm.response_delay_max == 0) begin
      read_value(12'h0A0, data);
      if (bfm.read_done_clock - bfm.read_taken_clock != 2) begin
        fail("register read not two clocks after its request");
      end
      read_value(couple_addr(N - 1, N - 1, 0), data);
      if (bfm.read_done_clock - bfm.read_taken_clock != 2 + COUPLE_READ_LATENCY) begin
        fail($sformatf("coupling read %0d clocks after its request",
                       bfm.read_done_clock - bfm.read_taken_clock));
      end
    end
    index = $urandom_range(0, N * N - 1);
    old_value = couple_model[1][index];
    bfm.order = 0;
    fork
      couple_write(index, 1, old_value ^ 32'h0002_5A5A, 0);
      bfm.read(couple_addr(index / int'(N), index % int'(N), 1), data, resp);
    join
    if (bfm.write_taken_clock != bfm.read_taken_clock) begin
      fail("coupling read and write not taken in one clock");
    end
    if (resp !== OKAY || data !== old_value) begin
      fail($sformatf("coupling read with a write returned %h, expected %h", data, old_value));
    end
    couple_check(index, 1, "after the paired write");

    // Commit and cancel without a start
    write_check(12'h088, 32'h1);
    status_check(STATUS_ARMED | STATUS_REFUSED, 0, "after a commit");
    index = $urandom_range(0, N * N - 1);
    couple_write(index, 0, $urandom(), 1);
    couple_write(index, 1, $urandom(), 1, 4'h0);
    couple_check(index, 0, "after a refused write");
    write_check(12'h088, 32'h2);
    status_check(0, 0, "after a cancel");
    read_check(12'h088, 32'h0, "CFG_COMMIT after a cancel");
    read_check(12'h008, 32'h2, "STATUS after a cancel");
    couple_write(index, 0, $urandom(), 0);
    couple_check(index, 0, "after a cancel");
    write_check(12'h088, 32'h2);
    status_check(0, 0, "after a cancel with nothing armed");
    write_check(12'h088, 32'h3);
    status_check(STATUS_ARMED | STATUS_REFUSED, 0, "after a write of both bits");
    start_dwell(32'h1234_5678);
    wait_load();
    status_check(STATUS_EVER, 32'h1234_5678, "after a load");
    start_dwell(32'h1234_5679);
    wait_load();
    status_check(STATUS_EVER, 32'h1234_5678, "after a start with nothing armed");

    // A claimed set waits for its load, and a cancel then has no effect.
    hold_load = 1'b1;
    write_check(12'h088, 32'h1);
    start_dwell(32'h0000_0042);
    status_check(STATUS_EVER | STATUS_CLAIMED | STATUS_REFUSED, 32'h42, "after a claim");
    couple_write(index, 1, $urandom(), 1);
    write_check(12'h088, 32'h2);
    status_check(STATUS_EVER | STATUS_CLAIMED | STATUS_REFUSED, 32'h42, "after a late cancel");
    couple_write(index, 1, $urandom(), 1);
    release_load();
    repeat (3) @(posedge clk);
    status_check(STATUS_EVER, 32'h42, "after the held load");
    couple_write(index, 1, $urandom(), 0);
    couple_check(index, 1, "after the held load");

    // A commit while a claimed set waits keeps the freeze until the next
    // start claims it and that set is loaded.
    write_check(12'h088, 32'h1);
    start_dwell(32'h0000_0043);
    write_check(12'h088, 32'h1);
    status_check(STATUS_EVER | STATUS_ARMED | STATUS_CLAIMED | STATUS_REFUSED, 32'h43,
                 "after a commit over a claim");
    release_load();
    repeat (3) @(posedge clk);
    status_check(STATUS_EVER | STATUS_ARMED | STATUS_REFUSED, 32'h43,
                 "after the load under a commit");
    couple_write(index, 0, $urandom(), 1);
    start_dwell(32'h0000_0044);
    couple_write(index, 0, $urandom(), 1);
    release_load();
    repeat (3) @(posedge clk);
    status_check(STATUS_EVER, 32'h44, "after the second load");
    couple_write(index, 0, $urandom(), 0);
    couple_check(index, 0, "after the second load");
    hold_load = 1'b0;

    // A cancel and a start in one clock: the start claims the armed set.
    write_check(12'h088, 32'h1);
    start_seq <= 32'h0000_0050;
    bfm.order = 0;
    apply_with_write = 1'b1;
    write_check(12'h088, 32'h2);
    apply_with_write = 1'b0;
    repeat (2) @(posedge clk);
    read_check(12'h088, 32'h0, "CFG_COMMIT after a cancel with a start");
    wait_load();
    status_check(STATUS_EVER, 32'h50, "after a cancel with a start");

    // A commit and a start in one clock with a set armed: the start claims
    // the older set and the new commit stays armed.
    write_check(12'h088, 32'h1);
    start_seq <= 32'h0000_0051;
    apply_with_write = 1'b1;
    write_check(12'h088, 32'h1);
    apply_with_write = 1'b0;
    wait_load();
    status_check(STATUS_EVER | STATUS_ARMED | STATUS_REFUSED, 32'h51, "after a commit with a start");
    write_check(12'h088, 32'h2);
    status_check(STATUS_EVER, 32'h51, "after the cancel of that commit");

    // A commit and a start in one clock with nothing armed: no claim.
    start_seq <= 32'h0000_0052;
    apply_with_write = 1'b1;
    write_check(12'h088, 32'h1);
    apply_with_write = 1'b0;
    repeat (CAL_LATENCY + 4) @(posedge clk);
    status_check(STATUS_EVER | STATUS_ARMED | STATUS_REFUSED, 32'h51,
                 "after a commit with an unarmed start");
    write_check(12'h088, 32'h2);

    // A coupling write against the load: refused up to the clock of the
    // load's pulse, accepted from the clock after.
    test_couple_freeze_end();

    // Every coefficient after the writes
    for (int i = 0; i < int'(N * N); i++) begin
      couple_check(i, 0, "in the final sweep");
      couple_check(i, 1, "in the final sweep");
    end

    // Reset clears the claim, its sequence number and the sets.
    hold_load = 1'b1;
    write_check(12'h088, 32'h1);
    start_dwell(32'h0000_0077);
    status_check(STATUS_EVER | STATUS_CLAIMED | STATUS_REFUSED, 32'h77, "before a reset");
    hold_load = 1'b0;
    do_reset(3);
    couple_model_reset();
    status_check(0, 0, "after a reset with a claim");
    for (int i = 0; i < int'(N * N); i += 7) begin
      couple_check(i, 0, "after a reset");
      couple_check(i, 1, "after a reset");
    end
    couple_write(0, 0, 32'h0000_8000, 0);
    couple_check(0, 0, "written after a reset");
    do_reset(3);
    couple_model_reset();
  endtask

  task automatic test_couple_freeze_end();
    int refused_seen;
    int accepted_seen;
    int edge_refused;  // taking effect in the clock of the load pulse
    int edge_accepted;  // taking effect in the clock after it
    int index;
    logic [31:0] data;
    logic [ 1:0] resp;
    bit refused;
    refused_seen = 0;
    accepted_seen = 0;
    edge_refused = 0;
    edge_accepted = 0;
    bfm.order = 0;
    for (int delay = 0; delay < 8; delay++) begin
      hold_load = 1'b1;
      write_check(12'h088, 32'h1);
      start_dwell(SEQ_W'(delay));
      repeat (CAL_LATENCY + 1) @(posedge clk);
      index = $urandom_range(0, N * N - 1);
      data = $urandom();
      fork
        begin
          repeat (delay) @(posedge clk);
          bfm.write(couple_addr(index / int'(N), index % int'(N), 0), data, resp);
        end
        begin
          repeat (3) @(posedge clk);
          release_load();
        end
      join
      repeat (3) @(posedge clk);
      refused = (handshake_cycle + 1 <= loaded_cycle);
      if (handshake_cycle + 1 == loaded_cycle) edge_refused++;
      if (handshake_cycle == loaded_cycle) edge_accepted++;
      if (resp !== (refused ? SLVERR : OKAY)) begin
        fail($sformatf("write in the clock %0d after the load pulse: response %b",
                       int'(handshake_cycle + 1) - int'(loaded_cycle), resp));
      end
      if (!refused) begin
        couple_model[0][index] = data & 32'h3_FFFF;
        accepted_seen++;
      end else begin
        refused_seen++;
      end
      couple_check(index, 0, "after a write against the load");
    end
    hold_load = 1'b0;
    if (edge_refused == 0 || edge_accepted == 0) begin
      fail($sformatf("freeze end sweep missed an edge: %0d refused, %0d accepted, %0d at the load, %0d after it",
                     refused_seen, accepted_seen, edge_refused, edge_accepted));
    end
    status_check(STATUS_EVER, 32'h7, "after the freeze end sweep");
  endtask

  // The small build's window ends at N * N coefficients.
  task automatic test_couple_unmapped();
    logic [31:0] data;
    logic [ 1:0] resp;
    int checked;
    checked = 0;
    for (int addr = 'h800 + 8 * N * N; addr < 'h1000; addr += 4) begin
      bfm.read(12'(addr), data, resp);
      if (resp !== SLVERR || data !== 32'h0) begin
        fail($sformatf("read of unmapped 0x%03h: %b %h", addr, resp, data));
      end
      write_check(12'(addr), $urandom(), 4'hF, SLVERR);
      checked++;
    end
    if (checked != 0 && couple_writes != 0) begin
      fail("write pulse on an unmapped coupling address");
    end
    $display("unmapped coupling addresses checked: %0d", checked);
  endtask

  // The record path is reset with the block, so its head returns to zero.
  task automatic do_reset(input int clocks);
    rst_n <= 1'b0;
    ring_head <= '0;
    repeat (clocks) @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic test_reset_access();
    // Reset in the middle of a write, then an access in the first clock
    // after reset ends.
    logic [31:0] data;
    logic [ 1:0] resp;
    fork
      begin
        bfm.write(12'h004, 32'h1, resp);
      end
      begin
        @(posedge clk);
        do_reset(3);
      end
    join
    read_check(12'h004, 32'h0, "CTRL after reset");
    rst_n <= 1'b0;
    ring_head <= '0;
    repeat (3) @(posedge clk);
    fork
      begin
        rst_n <= 1'b1;
        bfm.write(12'h014, 32'h3F, resp);
        if (resp !== OKAY) fail("write in the first clock after reset");
      end
      begin
        bfm.read(12'h000, data, resp);
        if (resp !== OKAY || data !== {16'h4647, 4'd0, 4'(M_MAX), 8'(N)}) begin
          fail("read in the first clock after reset");
        end
      end
    join
    read_check(12'h014, 32'h3F, "IRQ_ENABLE written in the first clock");
    write_check(12'h014, 32'h0);
  endtask

  // SEQUENCE
  string test_case;

  initial begin
    int random_timing;
    failures = 0;
    cycle = '0;
    time_base = '0;
    apply_with_write = 1'b0;
    apply_manual = 1'b0;
    start_seq = '0;
    hold_load = 1'b0;
    load_release = 1'b0;
    event_with_write = EVENT_NONE;
    commit_train = 1'b0;
    event_manual = '0;
    late_count = 5'd1;
    latency = '0;
    ring_head = '0;
    bus_resp = '0;
    bus_addr = '0;
    bus_id = '0;
    next_push_resp = PUSH_OK;
    next_push_seq = '0;
    test_case = "all";
    random_timing = 0;
    void'($value$plusargs("case=%s", test_case));
    void'($value$plusargs("random_timing=%d", random_timing));
    build_table();
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    if (random_timing != 0) begin
      bfm.order = 1;
      bfm.gap_max = 4;
      bfm.response_delay_max = 3;
    end

    if (test_case == "all" || test_case == "map") begin
      test_reset_values();
      test_access_types();
      test_unmapped();
      test_strobes();
      test_export();
      test_track();
    end
    if (test_case == "all" || test_case == "status") begin
      test_w1c();
      test_irq();
      test_counters();
      test_push();
      test_push_data_first();
      test_latency_and_bus();
    end
    if (test_case == "all" || test_case == "time") begin
      test_pps();
      test_pps_data_first();
      test_time();
    end
    if (test_case == "all" || test_case == "sets") begin
      test_sets();
      test_profile_check();
      test_profile_edges();
      test_same_register();
    end
    if (test_case == "all" || test_case == "couple") begin
      test_couple_window();
      test_couple_unmapped();
    end
    if (test_case == "all" || test_case == "reset") begin
      test_reset_access();
      test_reset_values();
    end

    repeat (5) @(posedge clk);
    failures += bfm.errors;
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", failures);
    end
    $finish;
  end

endmodule
