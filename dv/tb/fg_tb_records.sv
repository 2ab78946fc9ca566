// Record checker: expected records in sequence order, compared once each in
// memory and on the result strobe.
module fg_tb_records
  import fg_pkg::*;
#(
  parameter int unsigned N     = 10,
  parameter int unsigned M_MAX = 3
) (
  input logic clk_i
);

  localparam int unsigned SOURCE_BEATS = (M_MAX + 1) / 2;
  localparam int unsigned EIG_BEAT = 2 + SOURCE_BEATS;
  localparam int unsigned POLAR_BEAT = EIG_BEAT + (N + 3) / 4;
  localparam int unsigned B = record_beats(N, M_MAX);
  localparam int unsigned SEED_BEAT = B - 1;

  // CHECK SELECTION
  localparam int unsigned CHECK_HEADER = 0;  // seq, ID, flags, L, times, exponent
  localparam int unsigned CHECK_COUNTS = 1;  // M and r
  localparam int unsigned CHECK_SOURCES = 2;  // angles and spectrum codes
  localparam int unsigned CHECK_EIG = 3;
  localparam int unsigned CHECK_LATENCY = 4;
  localparam int unsigned CHECK_ZERO = 5;  // every field not checked above is zero
  localparam int unsigned CHECK_POLAR = 6;  // polarization fields at the reported points

  // KINDS OF EXPECTED LINES
  localparam int unsigned KIND_OUTCOME = 8;  // another outcome of the record before
  localparam int unsigned KIND_REGION = 9;  // further source points of the outcome before
  localparam int unsigned KIND_POLAR = 10;  // polarization reference of the record before
  localparam int unsigned KIND_TRUTH = 11;  // true emitter positions of the record before

  // SEEDS OF A TRACK RECORD
  localparam int unsigned SEEDS_UNCHECKED = 'hFF;  // seed count when the seeds are not checked
  localparam int unsigned TRUTH_MAX = 16;  // positions on one truth line

  // POLARIZATION FIELD
  localparam int unsigned TILT_UNITS = 18000;
  localparam int unsigned WANT_MODEL = 0;
  localparam int unsigned WANT_TRUTH = 1;  // determined, and near the emitter's tilt
  localparam int unsigned WANT_MARKED = 2;  // at least one mark
  localparam int unsigned WANT_NEAR = 3;  // near the emitter's tilt when determined

  // DUMP CHECK
  localparam int unsigned DUMP_EXACT = 0;  // the count is the expected one
  localparam int unsigned DUMP_CUT_ALLOWED = 1;  // a cut or unwritten dump is allowed
  localparam int unsigned DUMP_CUT_REQUIRED = 2;  // the dump must be cut or not written

  // CORNER CASES OF THE REQUIREMENTS, TAGGED BY THE GENERATOR
  localparam int unsigned TAG_ONE_CELL = 0;  // two sources in one coarse cell
  localparam int unsigned TAG_SEAM = 1;  // a source within a coarse step of azimuth 0
  localparam int unsigned TAG_EL_EDGE = 2;  // a source on an edge of the elevation range

  // COVARIANCE EXPORT
  localparam int unsigned X = 2 + (N * (N + 1) + 3) / 4;  // beats of an export
  localparam int unsigned EXPORT_WRITTEN = 0;
  localparam int unsigned EXPORT_EITHER = 1;
  localparam int unsigned EXPORT_SKIPPED = 2;

  typedef struct {
    int unsigned     kind;                 // completion kind
    logic [31:0]     seq;
    logic [15:0]     dwell_id;
    logic [15:0]     flags;
    logic [15:0]     flag_mask;
    int unsigned     sources;
    int unsigned     dim;
    int unsigned     exponent;
    int unsigned     snapshots;
    logic [63:0]     start_time;
    logic [63:0]     end_time;
    int unsigned     last_beat;
    int unsigned     group;
    int unsigned     checks;
    int unsigned     angle_tol;
    longint unsigned eig_tol;
    int unsigned     dump_beats;           // whole dump, or 0 without a dump
    int unsigned     dump_mode;
    int unsigned     tags;
    logic [15:0]     az[M_LIMIT];
    logic [15:0]     el[M_LIMIT];
    logic [31:0]     depth_low[M_LIMIT];   // spectrum code range of the source
    logic [31:0]     depth_high[M_LIMIT];
    logic [31:0]     eig[N_MAX];
    logic [31:0]     seed_seq;
    int unsigned     seed_count;
    logic [15:0]     seed_az[M_LIMIT];
    logic [15:0]     seed_el[M_LIMIT];
  } expected_t;

  typedef struct {
    int unsigned count;
    int unsigned tol_az;
    int unsigned tol_el;
    int unsigned az[TRUTH_MAX];
    int unsigned el[TRUTH_MAX];
  } truth_t;

  // The block's own result as the reader read it, the seeds that a later
  // track dwell may take from it.
  typedef struct {
    int unsigned sources;
    logic [15:0] az[M_LIMIT];
    logic [15:0] el[M_LIMIT];
  } block_record_t;

  // Reference at one point and subspace dimension: the allowed tilt arc of a
  // determined source, the model's marks and those that may go either way, and
  // the allowed eigenvalue codes.
  typedef struct {
    int unsigned dim;
    int unsigned az;
    int unsigned el;
    int unsigned tilt_low;
    int unsigned tilt_high;
    logic [2:0]  marks;
    logic [2:0]  open;
    logic [15:0] mu1_low;
    logic [15:0] mu1_high;
    logic [15:0] mu2_low;
    logic [15:0] mu2_high;
    int unsigned want;
    int unsigned truth_low;
    int unsigned truth_high;
    int unsigned ratio;  // POL_RATIO
    logic [63:0] floor;  // F_pol, bits of a double
  } polar_ref_t;

  expected_t expected[$];
  polar_ref_t polar_refs[int unsigned][string];  // by record and point
  expected_t alternatives[int unsigned][$];  // other outcomes the model accepts on its margins
  expected_t regions[string][$];  // further points of each source, per outcome
  truth_t truths[int unsigned][$];  // by record
  block_record_t block_records[logic [31:0]];  // by sequence number, since reset
  int unsigned track_checked = 0;  // track records with their seeds checked, since reset
  int unsigned track_callable = 0;  // of them, on the seeds of the block's own record
  bit quiet = 1'b0;  // count errors without printing them, while outcomes are tried
  int unsigned margin_accepts = 0;
  int unsigned next_record = 0;  // next expected record to be read from memory
  int unsigned next_strobe = 0;  // next expected record to commit
  int unsigned records_checked = 0;
  int unsigned strobes_seen = 0;
  int unsigned errors = 0;
  int unsigned group_latency[int unsigned];
  int unsigned last_latency = 0;
  bit have_latency = 1'b0;
  int miss_limit = -1;  // sources allowed off by more than the angle tolerance, -1 for none
  int unsigned misses = 0;
  int unsigned polar_checked = 0;  // sources whose polarization was compared
  int unsigned polar_open = 0;  // of them, accepted on an open mark
  int unsigned polar_truth = 0;  // of them, held to the emitter's own tilt

  typedef struct {
    int unsigned           mode;
    bit                    checked;
    logic [AXI_DATA_W-1:0] beat[X];
  } export_t;

  export_t exports[logic [31:0]];  // expected exports by sequence number
  int unsigned exports_written = 0;  // mode-0 lines checked
  int unsigned exports_either_written = 0;
  int unsigned exports_either_skipped = 0;
  int unsigned exports_skipped = 0;  // mode-2 lines checked

  // COVER EVENTS
  // Each is high for one clock after a record that passed its checks.
  logic seen_one_cell = 1'b0;
  logic seen_seam = 1'b0;
  logic seen_el_edge = 1'b0;
  logic seen_all_zero = 1'b0;
  logic seen_dead = 1'b0;
  logic seen_profile = 1'b0;
  logic seen_dump_cut = 1'b0;
  logic seen_dump_whole = 1'b0;
  logic seen_export_written = 1'b0;
  logic seen_export_skipped = 1'b0;
  logic seen_export_error = 1'b0;
  logic seen_export_dump = 1'b0;
  logic seen_export_overrun = 1'b0;
  logic seen_track_callable = 1'b0;
  logic seen_seeds_empty = 1'b0;
  logic seen_track_partial = 1'b0;
  logic seen_truth = 1'b0;
  bit event_one_cell;
  bit event_seam;
  bit event_el_edge;
  bit event_all_zero;
  bit event_dead;
  bit event_profile;
  bit event_dump_cut;
  bit event_dump_whole;
  bit event_export_written;
  bit event_export_skipped;
  bit event_export_error;
  bit event_export_dump;
  bit event_export_overrun;
  bit event_track_callable;
  bit event_seeds_empty;
  bit event_track_partial;
  bit event_truth;

  always @(posedge clk_i) begin
    seen_one_cell   <= event_one_cell;
    seen_seam       <= event_seam;
    seen_el_edge    <= event_el_edge;
    seen_all_zero   <= event_all_zero;
    seen_dead       <= event_dead;
    seen_profile    <= event_profile;
    seen_dump_cut   <= event_dump_cut;
    seen_dump_whole <= event_dump_whole;
    seen_export_written <= event_export_written;
    seen_export_skipped <= event_export_skipped;
    seen_export_error <= event_export_error;
    seen_export_dump <= event_export_dump;
    seen_export_overrun <= event_export_overrun;
    seen_track_callable <= event_track_callable;
    seen_seeds_empty <= event_seeds_empty;
    seen_track_partial <= event_track_partial;
    seen_truth <= event_truth;
    event_one_cell   = 1'b0;
    event_seam       = 1'b0;
    event_el_edge    = 1'b0;
    event_all_zero   = 1'b0;
    event_dead       = 1'b0;
    event_profile    = 1'b0;
    event_dump_cut   = 1'b0;
    event_dump_whole = 1'b0;
    event_export_written = 1'b0;
    event_export_skipped = 1'b0;
    event_export_error = 1'b0;
    event_export_dump = 1'b0;
    event_export_overrun = 1'b0;
    event_track_callable = 1'b0;
    event_seeds_empty = 1'b0;
    event_track_partial = 1'b0;
    event_truth = 1'b0;
  end

  c_one_cell_pair :
  cover property (@(posedge clk_i) seen_one_cell);
  c_seam_valley :
  cover property (@(posedge clk_i) seen_seam);
  c_el_edge_valley :
  cover property (@(posedge clk_i) seen_el_edge);
  c_all_zero_input :
  cover property (@(posedge clk_i) seen_all_zero);
  c_dead_channel :
  cover property (@(posedge clk_i) seen_dead);
  c_profile_record :
  cover property (@(posedge clk_i) seen_profile);
  c_dump_cut :
  cover property (@(posedge clk_i) seen_dump_cut);
  c_dump_whole :
  cover property (@(posedge clk_i) seen_dump_whole);
  c_export_written :
  cover property (@(posedge clk_i) seen_export_written);
  c_export_skipped :
  cover property (@(posedge clk_i) seen_export_skipped);
  c_export_error :
  cover property (@(posedge clk_i) seen_export_error);
  c_export_dump :
  cover property (@(posedge clk_i) seen_export_dump);
  c_export_overrun :
  cover property (@(posedge clk_i) seen_export_overrun);
  c_track_callable :
  cover property (@(posedge clk_i) seen_track_callable);
  c_seeds_empty :
  cover property (@(posedge clk_i) seen_seeds_empty);
  c_track_partial :
  cover property (@(posedge clk_i) seen_track_partial);
  c_truth_near :
  cover property (@(posedge clk_i) seen_truth);

  // LOADING
  task automatic load(input string path);
    int        handle;
    expected_t record;
    int        count;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      $display("TB_ERROR records: cannot open %s", path);
      errors++;
      return;
    end
    forever begin
      if ($fscanf(handle, "%h", record.kind) != 1) break;
      if (record.kind[KIND_POLAR]) begin
        polar_ref_t entry;
        count = $fscanf(
            handle,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            entry.dim,
            entry.az,
            entry.el,
            entry.tilt_low,
            entry.tilt_high,
            entry.marks,
            entry.open,
            entry.mu1_low,
            entry.mu1_high,
            entry.mu2_low,
            entry.mu2_high,
            entry.want,
            entry.truth_low,
            entry.truth_high,
            entry.ratio,
            entry.floor
        );
        if (count != 16 || expected.size() == 0) begin
          fail($sformatf("polarization line after record %0d of %s", expected.size(), path));
          break;
        end
        polar_refs[expected.size()-1][polar_key(entry.dim, entry.az, entry.el)] = entry;
        continue;
      end
      if (record.kind[KIND_TRUTH]) begin
        truth_t truth;
        count = $fscanf(handle, "%h %h %h", truth.count, truth.tol_az, truth.tol_el);
        if (count != 3 || truth.count > TRUTH_MAX || expected.size() == 0) begin
          fail($sformatf("truth line after record %0d of %s", expected.size(), path));
          break;
        end
        count = 0;
        for (int unsigned i = 0; i < truth.count; i++)
          count += $fscanf(handle, "%h %h", truth.az[i], truth.el[i]);
        if (count != 2 * truth.count) begin
          fail($sformatf("truth line after record %0d of %s", expected.size(), path));
          break;
        end
        truths[expected.size()-1].push_back(truth);
        continue;
      end
      count = $fscanf(
          handle,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          record.seq,
          record.dwell_id,
          record.flags,
          record.flag_mask,
          record.sources,
          record.dim,
          record.exponent,
          record.snapshots,
          record.start_time,
          record.end_time,
          record.last_beat,
          record.group,
          record.checks,
          record.angle_tol,
          record.eig_tol,
          record.dump_beats,
          record.dump_mode,
          record.tags
      );
      if (count != 18) break;
      for (int unsigned j = 0; j < M_MAX; j++)
      void'($fscanf(
          handle,
          "%h %h %h %h",
          record.az[j],
          record.el[j],
          record.depth_low[j],
          record.depth_high[j]
      ));
      for (int unsigned k = 0; k < N; k++) void'($fscanf(handle, "%h", record.eig[k]));
      count = $fscanf(handle, "%h %h", record.seed_seq, record.seed_count);
      for (int unsigned j = 0; j < M_MAX; j++)
        count += $fscanf(handle, "%h %h", record.seed_az[j], record.seed_el[j]);
      if (count != 2 + 2 * M_MAX ||
          (record.seed_count > M_MAX && record.seed_count != SEEDS_UNCHECKED)) begin
        fail($sformatf("seed fields of seq %0d in %s", record.seq, path));
        break;
      end
      if (record.kind[KIND_OUTCOME] && expected.size() > 0) begin
        alternatives[expected.size()-1].push_back(record);
      end else if (record.kind[KIND_REGION] && expected.size() > 0) begin
        regions[outcome_key(expected.size() - 1)].push_back(record);
      end else begin
        expected.push_back(record);
      end
    end
    $fclose(handle);
    $display("TB_INFO %0d expected records from %s", expected.size(), path);
  endtask

  // One line per dwell: seq, mode, then the X beats of the export.
  task automatic load_exports(input string path);
    int          handle;
    int          count;
    logic [31:0] seq;
    export_t     line;
    int unsigned lines;
    handle = $fopen(path, "r");
    if (handle == 0) begin
      fail($sformatf("records: cannot open %s", path));
      return;
    end
    lines = 0;
    forever begin
      if ($fscanf(handle, "%h %d", seq, line.mode) != 2) break;
      count = 0;
      for (int unsigned i = 0; i < X; i++) count += $fscanf(handle, "%h", line.beat[i]);
      if (count != X || line.mode > EXPORT_SKIPPED) begin
        fail($sformatf("export line of seq %0d in %s: mode %0d with %0d of %0d beats", seq, path,
                       line.mode, count, X));
        break;
      end
      line.checked = 1'b0;
      exports[seq] = line;
      lines++;
    end
    $fclose(handle);
    $display("TB_INFO %0d expected exports from %s", lines, path);
  endtask

  function automatic string polar_key(input int unsigned dim, input int unsigned az,
                                      input int unsigned el);
    return $sformatf("%0d.%0d.%0d", dim, az, el);
  endfunction

  function automatic string outcome_key(input int unsigned index, input int outcome = -1);
    if (outcome < 0) outcome = alternatives.exists(index) ? alternatives[index].size() : 0;
    return $sformatf("%0d.%0d", index, outcome);
  endfunction

  // Drop what has not been seen, for a reset in mid-traffic.
  function automatic void restart();
    expected.delete();
    alternatives.delete();
    regions.delete();
    polar_refs.delete();
    truths.delete();
    block_records.delete();
    track_checked = 0;
    track_callable = 0;
    next_record = 0;
    next_strobe = 0;
    records_checked = 0;
    strobes_seen = 0;
    group_latency.delete();
    have_latency = 1'b0;
    exports.delete();
    exports_written = 0;
    exports_either_written = 0;
    exports_either_skipped = 0;
    exports_skipped = 0;
  endfunction

  function automatic void fail(input string text);
    if (!quiet) $display("TB_ERROR %s", text);
    errors++;
  endfunction

  function automatic int unsigned angle_distance(input int unsigned a, input int unsigned b,
                                                 input bit wrap);
    int unsigned d;
    d = a > b ? a - b : b - a;
    if (wrap && d > FULL_CIRCLE / 2) d = FULL_CIRCLE - d;
    return d;
  endfunction

  function automatic void same(input string where, input string what, input logic [63:0] seen,
                               input logic [63:0] reference);
    if (seen !== reference)
      fail($sformatf("%s: %s 0x%0h, expected 0x%0h", where, what, seen, reference));
  endfunction

  // COUNTS AND SOURCES OF ONE OUTCOME
  function automatic bit source_near(input logic [63:0] field, input logic [15:0] az,
                                     input logic [15:0] el, input int unsigned tolerance);
    return angle_distance(int'(field[15:0]), int'(az), 1'b1) <= tolerance &&
        angle_distance(int'(field[31:16]), int'(el), 1'b0) <= tolerance;
  endfunction

  function automatic void check_outcome(input string where, input expected_t want,
                                        input string key,
                                        input logic [AXI_DATA_W-1:0] beat[B]);
    bit          matched      [M_LIMIT];
    string       text;
    int unsigned errors_before;
    int unsigned misses_before;
    errors_before = errors;
    misses_before = misses;

    // counts
    if (want.checks[CHECK_COUNTS]) begin
      same(where, "source count", 64'(beat[0][67:64]), 64'(want.sources));
      same(where, "subspace dimension", 64'(beat[0][71:68]), 64'(want.dim));
    end

    // sources, matched by position within the angle tolerance of the expected point or of a
    // further point of the source, with the code in that point's range
    if (want.checks[CHECK_SOURCES]) begin
      for (int unsigned j = 0; j < M_MAX; j++) matched[j] = 1'b0;
      for (int unsigned j = 0; j < M_MAX; j++) begin
        bit found;
        int near;
        found = 1'b0;
        near  = -1;
        if (j >= want.sources) begin
          if (beat[2+j/2][64*(j%2)+:64] !== 64'h0) fail($sformatf("%s: source %0d", where, j));
          continue;
        end
        for (int unsigned h = 0; h < want.sources && !found; h++) begin
          logic [63:0] field;
          field = beat[2+h/2][64*(h%2)+:64];
          if (matched[h]) continue;
          if (source_near(field, want.az[j], want.el[j], want.angle_tol)) begin
            if (near < 0) near = h;
            found = field[63:32] >= want.depth_low[j] && field[63:32] <= want.depth_high[j];
          end
          if (regions.exists(key)) begin
            foreach (regions[key][r]) begin
              if (found) break;
              if (regions[key][r].depth_low[j] > regions[key][r].depth_high[j]) continue;
              found = source_near(field, regions[key][r].az[j], regions[key][r].el[j],
                                  want.angle_tol) &&
                  field[63:32] >= regions[key][r].depth_low[j] &&
                  field[63:32] <= regions[key][r].depth_high[j];
            end
          end
          if (found) begin
            matched[h] = 1'b1;
            if (h != j && !quiet)
              $display("TB_INFO %s: source %0d found in position %0d", where, j, h);
          end
        end
        if (!found && near >= 0) begin
          logic [63:0] field;
          field = beat[2+near/2][64*(near%2)+:64];
          matched[near] = 1'b1;
          found = 1'b1;
          text = $sformatf("%s: code 0x%08h at (%0d, %0d)", where, field[63:32], field[15:0],
                           field[31:16]);
          text = $sformatf("%s, expected 0x%08h", text, want.depth_low[j]);
          fail($sformatf("%s to 0x%08h", text, want.depth_high[j]));
        end
        text = $sformatf("%s: no source within %0d of (%0d, %0d)", where, want.angle_tol,
                         want.az[j], want.el[j]);
        if (!found && miss_limit >= 0) begin
          misses++;
          if (!quiet) $display("TB_MISS %s", text);
        end else if (!found) begin
          fail(text);
        end
      end
      if (!quiet && (errors != errors_before || misses != misses_before)) begin
        for (int unsigned h = 0; h < M_MAX; h++) begin
          logic [63:0] field;
          field = beat[2+h/2][64*(h%2)+:64];
          $display("TB_INFO %s: source %0d in memory (%0d, %0d) code 0x%08h", where, h,
                   field[15:0], field[31:16], field[63:32]);
        end
      end
    end
  endfunction

  // POLARIZATION OF THE REPORTED SOURCES
  function automatic bit on_arc(input int unsigned value, input int unsigned low,
                                input int unsigned high);
    return value < TILT_UNITS &&
        (value + TILT_UNITS - low) % TILT_UNITS <= (high + TILT_UNITS - low) % TILT_UNITS;
  endfunction

  // Value of an eigenvalue code, and the bounds of the values it stands for.
  // Code 0 stands for everything below 2^-62 and 0xFFFF for everything from
  // its own value up, which low_open and high_open mark.
  function automatic real mu_value(input logic [15:0] code);
    if (code == 16'd0) return 0.0;
    return $pow(2.0, real'(int'(code[15:10]) - 63)) * (1.0 + real'(code[9:0]) / 1024.0);
  endfunction

  function automatic void mu_interval(input logic [15:0] code, output real low, output real high,
                                      output bit low_open, output bit high_open);
    low_open  = code == 16'd0;
    high_open = code == 16'hFFFF;
    low       = mu_value(code);
    high      = code == 16'd0 ? 2.0 ** -62 : (high_open ? low : mu_value(code + 16'd1));
  endfunction

  // Ratio and spread marks that the block's own codes force, set or clear,
  // because the rules use its values before coding.
  function automatic void coded_marks(input logic [15:0] mu1, input logic [15:0] mu2,
                                      input int unsigned ratio, input real floor,
                                      output logic [2:0] forced_set,
                                      output logic [2:0] forced_clear);
    real low1, high1, low2, high2, factor;
    bit low1_open, high1_open, low2_open, high2_open;
    mu_interval(mu1, low1, high1, low1_open, high1_open);
    mu_interval(mu2, low2, high2, low2_open, high2_open);
    factor = real'(ratio) / 65536.0;
    forced_set = 3'd0;
    forced_clear = 3'd0;
    if (!low1_open && !high2_open && low1 > factor * high2) forced_set[0] = 1'b1;
    if (!high1_open && !low2_open && high1 <= factor * low2) forced_clear[0] = 1'b1;
    if (!low1_open && !high2_open && high2 - low1 <= floor) forced_set[1] = 1'b1;
    if (!high1_open && !low2_open && low2 - high1 >= floor) forced_clear[1] = 1'b1;
  endfunction

  // Each reported source is looked up by its own point and the record's r, and
  // slots beyond M must be zero. With full clear only the slots beyond M are
  // checked, for a result whose sources the model cannot call.
  function automatic void check_polar(input string where, input int unsigned index,
                                      input logic [AXI_DATA_W-1:0] beat[B], input bit full);
    int unsigned count;
    int unsigned dim;
    string       text;
    count = int'(beat[0][67:64]);
    dim   = int'(beat[0][71:68]);
    for (int unsigned j = 0; j < M_MAX; j++) begin
      logic       [63:0] field;
      logic       [63:0] source;
      logic       [ 2:0] marks;
      logic       [ 2:0] forced_set;
      logic       [ 2:0] forced_clear;
      int unsigned       tilt;
      polar_ref_t        entry;
      string             key;
      field  = beat[POLAR_BEAT+j/2][64*(j%2)+:64];
      source = beat[2+j/2][64*(j%2)+:64];
      if (j >= count) begin
        if (field !== 64'h0)
          fail($sformatf("%s: polarization 0x%016h in slot %0d beyond M", where, field, j));
        continue;
      end
      if (!full) continue;
      key = polar_key(dim, int'(source[15:0]), int'(source[31:16]));
      if (!polar_refs.exists(index) || !polar_refs[index].exists(key)) begin
        text = $sformatf("%s: no polarization reference at (%0d, %0d) with r %0d", where,
                         source[15:0], source[31:16], dim);
        if (miss_limit >= 0) $display("TB_INFO %s, taken as a miss", text);
        else fail(text);
        continue;
      end
      entry = polar_refs[index][key];
      marks = field[18:16];
      tilt  = int'(field[15:0]);
      polar_checked++;
      if (entry.open != 3'd0 && ((marks ^ entry.marks) & entry.open) != 3'd0) polar_open++;
      if (field[31:19] != '0)
        fail($sformatf("%s: source %0d polarization bits [31:19] 0x%0h", where, j, field[31:19]));
      if (((marks ^ entry.marks) & ~entry.open) != 3'd0)
        fail($sformatf("%s: source %0d marks %03b, expected %03b (open %03b)", where, j, marks,
                       entry.marks, entry.open));
      coded_marks(field[47:32], field[63:48], entry.ratio, $bitstoreal(entry.floor), forced_set,
                  forced_clear);
      if ((forced_set & ~marks) != 3'd0 || (forced_clear & marks) != 3'd0)
        fail($sformatf("%s: source %0d marks %03b, its codes force %03b set and %03b clear",
                       where, j, marks, forced_set, forced_clear));
      if (field[47:32] < entry.mu1_low || field[47:32] > entry.mu1_high)
        fail($sformatf("%s: source %0d mu1 code 0x%04h, expected 0x%04h to 0x%04h", where, j,
                       field[47:32], entry.mu1_low, entry.mu1_high));
      if (field[63:48] < entry.mu2_low || field[63:48] > entry.mu2_high)
        fail($sformatf("%s: source %0d mu2 code 0x%04h, expected 0x%04h to 0x%04h", where, j,
                       field[63:48], entry.mu2_low, entry.mu2_high));
      if (marks != 3'd0 && tilt != 0)
        fail($sformatf("%s: source %0d tilt %0d with marks %03b", where, j, tilt, marks));
      if (marks == 3'd0 && !on_arc(tilt, entry.tilt_low, entry.tilt_high))
        fail($sformatf("%s: source %0d tilt %0d, expected %0d to %0d", where, j, tilt,
                       entry.tilt_low, entry.tilt_high));
      if (entry.want == WANT_TRUTH && marks != 3'd0)
        fail($sformatf("%s: source %0d marks %03b, the emitter must be determined", where, j,
                       marks));
      if ((entry.want == WANT_TRUTH || entry.want == WANT_NEAR) && marks == 3'd0) begin
        polar_truth++;
        if (!on_arc(tilt, entry.truth_low, entry.truth_high))
          fail($sformatf("%s: source %0d tilt %0d, the emitter gives %0d to %0d", where, j, tilt,
                         entry.truth_low, entry.truth_high));
      end
      if (entry.want == WANT_MARKED && marks == 3'd0)
        fail($sformatf("%s: source %0d tilt %0d, the emitter must be marked", where, j, tilt));
      if (!quiet)
        $display("TB_INFO %s: source %0d (%0d, %0d) tilt %0d marks %03b mu 0x%04h 0x%04h", where,
                 j, source[15:0], source[31:16], tilt, marks, field[47:32], field[63:48]);
    end
  endfunction

  // SEEDS AND TRUTH
  function automatic void keep_block_record(input logic [AXI_DATA_W-1:0] beat[B]);
    block_record_t entry;
    entry.sources = int'(beat[0][67:64]);
    for (int unsigned j = 0; j < M_LIMIT; j++) begin
      entry.az[j] = '0;
      entry.el[j] = '0;
    end
    for (int unsigned j = 0; j < M_MAX; j++) begin
      entry.az[j] = beat[2+j/2][64*(j%2)+:16];
      entry.el[j] = beat[2+j/2][64*(j%2)+16+:16];
    end
    block_records[beat[0][31:0]] = entry;
  endfunction

  // A seed sequence number with no record read since reset stands for the
  // table that reset leaves, which is empty.
  function automatic int unsigned seed_sources(input logic [31:0] seed_seq);
    if (!block_records.exists(seed_seq)) return 0;
    return int'(block_records[seed_seq].sources);
  endfunction

  function automatic bit seeds_match(input expected_t want);
    block_record_t seed;
    if (seed_sources(want.seed_seq) != want.seed_count) return 1'b0;
    if (want.seed_count == 0) return 1'b1;
    seed = block_records[want.seed_seq];
    for (int unsigned j = 0; j < want.seed_count; j++)
      if (seed.az[j] !== want.seed_az[j] || seed.el[j] !== want.seed_el[j]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_truth(input string where, input int unsigned index,
                                      input logic [AXI_DATA_W-1:0] beat[B]);
    int unsigned count;
    int unsigned near;
    count = int'(beat[0][67:64]);
    if (count > M_MAX) count = M_MAX;
    for (int unsigned t = 0; t < truths[index].size(); t++) begin
      truth_t truth;
      truth = truths[index][t];
      near  = 0;
      for (int unsigned i = 0; i < truth.count; i++) begin
        bit found;
        found = 1'b0;
        for (int unsigned j = 0; j < count; j++) begin
          logic [31:0] field;
          field = beat[2+j/2][64*(j%2)+:32];
          if (angle_distance(int'(field[15:0]), truth.az[i], 1'b1) <= truth.tol_az &&
              angle_distance(int'(field[31:16]), truth.el[i], 1'b0) <= truth.tol_el)
            found = 1'b1;
        end
        if (found) near++;
        else
          fail($sformatf("%s: no source within %0d, %0d of the emitter at (%0d, %0d)", where,
                         truth.tol_az, truth.tol_el, truth.az[i], truth.el[i]));
      end
      $display("TB_INFO %s: %0d of %0d emitters within %0d, %0d of a source", where, near,
               truth.count, truth.tol_az, truth.tol_el);
    end
  endfunction

  function automatic void check_track_callable(input int unsigned min_percent);
    $display("TB_INFO track records: %0d of %0d callable, at least %0d%% required", track_callable,
             track_checked, min_percent);
    if (track_callable * 100 < min_percent * track_checked ||
        (track_checked == 0 && min_percent > 0))
      fail($sformatf("%0d of %0d track records callable, below %0d%%", track_callable,
                     track_checked, min_percent));
  endfunction

  // MEMORY RECORD
  // The memory model gives the dump beats written to the record's dump slot
  // since the slot was last freed, and whether they are exactly beats 0 to
  // written - 1, once each.
  function automatic void check_memory(input logic [31:0] seq,
                                       input logic [AXI_DATA_W-1:0] beat[B],
                                       input int unsigned dump_written, input bit dump_in_order);
    expected_t                    want;
    logic        [AXI_DATA_W-1:0] zero_mask     [      B];
    logic        [          31:0] value;
    string                        where;
    string                        text;
    longint                       difference;
    int unsigned                  errors_before;
    int unsigned                  misses_before;
    int unsigned                  count;
    bit                           cut;
    bit                           callable;
    logic [15:0]                  want_flags;
    errors_before = errors;
    misses_before = misses;
    if (next_record >= expected.size()) begin
      fail($sformatf("record seq %0d read from memory, none expected", seq));
      return;
    end
    want = expected[next_record];
    next_record++;
    records_checked++;
    where = $sformatf("record seq %0d (ID %0d)", want.seq, want.dwell_id);

    // seeds of a track record against the block's record of the seed dwell
    callable = 1'b1;
    if (want.seed_count != SEEDS_UNCHECKED) begin
      track_checked++;
      callable = seeds_match(want);
      if (callable) track_callable++;
      else
        $display("TB_INFO seq %0d: seeds differ from the block's record of seq %0d", want.seq,
                 want.seed_seq);
    end
    keep_block_record(beat);

    // every bit outside the record's fields must be zero
    for (int unsigned i = 0; i < B; i++) zero_mask[i] = '1;
    zero_mask[0][77:0] = '0;
    zero_mask[0][96:80] = '0;
    zero_mask[0][127:112] = '0;
    zero_mask[1] = '0;
    zero_mask[SEED_BEAT][31:0] = '0;
    for (int unsigned k = 0; k < N; k++) zero_mask[EIG_BEAT+k/4][32*(k%4)+:32] = '0;
    // the sources of late, overrun and profile records stay in the mask
    if (want.kind == int'(CMPL_RESULT)) begin
      for (int unsigned j = 0; j < M_MAX; j++) begin
        zero_mask[2+j/2][64*(j%2)+:64] = '0;
        zero_mask[POLAR_BEAT+j/2][64*(j%2)+:64] = '0;
      end
    end

    // header
    // On other seeds than the model assumed, the table was empty exactly when
    // the block's record of the seed dwell has no source.
    want_flags = want.flags;
    if (!callable) want_flags[FLAG_SEEDS_EMPTY] = seed_sources(want.seed_seq) == 0;
    same(where, "seq", 64'(beat[0][31:0]), 64'(want.seq));
    same(where, "seed seq", 64'(beat[SEED_BEAT][31:0]), 64'(want.seed_seq));
    if (want.checks[CHECK_HEADER])
      same(where, "flags", 64'(beat[0][63:48] & want.flag_mask), 64'(want_flags & want.flag_mask));

    // On other seeds than the model assumed, only the flags, the seed field
    // and the latency can be held to the model.
    if (!callable) begin
      if (beat[SEED_BEAT][127:32] !== '0)
        fail($sformatf("%s: seed beat has 0x%032h in unused bits", where,
                       beat[SEED_BEAT] & zero_mask[SEED_BEAT]));
      if (truths.exists(next_record - 1))
        $display("TB_INFO %s: truth not checked, the record is not callable", where);
      if (errors == errors_before) event_seeds_empty = beat[0][48+FLAG_SEEDS_EMPTY];
      return;
    end

    if (want.checks[CHECK_HEADER]) begin
      same(where, "dwell ID", 64'(beat[0][47:32]), 64'(want.dwell_id));
      same(where, "snapshots", 64'(beat[0][96:80]), 64'(want.snapshots));
      same(where, "start time", 64'(beat[1][63:0]), 64'(want.start_time));
      same(where, "end time", 64'(beat[1][127:64]), 64'(want.end_time));
      same(where, "exponent", 64'(beat[0][77:72]), 64'(want.exponent));
    end

    // spectrum dump: the count in the record against the beats found in memory
    count = int'(beat[0][127:112]);
    cut = beat[0][48+FLAG_DUMP_CUT];
    if (want.checks[CHECK_HEADER]) begin
      if (count != dump_written || !dump_in_order)
        fail($sformatf("%s: dump beats %0d in the record, %0d written to memory%s", where, count,
                       dump_written, dump_in_order ? "" : ", not beats 0 up once each"));
      if (want.dump_mode == DUMP_EXACT) begin
        same(where, "dump beats", 64'(count), 64'(want.dump_beats));
      end else if (want.dump_mode == DUMP_CUT_REQUIRED) begin
        if (!cut || count >= want.dump_beats)
          fail($sformatf("%s: dump cut flag %0b with %0d of %0d beats, a cut expected", where,
                         cut, count, want.dump_beats));
        $display("TB_INFO %s: dump cut after %0d of %0d beats", where, count, want.dump_beats);
      end else begin
        if (count > want.dump_beats)
          fail($sformatf("%s: dump beats %0d of %0d", where, count, want.dump_beats));
        if (cut != (count < want.dump_beats))
          fail($sformatf("%s: dump cut flag %0b with %0d of %0d beats", where, cut, count,
                         want.dump_beats));
      end
    end

    // counts and sources, against the model's outcome or another it accepts on its margins
    if (alternatives.exists(next_record - 1) &&
        (want.checks[CHECK_COUNTS] || want.checks[CHECK_SOURCES])) begin
      int outcome;
      int unsigned errors_base;
      int unsigned misses_base;
      errors_base = errors;
      misses_base = misses;
      outcome = -1;
      quiet = 1'b1;
      for (int k = 0; k <= alternatives[next_record-1].size() && outcome < 0; k++) begin
        errors = errors_base;
        misses = misses_base;
        check_outcome(where, k == 0 ? want : alternatives[next_record-1][k-1],
                      outcome_key(next_record - 1, k), beat);
        if (errors == errors_base && misses == misses_base) outcome = k;
      end
      errors = errors_base;
      misses = misses_base;
      quiet  = 1'b0;
      if (outcome > 0) begin
        margin_accepts++;
        $display("TB_INFO %s: counts and sources match the model's outcome %0d on its margins",
                 where, outcome);
      end else if (outcome < 0) begin
        check_outcome(where, want, outcome_key(next_record - 1, 0), beat);
      end
    end else begin
      check_outcome(where, want, outcome_key(next_record - 1, 0), beat);
    end

    // eigenvalues
    if (want.checks[CHECK_EIG]) begin
      for (int unsigned k = 0; k < N; k++) begin
        value = beat[EIG_BEAT+k/4][32*(k%4)+:32];
        difference = longint'($signed(value)) - longint'($signed(want.eig[k]));
        if (difference < 0) difference = -difference;
        if (difference > longint'(want.eig_tol)) begin
          text = $sformatf("%s: eigenvalue %0d is %0d", where, k, $signed(value));
          fail($sformatf("%s, expected %0d +- %0d", text, $signed(want.eig[k]), want.eig_tol));
        end
      end
    end

    // polarization
    if (want.kind == int'(CMPL_RESULT))
      check_polar(where, next_record - 1, beat, want.checks[CHECK_POLAR]);

    // fields that must be zero
    if (want.checks[CHECK_ZERO]) begin
      for (int unsigned i = 0; i < B; i++) begin
        if ((beat[i] & zero_mask[i]) !== '0) begin
          text = $sformatf("%s: beat %0d has 0x%032h", where, i, beat[i] & zero_mask[i]);
          fail($sformatf("%s in unused bits", text));
        end
      end
    end

    // true emitter positions
    if (truths.exists(next_record - 1)) check_truth(where, next_record - 1, beat);

    // cover events
    if (errors == errors_before && misses == misses_before) begin
      event_one_cell = want.tags[TAG_ONE_CELL];
      event_seam = want.tags[TAG_SEAM];
      event_el_edge = want.tags[TAG_EL_EDGE];
      event_all_zero = want.kind == int'(CMPL_RESULT) && beat[0][48+FLAG_ZERO] &&
          beat[0][67:64] == 4'd0 && beat[0][77:72] == 6'd0;
      for (int unsigned k = 0; k < N; k++)
        if (beat[EIG_BEAT+k/4][32*(k%4)+:32] != 32'd0) event_all_zero = 1'b0;
      event_dead = want.kind == int'(CMPL_RESULT) && beat[0][48+FLAG_DEAD];
      event_profile = want.kind == int'(CMPL_PROFILE) && beat[0][48+FLAG_PROFILE];
      event_dump_cut = want.dump_beats != 0 && cut;
      event_dump_whole = want.dump_beats != 0 && !cut && count == want.dump_beats;
      event_track_callable = want.seed_count != SEEDS_UNCHECKED;
      event_track_partial = want.seed_count < M_MAX;
      event_seeds_empty = beat[0][48+FLAG_SEEDS_EMPTY];
      event_truth = truths.exists(next_record - 1);
    end
  endfunction

  // COVARIANCE EXPORT
  // Runs after the record of the same slot was compared, with the export
  // slot as memory holds it, whether a header of this seq was written to the
  // slot since reset and whether every beat of the slot followed it. Cover
  // events fire only when the record and its export both passed.
  function automatic void check_export(input logic [31:0] seq,
                                       input logic [AXI_DATA_W-1:0] header,
                                       input logic [AXI_DATA_W-1:0] beat[X], input bit holds,
                                       input bit whole, input int unsigned errors_before);
    string       where;
    bit          skipped;
    bit          failed;
    bit          written;
    int unsigned wrong;
    export_t     want;
    where   = $sformatf("export of seq %0d", seq);
    skipped = header[48+FLAG_EXPORT_SKIP];
    failed  = header[48+FLAG_EXPORT_ERROR];
    written = 1'b0;

    // no export expected
    if (!exports.exists(seq)) begin
      if (skipped || failed)
        fail($sformatf("%s: skipped flag %0b and error flag %0b, no export was asked for", where,
                       skipped, failed));
      if (holds) fail($sformatf("%s: its slot holds its header, no export was asked for", where));
      return;
    end

    want = exports[seq];
    exports[seq].checked = 1'b1;
    if (want.mode == EXPORT_WRITTEN && skipped)
      fail($sformatf("%s: skipped flag set, expected written", where));
    if (want.mode == EXPORT_SKIPPED && !skipped)
      fail($sformatf("%s: skipped flag clear, expected skipped", where));

    // beats of a written export
    if (!skipped && want.mode != EXPORT_SKIPPED) begin
      written = 1'b1;
      if (!holds)
        fail($sformatf("%s: no header of this seq written to its slot since reset", where));
      else if (!whole) fail($sformatf("%s: not every beat written after its header", where));
      wrong = 0;
      for (int unsigned i = 0; i < X; i++) begin
        if (beat[i] !== want.beat[i]) begin
          if (wrong < 5)
            fail($sformatf("%s: beat %0d is 0x%032h, expected 0x%032h", where, i, beat[i],
                           want.beat[i]));
          else errors++;
          wrong++;
        end
      end
    end else if (holds) begin
      fail($sformatf("%s: skipped flag %0b, and its slot holds its header", where, skipped));
    end

    // counts
    case (want.mode)
      EXPORT_WRITTEN: exports_written++;
      EXPORT_EITHER: if (skipped) exports_either_skipped++; else exports_either_written++;
      default: exports_skipped++;
    endcase

    // cover events
    if (errors == errors_before) begin
      event_export_written = written;
      event_export_skipped = skipped;
      event_export_error = failed;
      event_export_dump = written && header[127:112] != 16'd0;
      event_export_overrun = written && header[48+FLAG_OVERRUN];
    end
  endfunction

  function automatic void check_export_count(input int unsigned count);
    string text;
    text = $sformatf("TB_INFO exports: %0d written as expected, %0d open ones written",
                     exports_written, exports_either_written);
    $display("%s and %0d skipped, %0d skipped as expected", text, exports_either_skipped,
             exports_skipped);
    if (exports_written != count)
      fail($sformatf("%0d exports checked as written, expected %0d", exports_written, count));
  endfunction

  // RESULT STROBE
  function automatic void check_strobe(input logic [15:0] dwell_id, input logic error,
                                       input bit timed, input int unsigned latency);
    expected_t want;
    bit        want_error;
    string     text;
    strobes_seen++;
    if (next_strobe >= expected.size()) begin
      fail($sformatf("result strobe for ID %0d, none expected", dwell_id));
      return;
    end
    want = expected[next_strobe];
    next_strobe++;
    want_error = want.kind != int'(CMPL_RESULT);
    if (dwell_id !== want.dwell_id || error !== want_error) begin
      text = $sformatf("strobe %0d: ID %0d error %0b", next_strobe - 1, dwell_id, error);
      fail($sformatf("%s, expected ID %0d error %0b", text, want.dwell_id, want_error));
    end
    if (want_error || !want.checks[CHECK_LATENCY]) return;
    if (!timed) begin
      fail($sformatf("strobe of ID %0d: last beat %0d never seen", dwell_id, want.last_beat));
      return;
    end
    $display("TB_INFO latency of ID %0d (seq %0d): %0d clocks", dwell_id, want.seq, latency);
    if (!group_latency.exists(want.group)) group_latency[want.group] = latency;
    if (group_latency[want.group] != latency) begin
      text = $sformatf("latency of ID %0d is %0d", dwell_id, latency);
      fail($sformatf("%s, before %0d", text, group_latency[want.group]));
    end
    last_latency = latency;
    have_latency = 1'b1;
  endfunction

  function automatic int unsigned expected_last_beat(input int unsigned index);
    return expected[index].last_beat;
  endfunction

  function automatic bit all_seen();
    return next_record == expected.size() && next_strobe == expected.size();
  endfunction

  function automatic void report();
    string text;
    if (alternatives.size() > 0 || margin_accepts > 0)
      $display("TB_INFO %0d records accepted on the model's margins, %0d with other outcomes",
               margin_accepts, alternatives.size());
    foreach (group_latency[group])
    $display("TB_INFO latency of configuration %0d: %0d clocks", group, group_latency[group]);
    text = $sformatf("TB_INFO polarization: %0d sources checked, %0d", polar_checked, polar_open);
    $display("%s accepted on an open mark, %0d held to the emitter's tilt", text, polar_truth);
    if (track_checked > 0)
      $display("TB_INFO %0d of %0d track records callable", track_callable, track_checked);
    if (miss_limit >= 0) begin
      $display("TB_INFO %0d of %0d records missed a source, %0d allowed", misses, records_checked,
               miss_limit);
      if (misses > miss_limit) fail("too many sources off by more than the angle tolerance");
    end
    if (next_record != expected.size())
      fail($sformatf("%0d of %0d expected records read from memory", next_record, expected.size()));
    if (next_strobe != expected.size())
      fail($sformatf("%0d of %0d expected records committed", next_strobe, expected.size()));
    foreach (exports[seq])
      if (!exports[seq].checked)
        fail($sformatf("export of seq %0d never checked, its record was never read", seq));
  endfunction

endmodule
