// Grid point issued by the search sequencer.
interface fg_point_if
  import fg_pkg::*;
();
  logic               valid;
  logic [ANGLE_W-1:0] az;
  logic [ANGLE_W-1:0] el;
  logic [META_W-1:0]  meta;

  modport src(
    output valid,
    output az,
    output el,
    output meta
  );

  modport dst(
    input valid,
    input az,
    input el,
    input meta
  );
endinterface
