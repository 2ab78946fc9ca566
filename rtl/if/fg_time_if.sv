// Snapshot time counter access and the PPS load.
interface fg_time_if
  import fg_pkg::*;
();
  logic              arm;  // pulse, arms pending for the next pps_i
  logic              disarm;  // pulse
  logic [TIME_W-1:0] pending;
  logic              armed;
  logic [TIME_W-1:0] now;  // stamp of the next accepted beat

  modport src(
    output arm,
    output disarm,
    output pending,
    input  armed,
    input  now
  );

  modport dst(
    input  arm,
    input  disarm,
    input  pending,
    output armed,
    output now
  );
endinterface
