// Completion of a record slot.
interface fg_cmpl_if
  import fg_pkg::*;
();
  logic       valid;
  logic       ready;
  cmpl_kind_e kind;
  record_t    record;

  modport src(
    output valid,
    input  ready,
    output kind,
    output record
  );

  modport dst(
    input  valid,
    output ready,
    input  kind,
    input  record
  );
endinterface
