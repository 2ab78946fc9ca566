// Committed records, from the record buffer to the AXI4 write engine.
interface fg_record_if
  import fg_pkg::*;
#(
    parameter int unsigned BEATS = 9  // beats of a record
);
  /* verilator lint_off UNUSEDSIGNAL */
  logic [        SEQ_W-1:0] commit_seq;  // records below it are committed, read by the checkers
  /* verilator lint_on UNUSEDSIGNAL */
  logic [        SEQ_W-1:0] written_seq;  // records below it are committed and fully written
  logic [         ID_W-1:0] head_id;  // dwell ID of the oldest record not yet retired
  // record beats, data one clock after the read
  logic                     read;
  logic [$clog2(BEATS)-1:0] read_beat;
  logic [       SLOT_W-1:0] read_slot;
  logic [   AXI_DATA_W-1:0] read_data;
  logic                     retire;  // the oldest issued record has its response

  modport buffer(
      output commit_seq,
      output written_seq,
      output head_id,
      input read,
      input read_beat,
      input read_slot,
      output read_data,
      input retire
  );

  modport writer(
      input commit_seq,
      input written_seq,
      input head_id,
      output read,
      output read_beat,
      output read_slot,
      input read_data,
      output retire
  );
endinterface
