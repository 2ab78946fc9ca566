// Raw covariance of a dwell taken by stage A, from the covariance unit to the record writer.
interface fg_export_if
  import fg_pkg::*;
();
  // announce, one clock before a possible take
  logic                   ahead;  // the handoff of ahead_seq may come in the next clock
  logic [      SEQ_W-1:0] ahead_seq;
  logic                   ahead_request;  // its descriptor asked for the export
  // handoff
  logic                   take;  // stage A takes the announced dwell in this clock
  // header, one clock, after the take and before the first entry
  logic                   header_valid;
  logic [      SEQ_W-1:0] seq;
  logic [       ID_W-1:0] dwell_id;
  logic [     FLAG_W-1:0] flags;  // gap to zero, others clear
  logic [      EXP_W-1:0] exponent;
  logic [      LEN_W-1:0] snapshots;
  logic [     TIME_W-1:0] start_time;
  logic [     TIME_W-1:0] end_time;
  // accumulators in row-major upper-triangle order, one a clock with no gap
  logic                   entry_valid;
  logic [      ACC_W-1:0] entry;
  logic                   entry_last;

  modport src(
      output ahead,
      output ahead_seq,
      output ahead_request,
      output take,
      output header_valid,
      output seq,
      output dwell_id,
      output flags,
      output exponent,
      output snapshots,
      output start_time,
      output end_time,
      output entry_valid,
      output entry,
      output entry_last
  );

  modport dst(
      input ahead,
      input ahead_seq,
      input ahead_request,
      input take,
      input header_valid,
      input seq,
      input dwell_id,
      input flags,
      input exponent,
      input snapshots,
      input start_time,
      input end_time,
      input entry_valid,
      input entry,
      input entry_last
  );
endinterface
