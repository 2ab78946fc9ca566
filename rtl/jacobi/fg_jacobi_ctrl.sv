// Load window, step schedule and result hold of the Jacobi unit.
module fg_jacobi_ctrl
  import fg_pkg::*;
#(
  parameter int unsigned N = 16,
  parameter int unsigned LOAD_CLOCKS = N * (N + 1) / 2,
  parameter int unsigned BEGIN_AT = 2,  // step clock of the vectoring start
  parameter int unsigned ANGLE_AT = 31,  // step clock of the angle load
  parameter int unsigned SECOND_AT = 65,  // step clock of the first second-pass issue
  parameter int unsigned STEP_CLOCKS = 114,
  localparam int unsigned SLOTS_W = $clog2(3 * N),
  localparam int unsigned STEP_W = $clog2(STEP_CLOCKS),
  localparam int unsigned IDX_W = $clog2(N),
  localparam int unsigned LOAD_W = $clog2(LOAD_CLOCKS)
) (
  input  logic               clk_i,
  input  logic               rst_ni,
  input  logic               start_i,
  input  logic [SWEEP_W-1:0] sweeps_i,
  input  logic               release_i,
  output logic               ready_o,
  output logic               load_o,     // matrix entries are taken
  output logic               begin_o,    // vectoring starts on the diagonal blocks
  output logic               angle_o,    // vectoring result is captured
  output logic               issue_o,
  output logic [SLOTS_W-1:0] slot_o,
  output logic               permute_o,
  output logic               done_o
);

  localparam int unsigned MIN_SWEEPS = 2;
  localparam int unsigned MAX_SWEEPS = 8;
  localparam int unsigned VEC_END = ANGLE_AT + 2 * N;
  localparam int unsigned SECOND_END = SECOND_AT + N;

  typedef enum logic [1:0] {
    IDLE   = 2'd0,
    LOAD   = 2'd1,
    ROTATE = 2'd2,
    HOLD   = 2'd3
  } state_e;

  state_e state_q;
  logic [LOAD_W-1:0] load_count_q;
  logic [STEP_W-1:0] step_clock_q;
  logic [IDX_W-1:0] step_q;
  logic [SWEEP_W-1:0] sweep_q;
  logic [SWEEP_W-1:0] sweeps_q;
  logic step_end;
  logic sweep_end;

  initial begin
    assert (SECOND_AT >= VEC_END)
    else $fatal(1, "fg_jacobi_ctrl: second pass at %0d overlaps eigenvector issue", SECOND_AT);
  end

  // SWEEP COUNT
  // Out-of-range counts are refused at the push. Clamp anyway so that a bad
  // descriptor can never hang the stage.
  logic [SWEEP_W-1:0] sweeps_clamped;

  always_comb begin
    sweeps_clamped = sweeps_i;
    if (sweeps_i < SWEEP_W'(MIN_SWEEPS)) begin
      sweeps_clamped = SWEEP_W'(MIN_SWEEPS);
    end else if (sweeps_i > SWEEP_W'(MAX_SWEEPS)) begin
      sweeps_clamped = SWEEP_W'(MAX_SWEEPS);
    end
  end

  // STATE
  logic load_last;
  logic load_end;  // last clock of the load window
  logic rotate;

  assign load_last = load_count_q == LOAD_W'(LOAD_CLOCKS - 1);
  assign load_end  = load_o && load_last;
  assign rotate    = state_q == ROTATE;
  assign step_end  = step_clock_q == STEP_W'(STEP_CLOCKS - 1);
  assign sweep_end = step_q == IDX_W'(N - 2);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q  <= IDLE;
      sweeps_q <= SWEEP_W'(MIN_SWEEPS);
    end else begin
      unique case (state_q)
        IDLE: begin
          if (start_i) begin
            state_q  <= LOAD;
            sweeps_q <= sweeps_clamped;
          end
        end

        LOAD: begin
          if (load_last) begin
            state_q <= ROTATE;
          end
        end

        ROTATE: begin
          if (step_end && sweep_end && sweep_q == sweeps_q - 1'b1) begin
            state_q <= HOLD;
          end
        end

        HOLD: begin
          if (release_i) begin
            state_q <= IDLE;
          end
        end

        default: state_q <= IDLE;
      endcase
    end
  end

  // COUNTERS
  // Each counter has one enable and one data select. As branches of the
  // state case they gave the equivalence check's reference an x behind the
  // enable, which the check refuses.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_count_q <= '0;
    end else if (load_o || (ready_o && start_i)) begin
      load_count_q <= load_o ? load_count_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_clock_q <= '0;
    end else if (rotate || load_end) begin
      step_clock_q <= (rotate && !step_end) ? step_clock_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if ((rotate && step_end) || load_end) begin
      step_q <= (rotate && !sweep_end) ? step_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      sweep_q <= '0;
    end else if ((rotate && step_end && sweep_end) || load_end) begin
      sweep_q <= rotate ? sweep_q + 1'b1 : '0;
    end
  end

  // STEP SCHEDULE
  // First pass and eigenvector slots issue back to back from the angle load,
  // the second pass once the first pass has been written back.
  logic in_first;
  logic in_second;

  assign in_first  = step_clock_q >= STEP_W'(ANGLE_AT) && step_clock_q < STEP_W'(VEC_END);
  assign in_second = step_clock_q >= STEP_W'(SECOND_AT) && step_clock_q < STEP_W'(SECOND_END);

  always_comb begin
    slot_o = '0;
    if (in_first) begin
      slot_o = SLOTS_W'(step_clock_q - STEP_W'(ANGLE_AT));
    end else if (in_second) begin
      slot_o = SLOTS_W'(step_clock_q - STEP_W'(SECOND_AT) + STEP_W'(2 * N));
    end
  end

  assign ready_o = state_q == IDLE;
  assign load_o = state_q == LOAD;
  assign begin_o = state_q == ROTATE && step_clock_q == STEP_W'(BEGIN_AT);
  assign angle_o = state_q == ROTATE && step_clock_q == STEP_W'(ANGLE_AT);
  assign issue_o = state_q == ROTATE && (in_first || in_second);
  assign permute_o = state_q == ROTATE && step_end;
  assign done_o = state_q == HOLD;

endmodule
