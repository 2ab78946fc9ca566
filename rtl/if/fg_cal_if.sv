// Start announcement to ingest, and the coupled beats that reach the sequencer.
interface fg_cal_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  logic                       start_ready;  // a dwell starts on a presented beat that matches
  logic [TIME_W-1:0]          start_time;
  logic                       valid;  // coupled beat, a fixed delay after snap.valid
  logic [N-1:0][SAMPLE_W-1:0] re;
  logic [N-1:0][SAMPLE_W-1:0] im;
  logic                       saturated;  // calibration or coupling saturated

  modport src(
    input start_ready,
    input start_time
  );

  modport couple(
    output valid,
    output re,
    output im,
    output saturated
  );

  modport dst(
    output start_ready,
    output start_time,
    input  valid,
    input  re,
    input  im,
    input  saturated
  );
endinterface
