// Snapshot port, time counter and calibration.
module fg_ingest
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 s_axis_tvalid_i,
  input  logic      [N*32-1:0] s_axis_tdata_i,
  input  logic      [1:0]      s_axis_tuser_i,
  input  logic                 pps_i,
  fg_time_if.dst               time_port,
  fg_cfg_if.reader             cfg,
  fg_snap_if.src               snap,
  fg_stat_if.ingest            stat
);

  // PLACEHOLDER OUTPUTS
  assign snap.valid = '0;
  assign snap.re = '0;
  assign snap.im = '0;
  assign snap.time_stamp = '0;
  assign snap.gap = '0;
  assign snap.overrange = '0;
  assign snap.next_time = '0;
  assign snap.rate_drop = '0;
  assign snap.time_load = '0;
  assign time_port.armed = '0;
  assign time_port.now = '0;
  assign stat.rate_drop = '0;

endmodule
