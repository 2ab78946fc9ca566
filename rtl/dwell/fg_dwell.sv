// Descriptor queue and dwell sequencer.
module fg_dwell
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  fg_snap_if.dst    snap,
  fg_push_if.dst    push,
  fg_slot_if.src    slot,
  fg_cfg_if.unit    cfg,
  fg_take_if.src    take,
  fg_ctx_if.src     closed,
  fg_cmpl_if.src    late,
  fg_stat_if.dwell  stat
);

  // PLACEHOLDER OUTPUTS
  assign push.resp_valid = '0;
  assign push.resp = PUSH_OK;
  assign push.resp_seq = '0;
  assign push.level = '0;
  assign slot.alloc = '0;
  assign cfg.apply = '0;
  assign take.valid = '0;
  assign take.re = '0;
  assign take.im = '0;
  assign take.first = '0;
  assign take.last = '0;
  assign take.bank = '0;
  assign closed.valid = '0;
  assign closed.ctx = '0;
  assign late.valid = '0;
  assign late.kind = CMPL_RESULT;
  assign late.record = '0;
  assign stat.dwell_active = '0;
  assign stat.late_event = '0;
  assign stat.late_count = '0;

endmodule
