// Front-end testbench: ingest, dwell sequencer and transform against a golden trace.
module tb_frontend
  import fg_pkg::*;
#(
  parameter int unsigned N     = 10,
  parameter int unsigned M_MAX = 3
) ();

  localparam int unsigned DRAIN_CLOCKS = 400;
  localparam int unsigned CLOSE_LATENCY = INGEST_LATENCY + CAL_LATENCY + COUPLE_LATENCY + 1;  // last beat on s_axis to closed.valid

  // CLOCK AND RESET
  logic clk_i;
  logic rst_ni;

  initial begin
    clk_i  = 1'b0;
    rst_ni = 1'b0;
    forever #5 clk_i = ~clk_i;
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

  always @(posedge clk_i) begin
    watchdog_clocks <= watchdog_clocks + 1;
    if (watchdog_clocks > watchdog_limit) begin
      $error("watchdog: no end after %0d clocks", watchdog_clocks);
      $display("TEST FAILED");
      $finish;
    end
  end

  // PORTS AND STUBS
  logic             s_axis_tvalid;
  logic [ N*32-1:0] s_axis_tdata;
  logic [      1:0] s_axis_tuser;
  logic             pps;
  logic             late_ready;
  logic [SEQ_W-1:0] stub_next_seq;
  logic [ SLOT_W:0] stub_free_count;
  int               stub_free_base;  // free slots plus every allocation so far
  int               stub_allocs;

  fg_snap_if #(.N(N)) snap ();
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) cal ();
  fg_couple_if couple_port ();
  fg_take_if #(.N(N)) take ();
  fg_vec_if #(.N(N)) vec ();
  fg_ctx_if closed ();
  fg_cmpl_if late ();
  fg_slot_if slot ();
  fg_push_if push ();
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_stat_if stat ();

  assign slot.next_seq   = stub_next_seq;
  assign slot.free_count = stub_free_count;
  assign slot.free       = stub_free_count != '0;
  assign late.ready      = late_ready;

  // Record buffer stand-in: sequence numbers and free slots. Slots are
  // never retired here, the stimulus sets the free count instead.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stub_next_seq <= '0;
    end else if (slot.alloc) begin
      stub_next_seq <= stub_next_seq + 1'b1;
    end
  end

  initial stub_allocs = 0;

  always @(posedge clk_i) begin
    if (rst_ni && slot.alloc) begin
      stub_allocs <= stub_allocs + 1;
    end
  end

  assign stub_free_count = (SLOT_W + 1)'(stub_free_base - stub_allocs);

  // DEVICES UNDER TEST
  fg_ingest #(
    .N(N)
  ) u_ingest (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid),
    .s_axis_tdata_i (s_axis_tdata),
    .s_axis_tuser_i (s_axis_tuser),
    .pps_i          (pps),
    .time_port      (time_port),
    .cfg            (cfg),
    .snap           (snap),
    .cal            (cal),
    .beat           (beat),
    .stat           (stat)
  );

  // The stimulus writes the pending coupling set directly, and the start
  // that applies a commit claims it, as in the register block.
  fg_couple #(
    .N(N)
  ) u_couple (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .beat  (beat),
    .cal   (cal),
    .port  (couple_port)
  );

  assign couple_port.read       = 1'b0;
  assign couple_port.read_index = '0;
  assign couple_port.read_imag  = 1'b0;

  fg_dwell #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_dwell (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .snap  (snap),
    .push  (push),
    .slot  (slot),
    .cfg   (cfg),
    .cal   (cal),
    .take  (take),
    .closed(closed),
    .late  (late),
    .stat  (stat)
  );

  fg_rvt #(
    .N(N)
  ) u_rvt (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .take  (take),
    .vec   (vec)
  );

  // EXPECTED TRACES
  typedef struct {
    int          resp;
    logic [31:0] seq;
  } resp_exp_t;

  typedef struct {
    logic first;
    logic last;
    logic bank;
    int   y[N];
  } take_exp_t;

  typedef struct {
    logic [31:0] seq;
    logic [15:0] dwell_id;
    logic [63:0] start_time;
    logic [63:0] end_time;
    logic [31:0] end_cycle;
    logic [15:0] flags;
    int          snapshots;
    int          decim;
    int          profile;
    int          az_count;
    int          el_count;
    int          fine_size;
    int          dead_floor;
    int          alpha0;
    int          track;
  } closed_exp_t;

  typedef struct {
    logic [31:0] seq;
    logic [15:0] dwell_id;
    logic [63:0] start_time;
    int          snapshots;
    int          kind;
  } late_exp_t;

  resp_exp_t   resp_exp           [$];
  take_exp_t   take_exp           [$];
  closed_exp_t closed_exp         [$];
  late_exp_t   late_exp           [$];
  int          rate_drops_exp;
  int          time_loads_exp;
  int          profile_events_exp;
  int          starts_exp;

  string       work;
  int          errors = 0;
  int          ready_percent = 70;
  int          cycle = 0;

  function automatic int open_file(string name, string mode);
    int fd;
    fd = $fopen({work, "/", name}, mode);
    if (fd == 0) begin
      fd = $fopen(name, mode);
    end
    if (fd == 0) begin
      $fatal(1, "cannot open %s/%s", work, name);
    end
    return fd;
  endfunction

  task automatic load_expected();
    int fd;
    resp_exp_t r;
    take_exp_t t;
    closed_exp_t c;
    late_exp_t l;
    int first;
    int last;
    int bank;

    fd = open_file("exp_resp.txt", "r");
    while ($fscanf(
      fd, "%d %d", r.resp, r.seq
    ) == 2) begin
      resp_exp.push_back(r);
    end
    $fclose(fd);

    fd = open_file("exp_take.txt", "r");
    while ($fscanf(
      fd, "%d %d %d", first, last, bank
    ) == 3) begin
      t.first = first != 0;
      t.last  = last != 0;
      t.bank  = bank != 0;
      for (int n = 0; n < N; n++) begin
        void'($fscanf(fd, "%d", t.y[n]));
      end
      take_exp.push_back(t);
    end
    $fclose(fd);

    fd = open_file("exp_closed.txt", "r");
    while ($fscanf(
      fd,
      "%d %d %h %h %d %h %d %d %d %d %d %d %d %d %d",
      c.seq,
      c.dwell_id,
      c.start_time,
      c.end_time,
      c.end_cycle,
      c.flags,
      c.snapshots,
      c.decim,
      c.profile,
      c.az_count,
      c.el_count,
      c.fine_size,
      c.dead_floor,
      c.alpha0,
      c.track
    ) == 15) begin
      closed_exp.push_back(c);
    end
    $fclose(fd);

    fd = open_file("exp_late.txt", "r");
    while ($fscanf(
      fd, "%d %d %h %d %d", l.seq, l.dwell_id, l.start_time, l.snapshots, l.kind
    ) == 5) begin
      late_exp.push_back(l);
    end
    $fclose(fd);

    fd = open_file("exp_count.txt", "r");
    if ($fscanf(
        fd, "%d %d %d %d", rate_drops_exp, time_loads_exp, profile_events_exp, starts_exp
    ) != 4) begin
      $fatal(1, "short exp_count.txt");
    end
    $fclose(fd);
  endtask

  task automatic fail(string what);
    errors++;
    $error("cycle %0d: %s", cycle, what);
  endtask

  // STIMULUS
  typedef logic [N_MAX-1:0][1:0][COEF_W-1:0] cal_set_t;

  localparam logic [COEF_W-1:0] CAL_UNITY = COEF_W'(1 << COEF_FRAC);

  function automatic cal_set_t cal_reset_value();
    cal_set_t set;
    set = '0;
    for (int n = 0; n < N; n++) begin
      set[n][0] = CAL_UNITY;
    end
    return set;
  endfunction

  function automatic dwell_cfg_t set_reset_value();
    dwell_cfg_t set;
    set     = '0;
    set.cal = cal_reset_value();
    return set;
  endfunction

  dwell_cfg_t next_set;
  int         reset_left = 0;

  // Register block stand-in. Thresholds and pointing angles written by the
  // stimulus count at once. A grid written by G counts from the next clock in
  // every set, and one written by H goes to the working set only. The
  // calibration and the grids follow the commit rule: a commit copies the
  // working set into the pending set, and the next dwell start applies it.
  // The profile check is written here from the interface specification.
  cal_set_t                    cal_working;
  cal_set_t                    cal_pending;
  logic                        cal_armed;
  logic                        cal_commit;
  dwell_cfg_t                  active_set_q;
  grid_t      [PROFILES-1:0]   grid_working;
  grid_t      [PROFILES-1:0]   grid_pending_q;
  grid_t      [PROFILES-1:0]   grid_active_q;
  logic       [PROFILES-1:0]   grid_load;
  grid_t      [PROFILES-1:0]   grid_load_value;

  function automatic logic window_fits(input int size, input int step, input int rows,
                                       input int row_step);
    return longint'(size - 1) * longint'(step) <= longint'(rows - 1) * longint'(row_step);
  endfunction

  function automatic logic profile_valid(input grid_t grid);
    int fine;
    int mid;
    int rows;
    fine = int'(grid.fine_size);
    mid  = int'(grid.mid_size);
    rows = int'(grid.el_count);
    if (grid.az_count == 0 || rows < 1 || rows > 64) return 1'b0;
    if (grid.az_step == 0 || grid.az_start > 35999) return 1'b0;
    if (longint'(grid.az_count) * longint'(grid.az_step) > 36000) return 1'b0;
    if (rows > 1 && grid.el_step == 0) return 1'b0;
    if (longint'(grid.el_start) + longint'(rows - 1) * longint'(grid.el_step) > 9000) return 1'b0;
    if (fine % 2 != 1 || fine < 3 || fine > 63 || grid.fine_step == 0) return 1'b0;
    if (mid != 0 && (mid % 2 != 1 || mid < 3 || mid > 63 || grid.mid_step == 0)) return 1'b0;
    if (!window_fits(fine, int'(grid.fine_step), rows, int'(grid.el_step))) return 1'b0;
    if (mid != 0 && !window_fits(mid, int'(grid.mid_step), rows, int'(grid.el_step))) return 1'b0;
    return 1'b1;
  endfunction

  always_comb begin
    cfg.next_set      = next_set;
    cfg.next_set.cal  = cal_armed ? cal_pending : active_set_q.cal;
    cfg.next_set.grid = cal_armed ? grid_pending_q : grid_active_q;
    for (int p = 0; p < PROFILES; p++) begin
      cfg.next_profile_ok[p] = profile_valid(cfg.next_set.grid[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cal_pending  <= cal_reset_value();
      cal_armed    <= 1'b0;
      active_set_q <= set_reset_value();
    end else begin
      if (cal_commit) begin
        cal_pending <= cal_working;
        cal_armed   <= 1'b1;
      end else if (cfg.apply) begin
        cal_armed <= 1'b0;
      end
      if (cfg.apply) begin
        active_set_q <= cfg.next_set;
      end
    end
  end

  // Grids keep their values through reset, as the stimulus writes them once.
  always_ff @(posedge clk_i) begin
    if (rst_ni && cal_commit) begin
      grid_pending_q <= grid_working;
    end
    if (rst_ni && cfg.apply) begin
      grid_active_q <= cfg.next_set.grid;
    end
    for (int p = 0; p < PROFILES; p++) begin
      if (grid_load[p]) begin
        grid_pending_q[p] <= grid_load_value[p];
        grid_active_q[p]  <= grid_load_value[p];
      end
    end
  end

  assign cfg.active_set     = active_set_q;
  assign cfg.set_armed      = cal_armed;
  assign cfg.cycle          = 32'(cycle);
  assign cfg.ring_enable    = 1'b0;
  assign cfg.ring_base      = '0;
  assign cfg.ring_log2_size = '0;
  assign cfg.ring_tail      = '0;
  assign cfg.dump_base      = '0;
  assign cfg.dump_stride    = '0;

  task automatic clear_pulses();
    s_axis_tvalid    = 1'b0;
    s_axis_tuser     = '0;
    pps              = 1'b0;
    time_port.arm    = 1'b0;
    time_port.disarm = 1'b0;
    push.valid       = 1'b0;
    cal_commit       = 1'b0;
    grid_load        = '0;
    couple_port.write = 1'b0;
  endtask

  // Apply one stimulus line. Returns 0 at the end marker.
  function automatic bit apply_line(string line, int kind_cycle);
    string            kind;
    int               code;
    int               at;
    int               values   [14];
    logic  [N*32-1:0] data;
    logic  [    63:0] wide;
    desc_t            desc;
    int               expected;
    code = $sscanf(line, "%s %d", kind, at);
    expected = 2;
    case (kind)
      "B": begin
        code = $sscanf(line, "%s %d %d %h", kind, at, values[0], data);
        expected = 4;
        s_axis_tvalid = 1'b1;
        s_axis_tuser = 2'(values[0]);
        s_axis_tdata = data;
      end
      "P":     pps = 1'b1;
      "R": begin
        code              = $sscanf(line, "%s %d %h", kind, at, wide);
        expected          = 3;
        time_port.pending = wide;
        time_port.arm     = 1'b1;
      end
      "X":     time_port.disarm = 1'b1;
      "Q": begin
        code = $sscanf(
          line,
          "%s %d %h %d %d %d %d %d %d %d %d %d",
          kind,
          at,
          wide,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8]
        );
        expected = 12;
        desc.start_time = wide;
        desc.snapshots = LEN_W'(values[0]);
        desc.decim = DECIM_W'(values[1]);
        desc.rho = RHO_W'(values[2]);
        desc.profile = PROFILE_W'(values[3]);
        desc.sources = SRC_W'(values[4]);
        desc.sweeps = SWEEP_W'(values[5]);
        desc.dump = values[6][0];
        desc.dwell_id = ID_W'(values[7]);
        desc.track = values[8][0];
        push.valid = 1'b1;
        push.desc = desc;
      end
      "G", "H": begin
        grid_t grid;
        code = $sscanf(
          line,
          "%s %d %d %d %d %d %d %d %d %d %d %d %d %d",
          kind,
          at,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5],
          values[6],
          values[7],
          values[8],
          values[9],
          values[10],
          values[11]
        );
        expected = 14;
        grid.az_start = ANGLE_W'(values[1]);
        grid.az_step = ANGLE_W'(values[2]);
        grid.az_count = AZ_COUNT_W'(values[3]);
        grid.el_start = ANGLE_W'(values[4]);
        grid.el_step = ANGLE_W'(values[5]);
        grid.el_count = EL_COUNT_W'(values[6]);
        grid.mid_step = ANGLE_W'(values[7]);
        grid.mid_size = WIN_W'(values[8]);
        grid.fine_step = ANGLE_W'(values[9]);
        grid.fine_size = WIN_W'(values[10]);
        grid.full_circle = values[11][0];
        grid_working[values[0]] = grid;
        if (kind == "G") begin
          grid_load[values[0]]       = 1'b1;
          grid_load_value[values[0]] = grid;
        end
      end
      "T": begin
        code = $sscanf(
          line,
          "%s %d %d %d %d %d %d %d",
          kind,
          at,
          values[0],
          values[1],
          values[2],
          values[3],
          values[4],
          values[5]
        );
        expected = 8;
        next_set.thresh.auto_thresh = THRESH_W'(values[0]);
        next_set.thresh.noise_floor = FLOOR_W'(values[1]);
        next_set.thresh.signal_floor = FLOOR_W'(values[2]);
        next_set.thresh.dead_floor = DEAD_W'(values[3]);
        next_set.thresh.depth_thresh = FLOOR_W'(values[4]);
        next_set.thresh.count_rule = values[5][0];
      end
      "A": begin
        code = $sscanf(line, "%s %d %d %d", kind, at, values[0], values[1]);
        expected = 4;
        next_set.alpha[values[0]] = ANGLE_W'(values[1]);
      end
      "C": begin
        code = $sscanf(line, "%s %d %d %d %d", kind, at, values[0], values[1], values[2]);
        expected = 5;
        cal_working[values[0]][0] = COEF_W'(values[1]);
        cal_working[values[0]][1] = COEF_W'(values[2]);
      end
      "M":     cal_commit = 1'b1;
      "K": begin
        code = $sscanf(line, "%s %d %d %d %d", kind, at, values[0], values[1], values[2]);
        expected = 5;
        couple_port.write = 1'b1;
        couple_port.write_index = COUPLE_INDEX_W'(values[0]);
        couple_port.write_imag = values[1][0];
        couple_port.write_data = COEF_W'(values[2]);
        couple_port.write_strb = 3'b111;
      end
      "S": begin
        code = $sscanf(line, "%s %d %d", kind, at, values[0]);
        expected = 3;
        stub_free_base = values[0] + stub_allocs;
      end
      "Z": begin
        code = $sscanf(line, "%s %d %d", kind, at, values[0]);
        expected = 3;
        reset_left = values[0];
      end
      "E":     return 1'b0;
      default: $fatal(1, "bad stimulus line: %s", line);
    endcase
    if (code != expected) begin
      $fatal(1, "short stimulus line: %s", line);
    end
    if (at != kind_cycle) begin
      $fatal(1, "stimulus out of order at cycle %0d: %s", kind_cycle, line);
    end
    return 1'b1;
  endfunction

  initial begin
    int    fd;
    int    at;
    int    line_cycle;
    int    code;
    string line;
    string kind;
    bit    running;
    bit    have_line;

    if (!$value$plusargs("work=%s", work)) begin
      work = ".";
    end
    if ($value$plusargs("ready=%d", ready_percent)) begin
      $display("late ready %0d percent", ready_percent);
    end
    load_expected();
    next_set          = '0;
    grid_working      = '0;
    grid_load_value   = '0;
    cal_working       = cal_reset_value();
    time_port.pending = '0;
    stub_free_base    = SLOTS;
    push.desc         = '0;
    clear_pulses();
    late_ready   = 1'b1;
    s_axis_tdata = '0;

    repeat (4) @(posedge clk_i);
    fd = open_file("stim.txt", "r");
    have_line = 1'b0;
    running = 1'b1;
    at = 0;
    while (running) begin
      @(negedge clk_i);
      cycle = at;
      clear_pulses();
      late_ready = ($urandom_range(99) < ready_percent);
      while (running) begin
        if (!have_line) begin
          if ($fgets(line, fd) == 0) begin
            $fatal(1, "stimulus ends without an end marker");
          end
          have_line = 1'b1;
        end
        code = $sscanf(line, "%s %d", kind, line_cycle);
        if (code != 2 || kind.len() == 0 || line_cycle > cycle) begin
          break;
        end
        have_line = 1'b0;
        running   = apply_line(line, cycle);
      end
      if (reset_left > 0) begin
        rst_ni      = 1'b0;
        cal_working = cal_reset_value();
        reset_left--;
      end else begin
        rst_ni = 1'b1;
      end
      at++;
    end
    $fclose(fd);

    repeat (DRAIN_CLOCKS) begin
      @(negedge clk_i);
      clear_pulses();
      late_ready = ($urandom_range(99) < ready_percent);
      cycle++;
    end
    finish_test();
  end

  // MONITORS
  int rate_drops;
  int time_loads;
  int profile_events;
  int starts;

  initial begin
    rate_drops     = 0;
    time_loads     = 0;
    profile_events = 0;
    starts         = 0;
  end

  always @(posedge clk_i) begin
    if (rst_ni) begin
      if (stat.rate_drop) begin
        rate_drops <= rate_drops + 1;
      end
      if (snap.time_load) begin
        time_loads <= time_loads + 1;
      end
      if (stat.profile_event) begin
        profile_events <= profile_events + 1;
      end
      if (cfg.apply) begin
        starts <= starts + 1;
      end

      if (push.resp_valid) begin
        if (resp_exp.size() == 0) begin
          fail("unexpected push response");
        end else begin
          resp_exp_t r;
          r = resp_exp.pop_front();
          if (int'(push.resp) != r.resp || (r.resp == 0 && push.resp_seq != r.seq)) begin
            fail($sformatf(
                 "push response %0d seq %0d, expected %0d seq %0d",
                 push.resp,
                 push.resp_seq,
                 r.resp,
                 r.seq
                 ));
          end
        end
      end

      if (vec.valid) begin
        if (take_exp.size() == 0) begin
          fail("unexpected transformed snapshot");
        end else begin
          take_exp_t t;
          t = take_exp.pop_front();
          if (vec.first != t.first || vec.last != t.last || vec.bank != t.bank) begin
            fail($sformatf(
                 "take marks %b%b%b, expected %b%b%b",
                 vec.first,
                 vec.last,
                 vec.bank,
                 t.first,
                 t.last,
                 t.bank
                 ));
          end
          for (int n = 0; n < N; n++) begin
            if (int'($signed(vec.y[n])) != t.y[n]) begin
              fail($sformatf("y[%0d] = %0d, expected %0d", n, $signed(vec.y[n]), t.y[n]));
            end
          end
        end
      end

      if (closed.valid) begin
        if (closed_exp.size() == 0) begin
          fail("unexpected closed dwell");
        end else begin
          closed_exp_t c;
          ctx_t x;
          c = closed_exp.pop_front();
          x = closed.ctx;
          if (cycle - int'(x.end_cycle) != CLOSE_LATENCY) begin
            fail($sformatf(
                 "closed %0d clocks after the last beat, expected %0d",
                 cycle - int'(x.end_cycle),
                 CLOSE_LATENCY
                 ));
          end
          if (x.seq != c.seq || x.desc.dwell_id != c.dwell_id
              || x.desc.start_time != c.start_time || x.end_time != c.end_time
              || x.end_cycle != c.end_cycle || x.flags != c.flags
              || int'(x.desc.snapshots) != c.snapshots || int'(x.desc.decim) != c.decim
              || int'(x.desc.profile) != c.profile || int'(x.grid.az_count) != c.az_count
              || int'(x.grid.el_count) != c.el_count || int'(x.grid.fine_size) != c.fine_size
              || int'(x.thresh.dead_floor) != c.dead_floor || int'(x.alpha[0]) != c.alpha0
              || int'(x.desc.track) != c.track) begin
            fail($sformatf(
                 "closed seq %0d id %0d start %0d end %0d cycle %0d flags %h",
                 x.seq,
                 x.desc.dwell_id,
                 x.desc.start_time,
                 x.end_time,
                 x.end_cycle,
                 x.flags
                 ));
            fail($sformatf(
                 "expected seq %0d id %0d start %0d end %0d cycle %0d flags %h",
                 c.seq,
                 c.dwell_id,
                 c.start_time,
                 c.end_time,
                 c.end_cycle,
                 c.flags
                 ));
          end
        end
      end

      if (late.valid && late.ready) begin
        if (late_exp.size() == 0) begin
          fail($sformatf("unexpected late record seq %0d", late.record.seq));
        end else begin
          late_exp_t l;
          logic [FLAG_W-1:0] flags;
          l = late_exp.pop_front();
          flags = FLAG_W'(1) << ((l.kind == int'(CMPL_PROFILE)) ? FLAG_PROFILE : FLAG_LATE);
          if (int'(late.kind) != l.kind || late.record.seq != l.seq
              || late.record.dwell_id != l.dwell_id || late.record.start_time != l.start_time
              || int'(late.record.snapshots) != l.snapshots || late.record.end_time != '0
              || late.record.flags != flags) begin
            fail($sformatf(
                 "%0s record seq %0d id %0d start %0d, expected kind %0d seq %0d id %0d start %0d",
                 late.kind.name(),
                 late.record.seq,
                 late.record.dwell_id,
                 late.record.start_time,
                 l.kind,
                 l.seq,
                 l.dwell_id,
                 l.start_time
                 ));
          end
        end
      end
    end
  end

  task automatic finish_test();
    if (resp_exp.size() != 0) fail($sformatf("%0d push responses missing", resp_exp.size()));
    if (take_exp.size() != 0) fail($sformatf("%0d takes missing", take_exp.size()));
    if (closed_exp.size() != 0) fail($sformatf("%0d closed dwells missing", closed_exp.size()));
    if (late_exp.size() != 0) fail($sformatf("%0d late records missing", late_exp.size()));
    if (rate_drops != rate_drops_exp) begin
      fail($sformatf("%0d dropped beats, expected %0d", rate_drops, rate_drops_exp));
    end
    if (time_loads != time_loads_exp) begin
      fail($sformatf("%0d time loads, expected %0d", time_loads, time_loads_exp));
    end
    if (profile_events != profile_events_exp) begin
      fail($sformatf("%0d profile events, expected %0d", profile_events, profile_events_exp));
    end
    if (starts != starts_exp) begin
      fail($sformatf("%0d dwell starts, expected %0d", starts, starts_exp));
    end
    if (push.level != '0) fail($sformatf("queue still holds %0d", push.level));
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  endtask

endmodule
