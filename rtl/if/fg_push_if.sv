// Descriptor push from the register block to the queue.
interface fg_push_if
  import fg_pkg::*;
();
  logic             valid;
  desc_t            desc;
  logic             resp_valid;  // one clock after valid
  push_resp_e       resp;
  logic [SEQ_W-1:0] resp_seq;
  logic [4:0]       level;  // descriptors queued

  modport src(
    output valid,
    output desc,
    input  resp_valid,
    input  resp,
    input  resp_seq,
    input  level
  );

  modport dst(
    input  valid,
    input  desc,
    output resp_valid,
    output resp,
    output resp_seq,
    output level
  );
endinterface
