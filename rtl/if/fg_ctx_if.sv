// Context of a closed dwell, held from its valid pulse until the next one.
interface fg_ctx_if
  import fg_pkg::*;
();
  logic valid;
  ctx_t ctx;

  modport src(
    output valid,
    output ctx
  );

  modport dst(
    input valid,
    input ctx
  );
endinterface
