// Record buffer, ring pointers and AXI4 write master.
module fg_dma
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input  logic                           clk_i,
  input  logic                           rst_ni,
  fg_slot_if.dst                         slot,
  fg_cmpl_if.dst                         result,
  fg_cmpl_if.dst                         late,
  fg_cmpl_if.dst                         overrun_a,
  fg_cmpl_if.dst                         overrun_b,
  fg_cfg_if.reader                       cfg,
  fg_axi_wr_if.master                    axi,
  fg_stat_if.dma                         stat,
  output logic                           res_strobe_o,
  output logic        [fg_pkg::ID_W-1:0] res_dwell_id_o,
  output logic                           res_error_o
);

  // PLACEHOLDER OUTPUTS
  assign slot.next_seq = '0;
  assign slot.free = '0;
  assign slot.free_count = '0;
  assign result.ready = '0;
  assign late.ready = '0;
  assign overrun_a.ready = '0;
  assign overrun_b.ready = '0;
  assign axi.awvalid = '0;
  assign axi.awaddr = '0;
  assign axi.awlen = '0;
  assign axi.awsize = '0;
  assign axi.awburst = '0;
  assign axi.awcache = '0;
  assign axi.awprot = '0;
  assign axi.wvalid = '0;
  assign axi.wdata = '0;
  assign axi.wstrb = '0;
  assign axi.wlast = '0;
  assign axi.bready = '0;
  assign stat.overrun_event = '0;
  assign stat.commit = '0;
  assign stat.commit_id = '0;
  assign stat.commit_error = '0;
  assign stat.latency = '0;
  assign stat.latency_valid = '0;
  assign stat.ring_head = '0;
  assign stat.ring_issue = '0;
  assign stat.slots_free = '0;
  assign stat.bus_error = '0;
  assign stat.bus_resp = '0;
  assign stat.bus_addr = '0;
  assign stat.bus_id = '0;
  assign res_strobe_o = '0;
  assign res_dwell_id_o = '0;
  assign res_error_o = '0;

endmodule
