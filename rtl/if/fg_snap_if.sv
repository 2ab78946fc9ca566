// Calibrated snapshot stream from ingest to the dwell sequencer.
interface fg_snap_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  logic                               valid;
  logic [N-1:0][SAMPLE_W-1:0]         re;
  logic [N-1:0][SAMPLE_W-1:0]         im;
  logic [TIME_W-1:0]                  time_stamp;
  logic                               gap;
  logic                               overrange;  // tuser[1], calibration adds its saturation later
  logic [TIME_W-1:0]                  next_time;  // stamp the next accepted beat will carry
  logic                               rate_drop;  // a beat was dropped for spacing
  logic                               time_load;  // the counter was loaded from PPS

  modport src(
    output valid,
    output re,
    output im,
    output time_stamp,
    output gap,
    output overrange,
    output next_time,
    output rate_drop,
    output time_load
  );

  modport dst(
    input valid,
    input re,
    input im,
    input time_stamp,
    input gap,
    input overrange,
    input next_time,
    input rate_drop,
    input time_load
  );
endinterface
