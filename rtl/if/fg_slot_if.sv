// Record slot reservation at descriptor push.
interface fg_slot_if
  import fg_pkg::*;
();
  logic             alloc;  // reserve next_seq
  logic [SEQ_W-1:0] next_seq;
  logic             free;  // at least one slot is free
  logic [SLOT_W:0]  free_count;

  modport src(
    output alloc,
    input  next_seq,
    input  free,
    input  free_count
  );

  modport dst(
    input  alloc,
    output next_seq,
    output free,
    output free_count
  );
endinterface
