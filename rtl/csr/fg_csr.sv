// AXI4-Lite register block.
module fg_csr
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic      clk_i,
  input  logic      rst_ni,
  fg_axil_if.slave  axil,
  fg_push_if.src    push,
  fg_time_if.src    time_port,
  fg_cfg_if.csr     cfg,
  fg_stat_if.csr    stat,
  output logic      irq_o
);

  // PLACEHOLDER OUTPUTS
  assign axil.awready = '0;
  assign axil.wready = '0;
  assign axil.bvalid = '0;
  assign axil.bresp = '0;
  assign axil.arready = '0;
  assign axil.rvalid = '0;
  assign axil.rdata = '0;
  assign axil.rresp = '0;
  assign push.valid = '0;
  assign push.desc = '0;
  assign time_port.arm = '0;
  assign time_port.disarm = '0;
  assign time_port.pending = '0;
  assign cfg.next_set = '0;
  assign cfg.active_set = '0;
  assign cfg.cycle = '0;
  assign cfg.ring_enable = '0;
  assign cfg.ring_base = '0;
  assign cfg.ring_log2_size = '0;
  assign cfg.ring_tail = '0;
  assign cfg.dump_base = '0;
  assign cfg.dump_stride = '0;
  assign irq_o = '0;

endmodule
