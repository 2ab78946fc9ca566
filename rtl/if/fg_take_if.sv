// Snapshots selected for a dwell, marked for the covariance banks.
interface fg_take_if
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
);
  logic                       valid;
  logic [N-1:0][SAMPLE_W-1:0] re;
  logic [N-1:0][SAMPLE_W-1:0] im;
  logic                       first;
  logic                       last;
  logic                       bank;

  modport src(
    output valid,
    output re,
    output im,
    output first,
    output last,
    output bank
  );

  modport dst(
    input valid,
    input re,
    input im,
    input first,
    input last,
    input bank
  );
endinterface
