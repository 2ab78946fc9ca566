// Miter of the coupling correction against a copy with one fault.
module fg_couple_miter
  import fg_pkg::*;
#(
  parameter int unsigned N = 6
) (
  input logic                             clk_i,
  input logic                             rst_ni,
  input logic                             beat_valid_i,
  input logic                             beat_load_i,
  input logic [N-1:0][SAMPLE_W-1:0]       beat_re_i,
  input logic [N-1:0][SAMPLE_W-1:0]       beat_im_i,
  input logic                             beat_saturated_i,
  input logic                             write_i,
  input logic [COUPLE_INDEX_W-1:0]        write_index_i,
  input logic                             write_imag_i,
  input logic [COEF_W-1:0]                write_data_i,
  input logic [2:0]                       write_strb_i,
  input logic                             read_i,
  input logic [COUPLE_INDEX_W-1:0]        read_index_i,
  input logic                             read_imag_i
);

  // BOTH SIDES
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) gold_cal ();
  fg_cal_if #(.N(N)) gate_cal ();
  fg_couple_if gold_port ();
  fg_couple_if gate_port ();

  assign beat.valid = beat_valid_i;
  assign beat.load = beat_load_i;
  assign beat.re = beat_re_i;
  assign beat.im = beat_im_i;
  assign beat.saturated = beat_saturated_i;

  assign gold_port.write = write_i;
  assign gold_port.write_index = write_index_i;
  assign gold_port.write_imag = write_imag_i;
  assign gold_port.write_data = write_data_i;
  assign gold_port.write_strb = write_strb_i;
  assign gold_port.read = read_i;
  assign gold_port.read_index = read_index_i;
  assign gold_port.read_imag = read_imag_i;
  assign gate_port.write = write_i;
  assign gate_port.write_index = write_index_i;
  assign gate_port.write_imag = write_imag_i;
  assign gate_port.write_data = write_data_i;
  assign gate_port.write_strb = write_strb_i;
  assign gate_port.read = read_i;
  assign gate_port.read_index = read_index_i;
  assign gate_port.read_imag = read_imag_i;

  fg_couple #(
      .N(N)
  ) u_gold (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat  (beat),
      .cal   (gold_cal),
      .port  (gold_port)
  );

  gate_fg_couple #(
      .N(N)
  ) u_gate (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .beat  (beat),
      .cal   (gate_cal),
      .port  (gate_port)
  );

  // ENVIRONMENT
  // Reset in the first clock, beats at least four clocks apart and only out
  // of reset, a load only with a beat, no write in the clock of a load, and
  // indices below N * N.
  logic       started = 1'b0;
  logic [2:0] since_beat = 3'd4;

  always @(posedge clk_i) begin
    started <= 1'b1;
    if (beat_valid_i) begin
      since_beat <= 3'd1;
    end else if (since_beat < 3'd4) begin
      since_beat <= since_beat + 3'd1;
    end
  end

  always @* begin
    if (!started) assume (!rst_ni);
    if (beat_valid_i) assume (rst_ni && since_beat == 3'd4);
    if (beat_load_i) assume (beat_valid_i);
    if (write_i) assume (!beat_load_i);
    assume (int'(write_index_i) < N * N);
    assume (int'(read_index_i) < N * N);
  end

  // OUTPUTS AGREE
  // The samples of the coupled beat are compared in the clocks of cal.valid
  // only, because the sequencer takes them only with the marks of a beat,
  // which meet cal.valid. The saturation flag is compared in every clock.
  always @* begin
    if (started) begin
      assert (gold_cal.valid == gate_cal.valid);
      assert (gold_cal.saturated == gate_cal.saturated);
      if (gold_cal.valid) begin
        assert (gold_cal.re == gate_cal.re);
        assert (gold_cal.im == gate_cal.im);
      end
      assert (gold_port.read_data == gate_port.read_data);
      assert (gold_port.loaded == gate_port.loaded);
    end
  end

endmodule
