// Mutual-coupling correction of the calibrated beats, x' = C x.
module fg_couple
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic               clk_i,
  input logic               rst_ni,
        fg_beat_if.dst      beat,
        fg_cal_if.couple    cal,
        fg_couple_if.couple port
);

  // PIPELINE SHAPE
  localparam int unsigned PHASES = 4;
  localparam int unsigned LANES = (N + PHASES - 1) / PHASES;
  localparam int unsigned HOLD_STAGES = 1;
  localparam int unsigned OPERAND_STAGES = 1;
  localparam int unsigned MULTIPLY_STAGES = 2;
  localparam int unsigned COMBINE_STAGES = 1;
  localparam int unsigned TREE_STAGES = 2;
  localparam int unsigned LIMIT_STAGES = 1;
  localparam int unsigned OUTPUT_STAGES = 1;
  localparam int unsigned CHANNEL_STAGES = OPERAND_STAGES + MULTIPLY_STAGES + COMBINE_STAGES
      + TREE_STAGES + PHASES + LIMIT_STAGES;
  localparam int unsigned FLAG_DELAY = HOLD_STAGES + CHANNEL_STAGES;

  if (HOLD_STAGES + CHANNEL_STAGES + OUTPUT_STAGES != COUPLE_LATENCY) begin : g_latency_match
    $error("fg_couple: COUPLE_LATENCY does not match the pipeline");
  end
  if (N > PHASES * 4) begin : g_size_check
    $error("fg_couple: the channel adder tree takes at most four lanes");
  end

  typedef logic [1:0][SAMPLE_W-1:0] sample_pair_t;  // [0] real, [1] imaginary

  // CONTROL
  logic [             1:0] phase_q;
  logic                    start_q;
  logic [COUPLE_LATENCY:1] valid_q;
  logic [    FLAG_DELAY:1] saturated_q;
  logic                    loaded_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q     <= '0;
      start_q     <= 1'b0;
      valid_q     <= '0;
      saturated_q <= '0;
      loaded_q    <= 1'b0;
    end else begin
      phase_q     <= beat.valid ? 2'd0 : phase_q + 2'd1;
      start_q     <= beat.valid;
      valid_q     <= {valid_q[COUPLE_LATENCY-1:1], beat.valid};
      saturated_q <= {saturated_q[FLAG_DELAY-1:1], beat.valid & beat.saturated};
      loaded_q    <= beat.valid & beat.load;
    end
  end

  assign port.loaded = loaded_q;

  // SETS
  // A beat with load moves the pending set into the active set at the end of
  // its own clock, and its first product reads the active set one clock later.
  logic [N-1:0][N-1:0][1:0][COEF_W-1:0] active;

  fg_couple_sets #(
      .N(N)
  ) u_sets (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_i      (port.write),
      .write_index_i(port.write_index),
      .write_imag_i (port.write_imag),
      .write_data_i (port.write_data),
      .write_strb_i (port.write_strb),
      .read_i       (port.read),
      .read_index_i (port.read_index),
      .read_imag_i  (port.read_imag),
      .read_data_o  (port.read_data),
      .load_i       (beat.valid & beat.load),
      .active_o     (active)
  );

  // HELD BEAT
  // The beat is held in a shift register that moves one channel a clock, so
  // lane j sees channel 4 j + phase. Channels beyond N are zero.
  sample_pair_t [PHASES*LANES-1:0] hold_q;

  always_ff @(posedge clk_i) begin
    if (beat.valid) begin
      for (int n = 0; n < PHASES * LANES; n++) begin
        if (n < N) begin
          hold_q[n] <= {beat.im[n], beat.re[n]};
        end else begin
          hold_q[n] <= '0;
        end
      end
    end else begin
      for (int n = 0; n < PHASES * LANES - 1; n++) begin
        hold_q[n] <= hold_q[n+1];
      end
      hold_q[PHASES*LANES-1] <= '0;
    end
  end

  sample_pair_t [LANES-1:0] lane;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane[j] = hold_q[PHASES*j];
    end
  end

  // CHANNELS
  logic [N-1:0][SAMPLE_W-1:0] channel_re;
  logic [N-1:0][SAMPLE_W-1:0] channel_im;
  logic [N-1:0]               channel_saturated;

  for (genvar m = 0; m < N; m++) begin : g_channel
    fg_couple_channel #(
        .N(N)
    ) u_channel (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .start_i    (start_q),
        .phase_i    (phase_q),
        .lane_i     (lane),
        .row_i      (active[m]),
        .re_o       (channel_re[m]),
        .im_o       (channel_im[m]),
        .saturated_o(channel_saturated[m])
    );
  end

  // OUTPUT
  logic [N-1:0][SAMPLE_W-1:0] re_q;
  logic [N-1:0][SAMPLE_W-1:0] im_q;
  logic                       out_saturated_q;

  always_ff @(posedge clk_i) begin
    re_q <= channel_re;
    im_q <= channel_im;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_saturated_q <= 1'b0;
    end else begin
      out_saturated_q <= saturated_q[FLAG_DELAY] | (valid_q[FLAG_DELAY] & |channel_saturated);
    end
  end

  assign cal.valid     = valid_q[COUPLE_LATENCY];
  assign cal.re        = re_q;
  assign cal.im        = im_q;
  assign cal.saturated = out_saturated_q;

endmodule
