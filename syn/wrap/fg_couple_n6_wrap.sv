// Layout top of the coupling correction reduced to six elements.
module fg_couple_n6_wrap
  import fg_pkg::*;
#(
    parameter int unsigned N = 6
) (
    input logic clk_i,
    input logic rst_ni,
    // beat
    input logic beat_valid_i,
    input logic beat_load_i,
    input logic [N-1:0][SAMPLE_W-1:0] beat_re_i,
    input logic [N-1:0][SAMPLE_W-1:0] beat_im_i,
    input logic beat_saturated_i,
    // cal
    output logic cal_valid_o,
    output logic [N-1:0][SAMPLE_W-1:0] cal_re_o,
    output logic [N-1:0][SAMPLE_W-1:0] cal_im_o,
    output logic cal_saturated_o,
    // port
    input logic port_write_i,
    input logic [COUPLE_INDEX_W-1:0] port_write_index_i,
    input logic port_write_imag_i,
    input logic [COEF_W-1:0] port_write_data_i,
    input logic [2:0] port_write_strb_i,
    input logic port_read_i,
    input logic [COUPLE_INDEX_W-1:0] port_read_index_i,
    input logic port_read_imag_i,
    output logic [COEF_W-1:0] port_read_data_o,
    output logic port_loaded_o
);

  // INTERFACES
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) cal ();
  fg_couple_if port ();

  // INPUT REGISTERS
  logic beat_valid_q;
  logic beat_load_q;
  logic [N-1:0][SAMPLE_W-1:0] beat_re_q;
  logic [N-1:0][SAMPLE_W-1:0] beat_im_q;
  logic beat_saturated_q;
  logic port_write_q;
  logic [COUPLE_INDEX_W-1:0] port_write_index_q;
  logic port_write_imag_q;
  logic [COEF_W-1:0] port_write_data_q;
  logic [2:0] port_write_strb_q;
  logic port_read_q;
  logic [COUPLE_INDEX_W-1:0] port_read_index_q;
  logic port_read_imag_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      beat_load_q  <= 1'b0;
      port_write_q <= 1'b0;
      port_read_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_i;
      beat_load_q  <= beat_load_i;
      port_write_q <= port_write_i;
      port_read_q  <= port_read_i;
    end
  end

  always_ff @(posedge clk_i) begin
    beat_re_q          <= beat_re_i;
    beat_im_q          <= beat_im_i;
    beat_saturated_q   <= beat_saturated_i;
    port_write_index_q <= port_write_index_i;
    port_write_imag_q  <= port_write_imag_i;
    port_write_data_q  <= port_write_data_i;
    port_write_strb_q  <= port_write_strb_i;
    port_read_index_q  <= port_read_index_i;
    port_read_imag_q   <= port_read_imag_i;
  end

  assign beat.valid = beat_valid_q;
  assign beat.load = beat_load_q;
  assign beat.re = beat_re_q;
  assign beat.im = beat_im_q;
  assign beat.saturated = beat_saturated_q;

  assign port.write = port_write_q;
  assign port.write_index = port_write_index_q;
  assign port.write_imag = port_write_imag_q;
  assign port.write_data = port_write_data_q;
  assign port.write_strb = port_write_strb_q;
  assign port.read = port_read_q;
  assign port.read_index = port_read_index_q;
  assign port.read_imag = port_read_imag_q;

  // Every result leaves the unit from a register, so the outputs go straight
  // to the ports.
  assign cal_valid_o = cal.valid;
  assign cal_re_o = cal.re;
  assign cal_im_o = cal.im;
  assign cal_saturated_o = cal.saturated;
  assign port_read_data_o = port.read_data;
  assign port_loaded_o = port.loaded;

  // UNIT
  fg_couple #(
      .N(N)
  ) u_couple (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .beat(beat),
      .cal(cal),
      .port(port)
  );

endmodule
