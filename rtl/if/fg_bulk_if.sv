// Bulk burst source of the record writer's AXI4 write engine.
interface fg_bulk_if
  import fg_pkg::*;
();
  // burst request, claimed by take in the clock its address is registered
  logic                    valid;
  logic [  AXI_ADDR_W-1:0] addr;
  logic [             7:0] len;
  logic [        ID_W-1:0] id;
  logic                    take;
  // beats of the claimed bursts in order, data one clock after the read
  logic                    read;
  logic [  AXI_DATA_W-1:0] data;
  // response to one of the source's own bursts, in issue order
  logic                    response;
  /* verilator lint_off UNUSEDSIGNAL */
  logic                    error;  // SLVERR or DECERR, read only by sources that log it
  /* verilator lint_on UNUSEDSIGNAL */
  // the record of hold_seq is not issued while hold is set
  logic                    hold;
  logic [       SEQ_W-1:0] hold_seq;
  // flags and a count for the record of note_seq, until that record is issued
  logic                    note_valid;
  logic [       SEQ_W-1:0] note_seq;
  logic [      FLAG_W-1:0] note_flags;
  logic [DUMP_BEATS_W-1:0] note_count;

  modport src(
      output valid,
      output addr,
      output len,
      output id,
      input take,
      input read,
      output data,
      input response,
      input error,
      output hold,
      output hold_seq,
      output note_valid,
      output note_seq,
      output note_flags,
      output note_count
  );

  modport writer(
      input valid,
      input addr,
      input len,
      input id,
      output take,
      output read,
      input data,
      output response,
      output error,
      input hold,
      input hold_seq
  );

  modport buffer(
      input note_valid,
      input note_seq,
      input note_flags,
      input note_count
  );
endinterface
