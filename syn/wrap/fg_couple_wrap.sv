// Synthesis top of the coupling correction with its interfaces as plain ports.
module fg_couple_wrap
  import fg_pkg::*;
#(
    parameter int unsigned N = 16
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

  // PORTS
  assign beat.valid = beat_valid_i;
  assign beat.load = beat_load_i;
  assign beat.re = beat_re_i;
  assign beat.im = beat_im_i;
  assign beat.saturated = beat_saturated_i;

  assign cal_valid_o = cal.valid;
  assign cal_re_o = cal.re;
  assign cal_im_o = cal.im;
  assign cal_saturated_o = cal.saturated;

  assign port.write = port_write_i;
  assign port.write_index = port_write_index_i;
  assign port.write_imag = port_write_imag_i;
  assign port.write_data = port_write_data_i;
  assign port.write_strb = port_write_strb_i;
  assign port.read = port_read_i;
  assign port.read_index = port_read_index_i;
  assign port.read_imag = port_read_imag_i;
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
