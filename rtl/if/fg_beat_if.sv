// Calibrated beats from ingest to the coupling correction.
interface fg_beat_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  logic                       valid;
  logic                       load;  // first beat of a dwell that claimed a coupling set
  logic [N-1:0][SAMPLE_W-1:0] re;
  logic [N-1:0][SAMPLE_W-1:0] im;
  logic                       saturated;  // calibration saturated on this beat

  modport src(
    output valid,
    output load,
    output re,
    output im,
    output saturated
  );

  modport dst(
    input valid,
    input load,
    input re,
    input im,
    input saturated
  );
endinterface
