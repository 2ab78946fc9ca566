// Assertions on the coupling correction: spacing, timing, port rules and results.
module fg_couple_chk
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic                                                     clk_i,
  input logic                                                     rst_ni,
  input logic                                                     beat_valid,
  input logic                                                     beat_load,
  input logic [             N-1:0][SAMPLE_W-1:0]                  beat_re,
  input logic [             N-1:0][SAMPLE_W-1:0]                  beat_im,
  input logic                                                     beat_saturated,
  input logic                                                     write,
  input logic [COUPLE_INDEX_W-1:0]                                write_index,
  input logic                                                     read,
  input logic [COUPLE_INDEX_W-1:0]                                read_index,
  input logic [        COEF_W-1:0]                                read_data,
  input logic                                                     loaded,
  input logic [             N-1:0][       N-1:0][1:0][COEF_W-1:0] active,
  input logic                                                     cal_valid,
  input logic [             N-1:0][SAMPLE_W-1:0]                  cal_re,
  input logic [             N-1:0][SAMPLE_W-1:0]                  cal_im,
  input logic                                                     cal_saturated
);

  localparam int unsigned SPACING = 4;
  localparam logic [COUPLE_INDEX_W:0] INDEX_END = (COUPLE_INDEX_W + 1)'(N * N);
  localparam longint SAMPLE_MAX = 32767;
  localparam longint SAMPLE_MIN = -32768;

  typedef logic [N-1:0][N-1:0][1:0][COEF_W-1:0] set_t;

  typedef struct packed {
    logic [N-1:0][SAMPLE_W-1:0] re;
    logic [N-1:0][SAMPLE_W-1:0] im;
    logic                       saturated;
  } result_t;

  function automatic longint rounded(input longint value);
    return (value + (longint'(1) <<< (COEF_FRAC - 1))) >>> COEF_FRAC;
  endfunction

  function automatic logic [SAMPLE_W-1:0] limit(input longint value);
    if (value > SAMPLE_MAX) begin
      return SAMPLE_W'(SAMPLE_MAX);
    end
    if (value < SAMPLE_MIN) begin
      return SAMPLE_W'(SAMPLE_MIN);
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic logic outside(input longint value);
    return value > SAMPLE_MAX || value < SAMPLE_MIN;
  endfunction

  // Reference arithmetic on whole 64-bit values.
  function automatic result_t reference(input logic [N-1:0][SAMPLE_W-1:0] re,
                                        input logic [N-1:0][SAMPLE_W-1:0] im, input logic saturated,
                                        input set_t set);
    result_t result;
    longint  real_sum;
    longint  imag_sum;
    longint  cr;
    longint  ci;
    longint  x_re;
    longint  x_im;
    result.saturated = saturated;
    for (int m = 0; m < N; m++) begin
      real_sum = 0;
      imag_sum = 0;
      for (int n = 0; n < N; n++) begin
        cr       = longint'($signed(set[m][n][0]));
        ci       = longint'($signed(set[m][n][1]));
        x_re     = longint'($signed(re[n]));
        x_im     = longint'($signed(im[n]));
        real_sum = real_sum + cr * x_re - ci * x_im;
        imag_sum = imag_sum + cr * x_im + ci * x_re;
      end
      result.re[m] = limit(rounded(real_sum));
      result.im[m] = limit(rounded(imag_sum));
      if (outside(rounded(real_sum)) || outside(rounded(imag_sum))) begin
        result.saturated = 1'b1;
      end
    end
    return result;
  endfunction

  // INPUT SPACING
  logic [2:0] quiet_q;  // clocks since the last beat, saturating

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      quiet_q <= 3'(SPACING);
    end else if (beat_valid) begin
      quiet_q <= 3'd1;
    end else if (quiet_q < 3'(SPACING)) begin
      quiet_q <= quiet_q + 3'd1;
    end
  end

  a_beat_spacing :
  assert property (@(posedge clk_i) !rst_ni || !beat_valid || quiet_q >= 3'(SPACING));

  // REGISTER PORT
  a_write_index :
  assert property (@(posedge clk_i) !rst_ni || !write || {1'b0, write_index} < INDEX_END);

  a_read_index :
  assert property (@(posedge clk_i) !rst_ni || !read || {1'b0, read_index} < INDEX_END);

  // The register block refuses coupling writes from the commit to the load.
  a_write_not_at_load :
  assert property (@(posedge clk_i) !rst_ni || !(write && beat_valid && beat_load));

  logic [COUPLE_READ_LATENCY:1] read_age_q;
  logic                         running_q;  // out of reset in the previous clock
  logic [           COEF_W-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_age_q <= '0;
    end else begin
      read_age_q <= {read_age_q[COUPLE_READ_LATENCY-1:1], read};
    end
    running_q   <= rst_ni;
    read_data_q <= read_data;
  end

  a_read_data_held :
  assert property (@(posedge clk_i)
    !rst_ni || !running_q || read_age_q[COUPLE_READ_LATENCY] || read_data == read_data_q);

  // LOAD
  logic load_q;
  set_t active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      load_q <= 1'b0;
    end else begin
      load_q <= beat_valid & beat_load;
    end
    active_q <= active;
  end

  a_loaded :
  assert property (@(posedge clk_i) !rst_ni || loaded == load_q);

  a_active_stable :
  assert property (@(posedge clk_i) !rst_ni || !running_q || load_q || active == active_q);

  // OUTPUT
  logic [COUPLE_LATENCY:1] age_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= {age_q[COUPLE_LATENCY-1:1], beat_valid};
    end
  end

  a_latency :
  assert property (@(posedge clk_i) !rst_ni || cal_valid == age_q[COUPLE_LATENCY]);

  a_saturated_valid :
  assert property (@(posedge clk_i) !rst_ni || cal_valid || !cal_saturated);

  // The beat is corrected with the set that is active in the clock after it,
  // which a load in the beat's own clock has already replaced.
  logic    [             N-1:0][SAMPLE_W-1:0] re_q;
  logic    [             N-1:0][SAMPLE_W-1:0] im_q;
  logic                                       saturated_q;
  result_t [COUPLE_LATENCY-2:0]               expect_q;

  always_ff @(posedge clk_i) begin
    if (beat_valid) begin
      re_q        <= beat_re;
      im_q        <= beat_im;
      saturated_q <= beat_saturated;
    end
    if (age_q[1]) begin
      expect_q[0] <= reference(re_q, im_q, saturated_q, active);
    end
    for (int s = 1; s < COUPLE_LATENCY - 1; s++) begin
      expect_q[s] <= expect_q[s-1];
    end
  end

  a_result :
  assert property (@(posedge clk_i)
    !rst_ni || !cal_valid
    || (cal_re == expect_q[COUPLE_LATENCY-2].re && cal_im == expect_q[COUPLE_LATENCY-2].im
        && cal_saturated == expect_q[COUPLE_LATENCY-2].saturated));

endmodule

bind fg_couple fg_couple_chk #(
    .N(N)
) u_couple_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .beat_valid    (beat.valid),
    .beat_load     (beat.load),
    .beat_re       (beat.re),
    .beat_im       (beat.im),
    .beat_saturated(beat.saturated),
    .write         (port.write),
    .write_index   (port.write_index),
    .read          (port.read),
    .read_index    (port.read_index),
    .read_data     (port.read_data),
    .loaded        (port.loaded),
    .active        (active),
    .cal_valid     (cal.valid),
    .cal_re        (cal.re),
    .cal_im        (cal.im),
    .cal_saturated (cal.saturated)
);
