// Polarization states of the merged sources, in list order.
interface fg_pol_if
  import fg_pkg::*;
();
  logic             valid;
  logic [POL_W-1:0] state;  // record field of one source

  modport src(
    output valid,
    output state
  );

  modport dst(
    input valid,
    input state
  );
endinterface
