// Spectrum code of a grid point, returned to the search sequencer.
interface fg_pval_if
  import fg_pkg::*;
();
  logic               valid;
  logic [PCODE_W-1:0] pcode;
  logic [ANGLE_W-1:0] az;
  logic [ANGLE_W-1:0] el;
  logic [META_W-1:0]  meta;

  modport src(
    output valid,
    output pcode,
    output az,
    output el,
    output meta
  );

  modport dst(
    input valid,
    input pcode,
    input az,
    input el,
    input meta
  );
endinterface
