// Committed records, from the record buffer to the AXI4 write engine.
interface fg_record_if
  import fg_pkg::*;
#(
    parameter int unsigned BEATS = 9  // beats of a record
);
  logic [        SEQ_W-1:0] commit_seq;  // records below it are committed
  logic                     staging;  // a result's beats are being written
  logic [       SLOT_W-1:0] staging_slot;
  logic [       SLOT_W-1:0] issue_slot;  // record whose address goes out next
  logic [         ID_W-1:0] issue_id;
  // record beats, data one clock after the read
  logic                     read;
  logic [$clog2(BEATS)-1:0] read_beat;
  logic [       SLOT_W-1:0] read_slot;
  logic [   AXI_DATA_W-1:0] read_data;
  logic                     retire;  // the oldest issued record has its response

  modport buffer(
      output commit_seq,
      output staging,
      output staging_slot,
      input issue_slot,
      output issue_id,
      input read,
      input read_beat,
      input read_slot,
      output read_data,
      input retire
  );

  modport writer(
      input commit_seq,
      input staging,
      input staging_slot,
      output issue_slot,
      input issue_id,
      output read,
      output read_beat,
      output read_slot,
      input read_data,
      output retire
  );
endinterface
