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
  localparam int unsigned CHECK_POLAR = 6;  // zero polarization fields beyond M
  localparam int unsigned CHECK_CONDITIONS = 7;  // M, r, sources and polarization after the run

  // KINDS OF EXPECTED LINES
  localparam int unsigned KIND_TRUTH = 11;  // true emitter positions of the record before

  // SEEDS OF A TRACK RECORD
  localparam int unsigned SEEDS_UNCHECKED = 'hFF;  // seed count when the seeds are not checked
  localparam int unsigned TRUTH_MAX = 16;  // positions on one truth line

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
  // track dwell takes from it.
  typedef struct {
    int unsigned sources;
    logic [15:0] az[M_LIMIT];
    logic [15:0] el[M_LIMIT];
  } block_record_t;

  expected_t expected[$];
  truth_t truths[int unsigned][$];  // by record
  block_record_t block_records[logic [31:0]];  // by sequence number, since reset
  logic [31:0] table_seq = '0;  // seed table as the block's own records leave it
  int unsigned table_sources = 0;
  int unsigned track_checked = 0;  // track records, since reset
  int unsigned track_model_seeds = 0;  // of them, on the seeds the model assumed
  int unsigned conditions_left = 0;  // results left to the check after the run
  int records_file = 0;  // every record read, for the check after the run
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
      if (record.kind > 32'hFF) begin
        fail($sformatf("line of kind 0x%0h for seq %0d in %s", record.kind, record.seq, path));
        break;
      end
      expected.push_back(record);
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

  // Drop what has not been seen, for a reset in mid-traffic.
  function automatic void restart();
    expected.delete();
    truths.delete();
    block_records.delete();
    table_seq = '0;
    table_sources = 0;
    track_checked = 0;
    track_model_seeds = 0;
    if (records_file != 0) $fdisplay(records_file, "reset");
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
    $display("TB_ERROR %s", text);
    errors++;
  endfunction

  function automatic void open_records(input string path);
    records_file = $fopen(path, "w");
    if (records_file == 0) fail($sformatf("records: cannot write %s", path));
  endfunction

  // One line per record: seq and the B beats, beat 0 first.
  function automatic void write_record(input logic [31:0] seq,
                                       input logic [AXI_DATA_W-1:0] beat[B]);
    string line;
    if (records_file == 0) return;
    line = $sformatf("%08h", seq);
    for (int unsigned i = 0; i < B; i++) line = {line, $sformatf(" %032h", beat[i])};
    $fdisplay(records_file, "%s", line);
    $fflush(records_file);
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

  // COUNTS AND SOURCES
  function automatic bit source_near(input logic [63:0] field, input logic [15:0] az,
                                     input logic [15:0] el, input int unsigned tolerance);
    return angle_distance(int'(field[15:0]), int'(az), 1'b1) <= tolerance &&
        angle_distance(int'(field[31:16]), int'(el), 1'b0) <= tolerance;
  endfunction

  function automatic void check_sources(input string where, input expected_t want,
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

    // sources, matched by position within the angle tolerance of the expected point, with
    // the code in its range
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
          if (found) begin
            matched[h] = 1'b1;
            if (h != j)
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
          $display("TB_MISS %s", text);
        end else if (!found) begin
          fail(text);
        end
      end
      if (errors != errors_before || misses != misses_before) begin
        for (int unsigned h = 0; h < M_MAX; h++) begin
          logic [63:0] field;
          field = beat[2+h/2][64*(h%2)+:64];
          $display("TB_INFO %s: source %0d in memory (%0d, %0d) code 0x%08h", where, h,
                   field[15:0], field[31:16], field[63:32]);
        end
      end
    end
  endfunction

  // POLARIZATION BEYOND THE COUNT
  function automatic void check_polar(input string where, input logic [AXI_DATA_W-1:0] beat[B]);
    int unsigned count;
    logic [63:0] field;
    count = int'(beat[0][67:64]);
    for (int unsigned j = count; j < M_MAX; j++) begin
      field = beat[POLAR_BEAT+j/2][64*(j%2)+:64];
      if (field !== 64'h0)
        fail($sformatf("%s: polarization 0x%016h in slot %0d beyond M", where, field, j));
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

  // The seed table as the block's own results leave it, by the table rules of
  // the specification. Reset leaves it empty with sequence number 0.
  function automatic void update_table(input logic [AXI_DATA_W-1:0] beat[B]);
    int unsigned sources;
    logic [15:0] flags;
    sources = int'(beat[0][67:64]);
    flags   = beat[0][63:48];
    if (sources >= 1) begin
      table_seq = beat[0][31:0];
      table_sources = sources;
    end else if (!flags[FLAG_TRACK] && !flags[FLAG_DEAD] && !flags[FLAG_ZERO] &&
                 !flags[FLAG_DETG_LOW]) begin
      table_seq = beat[0][31:0];
      table_sources = 0;
    end
  endfunction

  // Whether the seeds the model assumed are those of the block's own table.
  function automatic bit model_seeds(input expected_t want);
    block_record_t seed;
    if (table_sources != want.seed_count) return 1'b0;
    if (want.seed_count == 0) return 1'b1;
    seed = block_records[table_seq];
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
    logic [31:0]                  want_seed_seq;
    logic [15:0]                  want_flags;
    errors_before = errors;
    misses_before = misses;
    write_record(seq, beat);
    if (next_record >= expected.size()) begin
      fail($sformatf("record seq %0d read from memory, none expected", seq));
      return;
    end
    want = expected[next_record];
    next_record++;
    records_checked++;
    where = $sformatf("record seq %0d (ID %0d)", want.seq, want.dwell_id);

    // A track record names the seed table that the block's own earlier results
    // leave, and its counts, sources and polarization are checked after the run
    // on the seeds of that table.
    want_seed_seq = want.seed_seq;
    want_flags = want.flags;
    if (want.seed_count != SEEDS_UNCHECKED) begin
      track_checked++;
      want_seed_seq = table_seq;
      want_flags[FLAG_SEEDS_EMPTY] = table_sources == 0;
      if (model_seeds(want)) begin
        track_model_seeds++;
      end else begin
        $display("TB_INFO %s: seeds of the block's record of seq %0d differ from the model's",
                 where, table_seq);
        if (!want.checks[CHECK_CONDITIONS] &&
            (want.checks[CHECK_COUNTS] || want.checks[CHECK_SOURCES]))
          fail($sformatf("%s: counts and sources expected on other seeds", where));
      end
    end
    keep_block_record(beat);
    if (want.kind == int'(CMPL_RESULT)) update_table(beat);
    if (want.checks[CHECK_CONDITIONS]) conditions_left++;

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
    same(where, "seq", 64'(beat[0][31:0]), 64'(want.seq));
    same(where, "seed seq", 64'(beat[SEED_BEAT][31:0]), 64'(want_seed_seq));
    if (want.checks[CHECK_HEADER])
      same(where, "flags", 64'(beat[0][63:48] & want.flag_mask), 64'(want_flags & want.flag_mask));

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

    // counts and sources
    check_sources(where, want, beat);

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

    // polarization beyond the count
    if (want.kind == int'(CMPL_RESULT)) check_polar(where, beat);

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
    if (conditions_left > 0)
      $display("TB_INFO %0d results left to the condition check after the run", conditions_left);
    foreach (group_latency[group])
    $display("TB_INFO latency of configuration %0d: %0d clocks", group, group_latency[group]);
    if (track_checked > 0)
      $display("TB_INFO %0d track records since the last reset, %0d of them on the model's seeds",
               track_checked, track_model_seeds);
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
    if (records_file != 0) $fclose(records_file);
    records_file = 0;
  endfunction

endmodule
