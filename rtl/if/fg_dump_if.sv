// Coarse spectrum codes of a dwell, from the search to the record writer.
interface fg_dump_if
  import fg_pkg::*;
();
  logic               start;  // coarse pass begins, dwell fields valid
  logic               request;  // the descriptor asked for the dump
  logic [  SEQ_W-1:0] seq;
  logic [   ID_W-1:0] dwell_id;
  logic               valid;  // one code, grid order
  logic [PCODE_W-1:0] code;
  logic               last;  // last code of the grid

  modport src(
    output start,
    output request,
    output seq,
    output dwell_id,
    output valid,
    output code,
    output last
  );

  modport dst(
    input start,
    input request,
    input seq,
    input dwell_id,
    input valid,
    input code,
    input last
  );
endinterface
