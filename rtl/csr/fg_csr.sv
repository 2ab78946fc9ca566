// AXI4-Lite register block, configuration sets, status and interrupts.
module fg_csr
  import fg_pkg::*;
  import fg_csr_pkg::*;
#(
  parameter int unsigned N                     = 16,
  parameter int unsigned M_MAX                 = 6,
  parameter int unsigned RECENTRE_ALONG_RESET  = 0,  // both set by the build wrappers
  parameter int unsigned RECENTRE_ACROSS_RESET = 0
) (
  input  logic            clk_i,
  input  logic            rst_ni,
         fg_axil_if.slave axil,
         fg_push_if.src   push,
         fg_time_if.src   time_port,
         fg_cfg_if.csr    cfg,
         fg_couple_if.csr couple,
         fg_stat_if.csr   stat,
  output logic            irq_o
);

  localparam int unsigned K = N / 2;
  localparam int unsigned COEFS = N * N;  // coupling coefficients of one part
  localparam int unsigned ERROR_W = 8;
  localparam int unsigned IRQ_W = 7;
  localparam int unsigned COUNTERS = 8;
  localparam logic [15:0] BUILD_MAGIC = 16'h4647;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ERROR and IRQ_STATUS bits
  localparam int unsigned ERR_PUSH_FULL = 0;
  localparam int unsigned ERR_PUSH_NO_SLOT = 1;
  localparam int unsigned ERR_PUSH_RANGE = 2;
  localparam int unsigned ERR_LATE = 3;
  localparam int unsigned ERR_OVERRUN = 4;
  localparam int unsigned ERR_BUS = 5;
  localparam int unsigned ERR_RATE = 6;
  localparam int unsigned ERR_PROFILE = 7;
  localparam int unsigned IRQ_RECORD = 0;
  localparam int unsigned IRQ_LATE = 1;
  localparam int unsigned IRQ_OVERRUN = 2;
  localparam int unsigned IRQ_BUS = 3;
  localparam int unsigned IRQ_PUSH = 4;
  localparam int unsigned IRQ_RATE = 5;
  localparam int unsigned IRQ_PROFILE = 6;

  // Counter order from CNT_PUSH_REFUSED
  localparam int unsigned CNT_PUSH_REFUSED = 0;
  localparam int unsigned CNT_LATE = 1;
  localparam int unsigned CNT_OVERRUN = 2;
  localparam int unsigned CNT_RATE_DROP = 3;
  localparam int unsigned CNT_RECORDS = 4;
  localparam int unsigned CNT_BUS_ERR = 5;
  localparam int unsigned CNT_PROFILE = 6;
  localparam int unsigned CNT_EXPORT_SKIP = 7;

  // Mapped registers
  function automatic logic reg_mapped(input logic [AXIL_ADDR_W-1:2] word);
    logic mapped;
    if (word[11] == COUPLE_PAGE) begin
      mapped = ({1'b0, word[10:3]} < 9'(COEFS));
    end else if (word[11:7] == GRID_PAGE) begin
      mapped = 1'b1;
    end else if (word[11:4] == RECENTRE_PAGE) begin
      mapped = 1'b1;
    end else if (word[11:8] == ALPHA_PAGE) begin
      mapped = (word[7:2] < 6'(K));
    end else if (word[11:8] == CAL_PAGE) begin
      mapped = (word[7:3] < 5'(N));
    end else begin
      unique case ({
        word, 2'b00
      })
        REG_BUILD, REG_CTRL, REG_STATUS, REG_ERROR, REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_LATENCY,
        REG_DESC_START_LO, REG_DESC_START_HI, REG_DESC_SNAPSHOTS, REG_DESC_DECIM, REG_DESC_RHO,
        REG_DESC_MODE, REG_DESC_ID, REG_DESC_PUSH, REG_PUSH_SEQ, REG_LEVELS, REG_TIME_LO,
        REG_TIME_HI, REG_PPS_TIME_LO, REG_PPS_TIME_HI, REG_PPS_ARM, REG_AUTO_THRESH,
        REG_NOISE_FLOOR, REG_SIGNAL_FLOOR, REG_DEAD_FLOOR, REG_DEPTH_THRESH, REG_COUNT_RULE,
        REG_MERGE_SEP, REG_CFG_COMMIT, REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_LOG2_SIZE, REG_RING_HEAD,
        REG_RING_TAIL, REG_RING_ISSUE, REG_DUMP_BASE_LO, REG_DUMP_BASE_HI, REG_DUMP_STRIDE,
        REG_EXPORT_BASE_LO, REG_EXPORT_BASE_HI, REG_EXPORT_STRIDE,
        REG_BUS_ERR_ADDR_LO, REG_BUS_ERR_ADDR_HI, REG_BUS_ERR_INFO, REG_CNT_FIRST + 12'h000,
        REG_CNT_FIRST + 12'h004, REG_CNT_FIRST + 12'h008, REG_CNT_FIRST + 12'h00C,
        REG_CNT_FIRST + 12'h010, REG_CNT_FIRST + 12'h014, REG_CNT_FIRST + 12'h018,
        REG_CNT_FIRST + 12'h01C, REG_POL_RATIO, REG_POL_EL_MIN:
        mapped = 1'b1;
        REG_COUPLE_STATUS, REG_COUPLE_SEQ:
        mapped = 1'b1;
        default: mapped = 1'b0;
      endcase
    end
    return mapped;
  endfunction

  // WRITE CHANNEL
  // Address and data are taken in either order and held until both are
  // there. One write is served at a time, and the readies stay low from the
  // handshake until the response has been taken.
  logic awready_q;
  logic wready_q;
  logic aw_have_q;
  logic w_have_q;
  // Registers are word-addressed and the byte offset is ignored.
  // verilator lint_off UNUSEDSIGNAL
  addr_t wr_addr_q;
  addr_t rd_addr_q;
  // verilator lint_on UNUSEDSIGNAL
  word_t wr_data_q;
  logic [3:0] wr_strb_q;
  logic bvalid_q;
  logic [1:0] bresp_q;
  logic push_valid_q;
  logic push_wait_q;
  logic write_exec;
  logic write_hit;
  logic write_any_lane;
  logic write_couple;  // address in the coupling window
  logic couple_frozen;  // coupling writes are refused
  logic write_refused;
  logic aw_take;
  logic w_take;
  logic b_done;
  logic aw_have_d;
  logic w_have_d;
  logic bvalid_d;
  logic push_valid_d;
  logic push_wait_d;

  assign aw_take = axil.awvalid && axil.awready;
  assign w_take = axil.wvalid && axil.wready;
  assign b_done = axil.bvalid && axil.bready;
  assign write_exec = aw_have_q && w_have_q;
  assign write_any_lane = (wr_strb_q != '0);
  assign write_hit = reg_mapped(wr_addr_q[AXIL_ADDR_W-1:2]);
  assign write_couple = wr_addr_q[11] == COUPLE_PAGE;
  assign write_refused = write_couple && couple_frozen;

  always_comb begin
    aw_have_d = (aw_have_q && !write_exec) || aw_take;
    w_have_d = (w_have_q && !write_exec) || w_take;
    push_valid_d = write_exec && write_any_lane && (wr_addr_q[AXIL_ADDR_W-1:2] == REG_DESC_PUSH[AXIL_ADDR_W-1:2]);
    push_wait_d = push_valid_q;
    bvalid_d = (bvalid_q && !b_done) || (write_exec && !push_valid_d) || push_wait_q;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      awready_q    <= 1'b0;
      wready_q     <= 1'b0;
      aw_have_q    <= 1'b0;
      w_have_q     <= 1'b0;
      wr_addr_q    <= '0;
      wr_data_q    <= '0;
      wr_strb_q    <= '0;
      bvalid_q     <= 1'b0;
      bresp_q      <= RESP_OKAY;
      push_valid_q <= 1'b0;
      push_wait_q  <= 1'b0;
    end else begin
      aw_have_q    <= aw_have_d;
      w_have_q     <= w_have_d;
      push_valid_q <= push_valid_d;
      push_wait_q  <= push_wait_d;
      bvalid_q     <= bvalid_d;
      awready_q    <= !aw_have_d && !bvalid_d && !push_valid_d && !push_wait_d;
      wready_q     <= !w_have_d && !bvalid_d && !push_valid_d && !push_wait_d;
      if (aw_take) begin
        wr_addr_q <= axil.awaddr;
      end
      if (w_take) begin
        wr_data_q <= axil.wdata;
        wr_strb_q <= axil.wstrb;
      end
      if (write_exec) begin
        bresp_q <= (write_hit && !write_refused) ? RESP_OKAY : RESP_SLVERR;
      end
    end
  end

  // No transfer is taken or answered in the clock that reset is first seen.
  assign axil.awready = awready_q && rst_ni;
  assign axil.wready  = wready_q && rst_ni;
  assign axil.bvalid  = bvalid_q && rst_ni;
  assign axil.bresp   = bresp_q;

  // READ CHANNEL
  // A read of the coupling window is answered by the coupling correction
  // COUPLE_READ_LATENCY clocks after its read pulse, and arready stays low
  // until that answer has been taken.
  logic arready_q;
  logic ar_have_q;
  logic rvalid_q;
  word_t rdata_q;
  logic [1:0] rresp_q;
  logic ar_take;
  logic r_done;
  logic read_exec;
  logic read_hit;
  logic read_couple;
  logic [COUPLE_READ_LATENCY-1:0] couple_wait_q;
  logic couple_done;
  logic couple_busy_d;
  word_t read_data;
  logic ar_have_d;
  logic rvalid_d;

  assign ar_take = axil.arvalid && axil.arready;
  assign r_done = axil.rvalid && axil.rready;
  assign read_exec = ar_have_q;
  assign read_couple = read_exec && read_hit && (rd_addr_q[11] == COUPLE_PAGE);
  assign couple_done = couple_wait_q[COUPLE_READ_LATENCY-1];
  assign couple_busy_d = read_couple || (|couple_wait_q[COUPLE_READ_LATENCY-2:0]);
  assign ar_have_d = ar_take;
  assign rvalid_d = (rvalid_q && !r_done) || (read_exec && !read_couple) || couple_done;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      arready_q     <= 1'b0;
      ar_have_q     <= 1'b0;
      rd_addr_q     <= '0;
      rvalid_q      <= 1'b0;
      rdata_q       <= '0;
      rresp_q       <= RESP_OKAY;
      couple_wait_q <= '0;
    end else begin
      ar_have_q     <= ar_have_d;
      rvalid_q      <= rvalid_d;
      arready_q     <= !ar_have_d && !rvalid_d && !couple_busy_d;
      couple_wait_q <= {couple_wait_q[COUPLE_READ_LATENCY-2:0], read_couple};
      if (ar_take) begin
        rd_addr_q <= axil.araddr;
      end
      if (read_exec && !read_couple) begin
        rdata_q <= read_hit ? read_data : '0;
        rresp_q <= read_hit ? RESP_OKAY : RESP_SLVERR;
      end
      if (couple_done) begin
        rdata_q <= word_t'(couple.read_data);
        rresp_q <= RESP_OKAY;
      end
    end
  end

  assign axil.arready = arready_q && rst_ni;
  assign axil.rvalid  = rvalid_q && rst_ni;
  assign axil.rdata   = rdata_q;
  assign axil.rresp   = rresp_q;

  // CONTROL AND RING REGISTERS
  logic ring_enable_q;
  logic [AXI_ADDR_W-1:8] ring_base_q;
  logic [4:0] ring_log2_size_q;
  logic [SEQ_W-1:0] ring_tail_q;
  logic [AXI_ADDR_W-1:12] dump_base_q;
  logic [31:12] dump_stride_q;
  logic [AXI_ADDR_W-1:12] export_base_q;
  logic [31:12] export_stride_q;
  logic [IRQ_W-1:0] irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_enable_q    <= 1'b0;
      ring_base_q      <= '0;
      ring_log2_size_q <= '0;
      ring_tail_q      <= '0;
      dump_base_q      <= '0;
      dump_stride_q    <= '0;
      export_base_q    <= '0;
      export_stride_q  <= '0;
      irq_enable_q     <= '0;
    end else begin
      if (write_exec && word_match(wr_addr_q, REG_CTRL)) begin
        ring_enable_q <= merge(word_t'(ring_enable_q), wr_data_q, wr_strb_q) [0];
      end
      if (write_exec && word_match(wr_addr_q, REG_IRQ_ENABLE)) begin
        irq_enable_q <= IRQ_W'(merge(word_t'(irq_enable_q), wr_data_q, wr_strb_q));
      end
      if (write_exec && word_match(wr_addr_q, REG_RING_BASE_LO)) begin
        ring_base_q[31:8] <= merge({ring_base_q[31:8], 8'h00}, wr_data_q, wr_strb_q) [31:8];
      end
      if (write_exec && word_match(wr_addr_q, REG_RING_BASE_HI)) begin
        ring_base_q[39:32] <= merge(word_t'(ring_base_q[39:32]), wr_data_q, wr_strb_q) [7:0];
      end
      if (write_exec && word_match(wr_addr_q, REG_RING_LOG2_SIZE)) begin
        ring_log2_size_q <= merge(word_t'(ring_log2_size_q), wr_data_q, wr_strb_q) [4:0];
      end
      if (write_exec && word_match(wr_addr_q, REG_RING_TAIL)) begin
        ring_tail_q <= merge(ring_tail_q, wr_data_q, wr_strb_q);
      end
      if (write_exec && word_match(wr_addr_q, REG_DUMP_BASE_LO)) begin
        dump_base_q[31:12] <= merge({dump_base_q[31:12], 12'h000}, wr_data_q, wr_strb_q) [31:12];
      end
      if (write_exec && word_match(wr_addr_q, REG_DUMP_BASE_HI)) begin
        dump_base_q[39:32] <= merge(word_t'(dump_base_q[39:32]), wr_data_q, wr_strb_q) [7:0];
      end
      if (write_exec && word_match(wr_addr_q, REG_DUMP_STRIDE)) begin
        dump_stride_q <= merge({dump_stride_q, 12'h000}, wr_data_q, wr_strb_q) [31:12];
      end
      if (write_exec && word_match(wr_addr_q, REG_EXPORT_BASE_LO)) begin
        export_base_q[31:12] <=
            merge({export_base_q[31:12], 12'h000}, wr_data_q, wr_strb_q) [31:12];
      end
      if (write_exec && word_match(wr_addr_q, REG_EXPORT_BASE_HI)) begin
        export_base_q[39:32] <= merge(word_t'(export_base_q[39:32]), wr_data_q, wr_strb_q) [7:0];
      end
      if (write_exec && word_match(wr_addr_q, REG_EXPORT_STRIDE)) begin
        export_stride_q <= merge({export_stride_q, 12'h000}, wr_data_q, wr_strb_q) [31:12];
      end
    end
  end

  assign cfg.ring_enable = ring_enable_q;
  assign cfg.ring_base = {ring_base_q, 8'h00};
  assign cfg.ring_log2_size = ring_log2_size_q;
  assign cfg.ring_tail = ring_tail_q;
  assign cfg.dump_base = {dump_base_q, 12'h000};
  assign cfg.dump_stride = {dump_stride_q, 12'h000};
  assign cfg.export_base = {export_base_q, 12'h000};
  assign cfg.export_stride = {export_stride_q, 12'h000};

  // CYCLE COUNT
  logic [31:0] cycle_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  assign cfg.cycle = cycle_q;

  // DESCRIPTOR STAGING AND PUSH
  desc_t desc_q;
  push_resp_e push_resp_q;
  logic push_done_q;
  logic [SEQ_W-1:0] push_seq_q;
  logic push_refused;
  logic [2:0] push_refused_kind;  // full, no slot, range

  // DESC_MODE as read, and merged with a write. Reserved bits of the merged
  // word are dropped.
  word_t mode_word;
  // verilator lint_off UNUSEDSIGNAL
  word_t mode;
  // verilator lint_on UNUSEDSIGNAL

  assign mode_word = {
    13'd0,
    desc_q.track,
    desc_q.cov_export,
    desc_q.dump,
    4'd0,
    desc_q.sweeps,
    1'b0,
    desc_q.sources,
    2'd0,
    desc_q.profile
  };
  assign mode = merge(mode_word, wr_data_q, wr_strb_q);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      desc_q <= '0;
    end else begin
      if (write_exec && word_match(wr_addr_q, REG_DESC_START_LO)) begin
        desc_q.start_time[31:0] <= merge(desc_q.start_time[31:0], wr_data_q, wr_strb_q);
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_START_HI)) begin
        desc_q.start_time[63:32] <= merge(desc_q.start_time[63:32], wr_data_q, wr_strb_q);
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_SNAPSHOTS)) begin
        desc_q.snapshots <= LEN_W'(merge(word_t'(desc_q.snapshots), wr_data_q, wr_strb_q));
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_DECIM)) begin
        desc_q.decim <= DECIM_W'(merge(word_t'(desc_q.decim), wr_data_q, wr_strb_q));
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_RHO)) begin
        desc_q.rho <= RHO_W'(merge(word_t'(desc_q.rho), wr_data_q, wr_strb_q));
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_MODE)) begin
        desc_q.profile    <= mode[1:0];
        desc_q.sources    <= mode[6:4];
        desc_q.sweeps     <= mode[11:8];
        desc_q.dump       <= mode[16];
        desc_q.cov_export <= mode[17];
        desc_q.track      <= mode[18];
      end
      if (write_exec && word_match(wr_addr_q, REG_DESC_ID)) begin
        desc_q.dwell_id <= ID_W'(merge(word_t'(desc_q.dwell_id), wr_data_q, wr_strb_q));
      end
    end
  end

  // The queue answers in the clock after the push, and the write response
  // is held back until then so that a following read sees the answer.
  assign push_refused = push_wait_q && push.resp_valid && (push.resp != PUSH_OK);
  assign push_refused_kind = {
    push_refused && (push.resp == PUSH_RANGE),
    push_refused && (push.resp == PUSH_NO_SLOT),
    push_refused && (push.resp == PUSH_FULL)
  };

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      push_resp_q <= PUSH_OK;
      push_done_q <= 1'b0;
      push_seq_q  <= '0;
    end else if (push_wait_q && push.resp_valid) begin
      push_resp_q <= push.resp;
      push_done_q <= 1'b1;
      if (push.resp == PUSH_OK) begin
        push_seq_q <= push.resp_seq;
      end
    end
  end

  assign push.valid = push_valid_q;
  assign push.desc  = desc_q;

  // TIME AND PPS
  logic [TIME_W-1:0] pps_time_q;
  logic [31:0] time_hi_q;
  logic arm_q;
  logic disarm_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pps_time_q <= '0;
      time_hi_q  <= '0;
      arm_q      <= 1'b0;
      disarm_q   <= 1'b0;
    end else begin
      if (write_exec && word_match(wr_addr_q, REG_PPS_TIME_LO)) begin
        pps_time_q[31:0] <= merge(pps_time_q[31:0], wr_data_q, wr_strb_q);
      end
      if (write_exec && word_match(wr_addr_q, REG_PPS_TIME_HI)) begin
        pps_time_q[63:32] <= merge(pps_time_q[63:32], wr_data_q, wr_strb_q);
      end

      // Disarm wins over arm when both bits are written.
      arm_q <= write_exec && word_match(
          wr_addr_q, REG_PPS_ARM
      ) && wr_strb_q[0] && wr_data_q[0] && !wr_data_q[1];
      disarm_q <= write_exec && word_match(wr_addr_q, REG_PPS_ARM) && wr_strb_q[0] && wr_data_q[1];

      // Both halves are taken in the clock of the TIME_LO read.
      if (read_exec && (rd_addr_q[AXIL_ADDR_W-1:2] == REG_TIME_LO[AXIL_ADDR_W-1:2])) begin
        time_hi_q <= time_port.now[63:32];
      end
    end
  end

  assign time_port.pending = pps_time_q;
  assign time_port.arm = arm_q;
  assign time_port.disarm = disarm_q;

  // CONFIGURATION SETS
  dwell_cfg_t working;
  dwell_cfg_t pending;
  dwell_cfg_t active;
  logic pending_armed;
  logic couple_claimed;
  logic couple_claimed_ever;
  logic [SEQ_W-1:0] couple_seq;
  logic [PROFILES-1:0] next_profile_ok;

  fg_csr_sets #(
    .N                    (N),
    .RECENTRE_ALONG_RESET (RECENTRE_ALONG_RESET),
    .RECENTRE_ACROSS_RESET(RECENTRE_ACROSS_RESET)
  ) u_sets (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .write_i        (write_exec),
    .write_hit_i    (write_hit),
    .write_addr_i   (wr_addr_q),
    .write_data_i   (wr_data_q),
    .write_strb_i   (wr_strb_q),
    .apply_i        (cfg.apply),
    .start_seq_i    (cfg.start_seq),
    .next_set_i     (cfg.next_set),
    .loaded_i       (couple.loaded),
    .working_o      (working),
    .pending_o      (pending),
    .pending_armed_o(pending_armed),
    .claimed_o      (couple_claimed),
    .claimed_ever_o (couple_claimed_ever),
    .claim_seq_o    (couple_seq),
    .active_o       (active),
    .next_ok_o      (next_profile_ok)
  );

  assign cfg.next_set   = pending_armed ? pending : active;
  assign cfg.active_set = active;
  assign cfg.next_profile_ok = next_profile_ok;
  assign cfg.set_armed = pending_armed;

  // COUPLING WINDOW
  // A write is passed on only when no commit is armed and no claimed set
  // waits for its load. A refused write gets SLVERR and sends no pulse.
  assign couple_frozen = pending_armed || couple_claimed;

  assign couple.write       = write_exec && write_hit && write_couple && !couple_frozen
                              && write_any_lane;
  assign couple.write_index = wr_addr_q[10:3];
  assign couple.write_imag  = wr_addr_q[2];
  assign couple.write_data  = wr_data_q[COEF_W-1:0];
  assign couple.write_strb  = wr_strb_q[2:0];
  assign couple.read        = read_couple;
  assign couple.read_index  = rd_addr_q[10:3];
  assign couple.read_imag   = rd_addr_q[2];

  // ERROR AND INTERRUPT STATUS
  // A hardware set in the clock of a write-one-to-clear keeps the bit set.
  logic [ERROR_W-1:0] error_q;
  logic [ERROR_W-1:0] error_set;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_set;
  logic head_lsb_q;
  logic record_retired;
  logic irq_q;

  // The head moves by at most one per clock, so its low bit shows a retire.
  assign record_retired = (stat.ring_head[0] != head_lsb_q);

  always_comb begin
    error_set = '0;
    error_set[ERR_PUSH_FULL] = push_refused_kind[0];
    error_set[ERR_PUSH_NO_SLOT] = push_refused_kind[1];
    error_set[ERR_PUSH_RANGE] = push_refused_kind[2];
    error_set[ERR_LATE] = stat.late_event;
    error_set[ERR_OVERRUN] = stat.overrun_event;
    error_set[ERR_BUS] = stat.bus_error;
    error_set[ERR_RATE] = stat.rate_drop;
    error_set[ERR_PROFILE] = stat.profile_event;
    irq_set = '0;
    irq_set[IRQ_RECORD] = record_retired;
    irq_set[IRQ_LATE] = stat.late_event;
    irq_set[IRQ_OVERRUN] = stat.overrun_event;
    irq_set[IRQ_BUS] = stat.bus_error;
    irq_set[IRQ_PUSH] = push_refused;
    irq_set[IRQ_RATE] = stat.rate_drop;
    irq_set[IRQ_PROFILE] = stat.profile_event;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      error_q      <= '0;
      irq_status_q <= '0;
      head_lsb_q   <= 1'b0;
      irq_q        <= 1'b0;
    end else begin
      head_lsb_q <= stat.ring_head[0];
      if (write_exec && word_match(wr_addr_q, REG_ERROR)) begin
        error_q <= (error_q & ~ERROR_W'(wr_data_q & lane_mask(wr_strb_q))) | error_set;
      end else begin
        error_q <= error_q | error_set;
      end
      if (write_exec && word_match(wr_addr_q, REG_IRQ_STATUS)) begin
        irq_status_q <= (irq_status_q & ~IRQ_W'(wr_data_q & lane_mask(wr_strb_q))) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq_o = irq_q && rst_ni;

  // LATENCY AND BUS ERROR CAPTURE
  logic [31:0] latency_q;
  logic [AXI_ADDR_W-1:0] bus_err_addr_q;
  logic [ID_W-1:0] bus_err_id_q;
  logic [1:0] bus_err_resp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      latency_q      <= '0;
      bus_err_addr_q <= '0;
      bus_err_id_q   <= '0;
      bus_err_resp_q <= '0;
    end else begin
      if (stat.latency_valid) begin
        latency_q <= stat.latency;
      end
      if (stat.bus_error && !error_q[ERR_BUS]) begin
        bus_err_addr_q <= stat.bus_addr;
        bus_err_id_q   <= stat.bus_id;
        bus_err_resp_q <= stat.bus_resp;
      end
    end
  end

  // COUNTERS
  // A write clears a counter, and an event in the same clock counts from
  // zero so that none is lost.
  logic [COUNTERS-1:0][31:0] count_q;
  logic [COUNTERS-1:0][ 4:0] count_step;

  always_comb begin
    count_step = '0;
    count_step[CNT_PUSH_REFUSED] = 5'(push_refused);
    count_step[CNT_LATE] = stat.late_event ? stat.late_count : 5'd0;
    count_step[CNT_OVERRUN] = 5'(stat.overrun_event);
    count_step[CNT_RATE_DROP] = 5'(stat.rate_drop);
    count_step[CNT_RECORDS] = 5'(stat.commit);
    count_step[CNT_BUS_ERR] = 5'(stat.bus_error);
    count_step[CNT_PROFILE] = 5'(stat.profile_event);
    count_step[CNT_EXPORT_SKIP] = 5'(stat.export_skip);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < COUNTERS; index++) begin
        if (write_exec && write_any_lane
            && (wr_addr_q[AXIL_ADDR_W-1:2] == (REG_CNT_FIRST[AXIL_ADDR_W-1:2] + 10'(index)))) begin
          count_q[index] <= 32'(count_step[index]);
        end else begin
          count_q[index] <= count_q[index] + 32'(count_step[index]);
        end
      end
    end
  end

  // READ MUX
  assign read_hit = reg_mapped(rd_addr_q[AXIL_ADDR_W-1:2]);

  // verilator lint_off UNUSEDSIGNAL
  grid_t read_grid;  // the derived full-circle flag is not readable
  // verilator lint_on UNUSEDSIGNAL

  assign read_grid = working.grid[rd_addr_q[6:5]];

  always_comb begin
    read_data = '0;
    if (rd_addr_q[11:7] == GRID_PAGE) begin
      unique case (rd_addr_q[4:2])
        GRID_AZ_START: read_data = word_t'(read_grid.az_start);
        GRID_AZ_STEP: read_data = word_t'(read_grid.az_step);
        GRID_AZ_COUNT: read_data = word_t'(read_grid.az_count);
        GRID_EL_START: read_data = word_t'(read_grid.el_start);
        GRID_EL_STEP: read_data = word_t'(read_grid.el_step);
        GRID_EL_COUNT: read_data = word_t'(read_grid.el_count);
        GRID_FINE: read_data = {9'd0, read_grid.fine_size, read_grid.fine_step};
        GRID_MID: read_data = {9'd0, read_grid.mid_size, read_grid.mid_step};
      endcase
    end else if (rd_addr_q[11:4] == RECENTRE_PAGE) begin
      read_data = {
        9'd0,
        working.grid[rd_addr_q[3:2]].recentre_across,
        9'd0,
        working.grid[rd_addr_q[3:2]].recentre_along
      };
    end else if (rd_addr_q[11:8] == ALPHA_PAGE) begin
      read_data = word_t'(working.alpha[rd_addr_q[4:2]]);
    end else if (rd_addr_q[11:8] == CAL_PAGE) begin
      read_data = word_t'(working.cal[rd_addr_q[6:3]][rd_addr_q[2]]);
    end else begin
      unique case ({
        rd_addr_q[AXIL_ADDR_W-1:2], 2'b00
      })
        REG_BUILD: read_data = {BUILD_MAGIC, 4'd0, 4'(M_MAX), 8'(N)};
        REG_CTRL: read_data = word_t'(ring_enable_q);
        REG_STATUS: begin
          read_data = word_t'({
            pending_armed, time_port.armed, stat.stage_b_busy, stat.stage_a_busy, stat.dwell_active
          });
        end
        REG_ERROR: read_data = word_t'(error_q);
        REG_IRQ_STATUS: read_data = word_t'(irq_status_q);
        REG_IRQ_ENABLE: read_data = word_t'(irq_enable_q);
        REG_LATENCY: read_data = latency_q;
        REG_DESC_START_LO: read_data = desc_q.start_time[31:0];
        REG_DESC_START_HI: read_data = desc_q.start_time[63:32];
        REG_DESC_SNAPSHOTS: read_data = word_t'(desc_q.snapshots);
        REG_DESC_DECIM: read_data = word_t'(desc_q.decim);
        REG_DESC_RHO: read_data = word_t'(desc_q.rho);
        REG_DESC_MODE: read_data = mode_word;
        REG_DESC_ID: read_data = word_t'(desc_q.dwell_id);
        REG_DESC_PUSH: read_data = {23'd0, push_done_q, 5'd0, push_resp_q};
        REG_PUSH_SEQ: read_data = push_seq_q;
        REG_LEVELS: read_data = {10'd0, stat.slots_free, 11'd0, push.level};
        REG_TIME_LO: read_data = time_port.now[31:0];
        REG_TIME_HI: read_data = time_hi_q;
        REG_PPS_TIME_LO: read_data = pps_time_q[31:0];
        REG_PPS_TIME_HI: read_data = pps_time_q[63:32];
        REG_PPS_ARM: read_data = word_t'(time_port.armed);
        REG_AUTO_THRESH: read_data = word_t'(working.thresh.auto_thresh);
        REG_NOISE_FLOOR: read_data = working.thresh.noise_floor;
        REG_SIGNAL_FLOOR: read_data = working.thresh.signal_floor;
        REG_DEAD_FLOOR: read_data = word_t'(working.thresh.dead_floor);
        REG_DEPTH_THRESH: read_data = working.thresh.depth_thresh;
        REG_COUNT_RULE: read_data = word_t'(working.thresh.count_rule);
        REG_MERGE_SEP: read_data = word_t'(working.thresh.merge_sep);
        REG_CFG_COMMIT: read_data = word_t'(pending_armed);
        REG_RING_BASE_LO: read_data = {ring_base_q[31:8], 8'h00};
        REG_RING_BASE_HI: read_data = word_t'(ring_base_q[39:32]);
        REG_RING_LOG2_SIZE: read_data = word_t'(ring_log2_size_q);
        REG_RING_HEAD: read_data = stat.ring_head;
        REG_RING_TAIL: read_data = ring_tail_q;
        REG_RING_ISSUE: read_data = stat.ring_issue;
        REG_DUMP_BASE_LO: read_data = {dump_base_q[31:12], 12'h000};
        REG_DUMP_BASE_HI: read_data = word_t'(dump_base_q[39:32]);
        REG_DUMP_STRIDE: read_data = {dump_stride_q, 12'h000};
        REG_EXPORT_BASE_LO: read_data = {export_base_q[31:12], 12'h000};
        REG_EXPORT_BASE_HI: read_data = word_t'(export_base_q[39:32]);
        REG_EXPORT_STRIDE: read_data = {export_stride_q, 12'h000};
        REG_BUS_ERR_ADDR_LO: read_data = bus_err_addr_q[31:0];
        REG_BUS_ERR_ADDR_HI: read_data = word_t'(bus_err_addr_q[39:32]);
        REG_BUS_ERR_INFO: read_data = {14'd0, bus_err_resp_q, bus_err_id_q};
        REG_CNT_FIRST + 12'h000: read_data = count_q[CNT_PUSH_REFUSED];
        REG_CNT_FIRST + 12'h004: read_data = count_q[CNT_LATE];
        REG_CNT_FIRST + 12'h008: read_data = count_q[CNT_OVERRUN];
        REG_CNT_FIRST + 12'h00C: read_data = count_q[CNT_RATE_DROP];
        REG_CNT_FIRST + 12'h010: read_data = count_q[CNT_RECORDS];
        REG_CNT_FIRST + 12'h014: read_data = count_q[CNT_BUS_ERR];
        REG_CNT_FIRST + 12'h018: read_data = count_q[CNT_PROFILE];
        REG_CNT_FIRST + 12'h01C: read_data = count_q[CNT_EXPORT_SKIP];
        REG_POL_RATIO: read_data = word_t'(working.thresh.pol_ratio);
        REG_POL_EL_MIN: read_data = word_t'(working.thresh.pol_el_min);
        REG_COUPLE_STATUS: begin
          read_data = word_t'({
            couple_claimed_ever, 5'd0, couple_frozen, couple_claimed, pending_armed
          });
        end
        REG_COUPLE_SEQ: read_data = couple_seq;
        default: read_data = '0;
      endcase
    end
  end

endmodule
