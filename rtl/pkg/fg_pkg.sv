// Shared widths, limits and record types of the direction finder.
package fg_pkg;

  // BUILD LIMITS
  localparam int unsigned N_MAX = 16;  // elements, large build
  localparam int unsigned K_MAX = N_MAX / 2;
  localparam int unsigned M_LIMIT = 6;  // sources, large build
  localparam int unsigned PROFILES = 4;
  localparam int unsigned PROFILE_W = 2;
  localparam int unsigned QUEUE_DEPTH = 16;
  localparam int unsigned SLOTS = 32;
  localparam int unsigned SLOT_W = 5;

  // SAMPLE AND ARITHMETIC WIDTHS
  localparam int unsigned SAMPLE_W = 16;
  localparam int unsigned COEF_W = 18;
  localparam int unsigned COEF_FRAC = 16;
  localparam int unsigned Y_W = 18;
  localparam int unsigned ACC_W = 50;
  localparam int unsigned MANT_W = 24;
  localparam int unsigned EXP_W = 6;
  localparam int unsigned JAC_W = 32;  // Jacobi storage word
  localparam int unsigned JAC_FRAC = 4;  // guard bits below the mantissa LSB
  localparam int unsigned JAC_ITER_V = 28;  // vectoring iterations
  localparam int unsigned JAC_ITER_R = 28;  // rotation iterations, direction bits
  localparam int unsigned JAC_V_FRAC = 30;  // eigenvector storage fraction bits
  localparam int unsigned EIG_W = 32;
  localparam int unsigned EVEC_W = 26;  // eigenvector read port of the Jacobi unit
  localparam int unsigned EVEC_FRAC = 24;
  localparam int unsigned VEC_W = 18;  // steering terms, pointing cosines and sines
  localparam int unsigned VEC_FRAC = 17;
  localparam int unsigned G_W = 22;  // pointing terms cos^2, cos sin, sin^2
  localparam int unsigned G_FRAC = 21;
  localparam int unsigned COL_W = 25;  // folded subspace columns
  localparam int unsigned COL_FRAC = 24;
  localparam int unsigned GUARD_SHIFT = 19;  // folded products are scaled by 1 - 2^-GUARD_SHIFT
  localparam int unsigned SPREAD_FLOOR_SHIFT = 20;  // F_pol = 2^-20 K (g00 + g11) / det G0
  localparam int unsigned RECIP_W = 32;  // reciprocal of det G, mantissa
  localparam int unsigned RECIP_SHIFT_W = 6;
  localparam int unsigned PCODE_W = 32;  // spectrum code, exponent over fraction
  localparam int unsigned PCODE_EXP_W = 8;
  localparam int unsigned PCODE_FRAC_W = PCODE_W - PCODE_EXP_W;
  localparam int unsigned PCODE_BIAS = 160;  // P = 2^(E - 160) (1 + F 2^-24)
  localparam int unsigned ANGLE_W = 16;  // 0.01 degree
  localparam int unsigned TIME_W = 64;  // snapshots
  localparam int unsigned LEN_W = 17;  // 64 to 65,536 snapshots
  localparam int unsigned DECIM_W = 9;  // 1 to 256
  localparam int unsigned RHO_W = 16;  // wavelengths, unsigned
  localparam int unsigned RHO_FRAC = 12;
  localparam int unsigned SWEEP_W = 4;
  localparam int unsigned SRC_W = 3;  // source count field, 0 is automatic
  localparam int unsigned DIM_W = 4;  // subspace dimension r
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned ID_W = 16;
  localparam int unsigned THRESH_W = 16;  // automatic-count multiple, 8 fraction bits
  localparam int unsigned FLOOR_W = 32;
  localparam int unsigned DEAD_W = 16;
  localparam int unsigned META_W = 16;  // search point tag, opaque to steer and spec
  localparam int unsigned SEP_W = 6;  // merge separation, fine steps
  localparam int unsigned POL_RATIO_W = 16;  // mu1 / mu2 limit, 16 fraction bits
  localparam int unsigned DUMP_BEATS_W = 16;  // dump beats written, in the record
  localparam int unsigned POL_W = 64;  // polarization state of a source, as in the record

  // PIPELINE
  localparam int unsigned INGEST_LATENCY = 4;  // beat on s_axis to snap.valid
  localparam int unsigned STEER_LATENCY = 32;  // point to steering terms
  localparam int unsigned CAL_LATENCY = 7;  // presented beat to calibrated beat
  localparam int unsigned COUPLE_LATENCY = 13;  // calibrated beat to coupled beat
  localparam int unsigned COUPLE_READ_LATENCY = 2;  // coefficient read to read data
  localparam int unsigned COUPLE_INDEX_W = $clog2(N_MAX * N_MAX);  // coefficient N m + n
  localparam int unsigned SPEC_SINGLE_W = 23;  // widest spectrum multiplier operand without digits
  localparam int unsigned SPEC_COLUMN_SINGLE_W = 25;  // the same for the W products of the columns

  // GRID LIMITS
  localparam int unsigned AZ_COUNT_W = 10;  // up to 1,023 coarse columns
  localparam int unsigned EL_COUNT_W = 7;  // up to 127 coarse rows
  localparam int unsigned EL_ROWS_MAX = 64;  // line buffer depth
  localparam int unsigned WIN_W = 7;  // window size, odd, up to 127
  localparam int unsigned FULL_CIRCLE = 36000;

  // BUS WIDTHS
  localparam int unsigned AXI_ADDR_W = 40;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned RECORD_BYTES = 256;  // ring slot pitch

  // RECORD FLAGS
  localparam int unsigned FLAG_W = 16;
  localparam int unsigned FLAG_LATE = 0;
  localparam int unsigned FLAG_OVERRUN = 1;
  localparam int unsigned FLAG_GAP = 2;
  localparam int unsigned FLAG_OVERRANGE = 3;
  localparam int unsigned FLAG_TIME_LOAD = 4;
  localparam int unsigned FLAG_RATE = 5;
  localparam int unsigned FLAG_DEAD = 6;
  localparam int unsigned FLAG_ZERO = 7;
  localparam int unsigned FLAG_DUMP_CUT = 8;
  localparam int unsigned FLAG_DETG_LOW = 9;
  localparam int unsigned FLAG_NOISE_FORM = 10;
  localparam int unsigned FLAG_PROFILE = 11;
  localparam int unsigned FLAG_EXPORT_SKIP = 12;
  localparam int unsigned FLAG_EXPORT_ERROR = 13;
  localparam int unsigned FLAG_TRACK = 14;
  localparam int unsigned FLAG_SEEDS_EMPTY = 15;

  // DESCRIPTOR
  typedef struct packed {
    logic [ID_W-1:0]      dwell_id;
    logic                 track;  // fine windows on the seed table, no coarse pass
    logic                 cov_export;  // covariance export requested
    logic                 dump;
    logic [SWEEP_W-1:0]   sweeps;
    logic [SRC_W-1:0]     sources;
    logic [PROFILE_W-1:0] profile;
    logic [RHO_W-1:0]     rho;
    logic [DECIM_W-1:0]   decim;
    logic [LEN_W-1:0]     snapshots;
    logic [TIME_W-1:0]    start_time;
  } desc_t;

  // GRID PROFILE
  typedef struct packed {
    logic                  full_circle;  // az_step * az_count == 36000
    logic [WIN_W-1:0]      recentre_along;  // 0 skips the re-centre pass
    logic [WIN_W-1:0]      recentre_across;
    logic [WIN_W-1:0]      fine_size;
    logic [ANGLE_W-1:0]    fine_step;
    logic [WIN_W-1:0]      mid_size;  // 0 skips the middle pass
    logic [ANGLE_W-1:0]    mid_step;
    logic [EL_COUNT_W-1:0] el_count;
    logic [ANGLE_W-1:0]    el_step;
    logic [ANGLE_W-1:0]    el_start;
    logic [AZ_COUNT_W-1:0] az_count;
    logic [ANGLE_W-1:0]    az_step;
    logic [ANGLE_W-1:0]    az_start;
  } grid_t;

  // THRESHOLDS AND FLOORS
  typedef struct packed {
    logic [ANGLE_W-1:0]     pol_el_min;  // lowest elevation of a determined polarization
    logic [POL_RATIO_W-1:0] pol_ratio;
    logic [SEP_W-1:0]       merge_sep;  // fine steps, 0 merges only equal coordinates
    logic                   count_rule;  // 1 counts sources against the N-Mmax noise mean
    logic [FLOOR_W-1:0]     depth_thresh;  // spectrum code below which a valley is a source
    logic [DEAD_W-1:0]      dead_floor;
    logic [FLOOR_W-1:0]     signal_floor;
    logic [FLOOR_W-1:0]     noise_floor;
    logic [THRESH_W-1:0]    auto_thresh;
  } thresh_t;

  // DWELL CONTEXT, CAPTURED AT START AND CARRIED TO THE RECORD
  typedef struct packed {
    logic [31:0]                      end_cycle;  // cycle count when the last snapshot was on the port
    logic [FLAG_W-1:0]                flags;
    logic [TIME_W-1:0]                end_time;
    logic [K_MAX-1:0][ANGLE_W-1:0]    alpha;
    thresh_t                          thresh;
    grid_t                            grid;
    desc_t                            desc;
    logic [SEQ_W-1:0]                 seq;
  } ctx_t;

  // RECORD CONTENT
  typedef struct packed {
    logic [31:0]                     end_cycle;  // not written out, feeds the latency register
    logic [SEQ_W-1:0]                seed_seq;  // seed table of a track dwell
    logic [DUMP_BEATS_W-1:0]         dump_beats;
    logic [M_LIMIT-1:0][POL_W-1:0]   pol;
    logic [N_MAX-1:0][EIG_W-1:0]     eig;  // descending
    logic [M_LIMIT-1:0][PCODE_W-1:0] depth;
    logic [M_LIMIT-1:0][ANGLE_W-1:0] el;
    logic [M_LIMIT-1:0][ANGLE_W-1:0] az;
    logic [TIME_W-1:0]               end_time;
    logic [TIME_W-1:0]               start_time;
    logic [LEN_W-1:0]                snapshots;
    logic [EXP_W-1:0]                exponent;
    logic [DIM_W-1:0]                dim;
    logic [DIM_W-1:0]                sources;
    logic [FLAG_W-1:0]               flags;
    logic [ID_W-1:0]                 dwell_id;
    logic [SEQ_W-1:0]                seq;
  } record_t;

  // POLARIZATION FIELD OF A SOURCE
  localparam int unsigned MU_CODE_W = 16;  // pencil eigenvalue code

  typedef struct packed {
    logic [MU_CODE_W-1:0] mu2;
    logic [MU_CODE_W-1:0] mu1;
    logic [12:0]          zero;
    logic                 el_mark;
    logic                 spread_mark;
    logic                 ratio_mark;
    logic [ANGLE_W-1:0]   tilt;  // 0.01 degree, 0 when a mark is set
  } pol_state_t;

  // COVARIANCE EXPORT HEADER, BEAT 0
  localparam logic [FLAG_W-1:0] EXPORT_HEADER_FLAGS = FLAG_W'(8'hFC);  // gap to zero

  typedef struct packed {
    logic [30:0]       zero_top;
    logic [LEN_W-1:0]  snapshots;
    logic [1:0]        zero_exponent;
    logic [EXP_W-1:0]  exponent;
    logic [7:0]        zero_counts;  // source count and r in the record
    logic [FLAG_W-1:0] flags;
    logic [ID_W-1:0]   dwell_id;
    logic [SEQ_W-1:0]  seq;
  } export_header_t;

  // CONFIGURATION SET APPLIED AT DWELL START
  typedef struct packed {
    logic [N_MAX-1:0][1:0][COEF_W-1:0] cal;  // [n][0] real, [n][1] imaginary
    logic [K_MAX-1:0][ANGLE_W-1:0]     alpha;
    thresh_t                           thresh;
    grid_t [PROFILES-1:0]              grid;
  } dwell_cfg_t;

  // COMPLETION KINDS
  typedef enum logic [1:0] {
    CMPL_RESULT  = 2'd0,
    CMPL_LATE    = 2'd1,
    CMPL_OVERRUN = 2'd2,
    CMPL_PROFILE = 2'd3
  } cmpl_kind_e;

  // PUSH RESPONSE
  typedef enum logic [2:0] {
    PUSH_OK        = 3'd0,
    PUSH_FULL      = 3'd1,
    PUSH_NO_SLOT   = 3'd2,
    PUSH_RANGE     = 3'd3
  } push_resp_e;

  // Number of 128-bit beats in a record of a build.
  function automatic int unsigned record_beats(input int unsigned n, input int unsigned m);
    return 3 + 2 * ((m + 1) / 2) + (n + 3) / 4;
  endfunction

  // Number of 128-bit beats in a covariance export: header, then two entries a beat.
  localparam int unsigned EXPORT_HEADER_BEATS = 2;

  function automatic int unsigned export_beats(input int unsigned n);
    return EXPORT_HEADER_BEATS + (n * (n + 1) / 2 + 1) / 2;
  endfunction

  // Steering terms to spectrum code, in clocks.
  function automatic int unsigned spec_latency(input int unsigned n, input int unsigned spec_ii);
    return 24 + ((spec_ii > 1) ? 4 : 0) + $clog2(n) + $clog2(n / 2);
  endfunction

  // Issued point to its polarization state, in clocks.
  function automatic int unsigned pol_latency(input int unsigned n, input int unsigned spec_ii);
    return STEER_LATENCY + spec_latency(n, spec_ii) + 72 - 2 * spec_ii;
  endfunction

  // Product bank with operands of up to single_w bits left whole, operands to products, in clocks.
  function automatic int unsigned spec_mul_latency_at(input int unsigned a_w,
                                                      input int unsigned b_w, input bit share,
                                                      input int unsigned single_w);
    return ((a_w > single_w || b_w > single_w) ? 4 : 2) + (share ? 1 : 0);
  endfunction

  // Product bank of the spectrum unit, operands to products, in clocks.
  function automatic int unsigned spec_mul_latency(input int unsigned a_w, input int unsigned b_w,
                                                   input bit share);
    return spec_mul_latency_at(a_w, b_w, share, SPEC_SINGLE_W);
  endfunction

  // W column of the spectrum unit, steering terms to the column's two sums, in clocks.
  function automatic int unsigned spec_wcol_latency(input int unsigned k, input bit share);
    return 1 + spec_mul_latency_at(COL_W, VEC_W, share, SPEC_COLUMN_SINGLE_W) + $clog2(2 * k);
  endfunction

  // Code step of the spectrum unit, determinant squares to registered code, in clocks.
  function automatic int unsigned spec_code_latency(input int unsigned mant_w,
                                                    input int unsigned recip_top_w,
                                                    input bit share);
    return 3 + spec_mul_latency(mant_w + 1, recip_top_w + 1, share) + 1;
  endfunction

  // Leading zeros of the low width bits of a word, width when they are all zero.
  function automatic int unsigned leading_zeros(input logic [127:0] value,
                                                input int unsigned width);
    int unsigned count;
    count = width;
    for (int index = 0; index < 128; index++) begin
      if (index < width && value[index]) begin
        count = width - 1 - index;
      end
    end
    return count;
  endfunction

  // Record of a dwell that never reached the search, from its context.
  function automatic record_t error_record(input ctx_t ctx, input logic [FLAG_W-1:0] flags);
    record_t record;
    record            = '0;
    record.seq        = ctx.seq;
    record.dwell_id   = ctx.desc.dwell_id;
    record.flags      = ctx.flags | flags;
    record.snapshots  = ctx.desc.snapshots;
    record.start_time = ctx.desc.start_time;
    record.end_time   = ctx.end_time;
    record.end_cycle  = ctx.end_cycle;
    return record;
  endfunction

endpackage
