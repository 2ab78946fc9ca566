// Polarization-sensitive direction finder, one clock domain.
module fg_doa
  import fg_pkg::*;
#(
  parameter int unsigned N        = 16,
  parameter int unsigned M_MAX    = 6,
  parameter int unsigned COV_MACS = 34,
  parameter int unsigned SPEC_II  = 1,
  parameter int unsigned RECENTRE_ALONG_RESET,
  parameter int unsigned RECENTRE_ACROSS_RESET
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // snapshot stream
  input  logic                   s_axis_tvalid_i,
  input  logic [N*32-1:0]        s_axis_tdata_i,
  input  logic [1:0]             s_axis_tuser_i,
  input  logic                   pps_i,
  // register slave
  input  logic                   s_axil_awvalid_i,
  output logic                   s_axil_awready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input  logic                   s_axil_wvalid_i,
  output logic                   s_axil_wready_o,
  input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input  logic [3:0]             s_axil_wstrb_i,
  output logic                   s_axil_bvalid_o,
  input  logic                   s_axil_bready_i,
  output logic [1:0]             s_axil_bresp_o,
  input  logic                   s_axil_arvalid_i,
  output logic                   s_axil_arready_o,
  input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  output logic                   s_axil_rvalid_o,
  input  logic                   s_axil_rready_i,
  output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  output logic [1:0]             s_axil_rresp_o,
  // record master
  output logic                   m_axi_awvalid_o,
  input  logic                   m_axi_awready_i,
  output logic [AXI_ADDR_W-1:0]  m_axi_awaddr_o,
  output logic [7:0]             m_axi_awlen_o,
  output logic [2:0]             m_axi_awsize_o,
  output logic [1:0]             m_axi_awburst_o,
  output logic [3:0]             m_axi_awcache_o,
  output logic [2:0]             m_axi_awprot_o,
  output logic                   m_axi_wvalid_o,
  input  logic                   m_axi_wready_i,
  output logic [AXI_DATA_W-1:0]  m_axi_wdata_o,
  output logic [AXI_STRB_W-1:0]  m_axi_wstrb_o,
  output logic                   m_axi_wlast_o,
  input  logic                   m_axi_bvalid_i,
  output logic                   m_axi_bready_o,
  input  logic [1:0]             m_axi_bresp_i,
  // results
  output logic                   irq_o,
  output logic                   res_strobe_o,
  output logic [ID_W-1:0]        res_dwell_id_o,
  output logic                   res_error_o
);

  localparam int unsigned PIPE_LATENCY = STEER_LATENCY + spec_latency(N, SPEC_II);
  localparam int unsigned POL_LATENCY = pol_latency(N, SPEC_II);

  // INTERFACES
  fg_axil_if axil ();
  fg_axi_wr_if axi ();
  fg_snap_if #(.N(N)) snap ();
  fg_beat_if #(.N(N)) beat ();
  fg_cal_if #(.N(N)) cal ();
  fg_couple_if couple ();
  fg_take_if #(.N(N)) take ();
  fg_vec_if #(.N(N)) vec ();
  fg_ctx_if closed ();
  fg_mat_if #(.N(N)) mat ();
  fg_eig_if #(.N(N)) eigen ();
  fg_sub_if #(.N(N)) sub ();
  fg_point_if point ();
  fg_steer_if #(.N(N)) steer ();
  fg_pval_if pval ();
  fg_pencil_if pencil ();
  fg_pol_if pol ();
  fg_cmpl_if cmpl_result ();
  fg_cmpl_if cmpl_late ();
  fg_cmpl_if cmpl_overrun_a ();
  fg_cmpl_if cmpl_overrun_b ();
  fg_dump_if dump ();
  fg_export_if cov_export ();
  fg_slot_if slot ();
  fg_push_if push ();
  fg_time_if time_port ();
  fg_cfg_if cfg ();
  fg_stat_if stat ();

  // REGISTER SLAVE PORTS
  assign axil.awvalid     = s_axil_awvalid_i;
  assign s_axil_awready_o = axil.awready;
  assign axil.awaddr      = s_axil_awaddr_i;
  assign axil.wvalid      = s_axil_wvalid_i;
  assign s_axil_wready_o  = axil.wready;
  assign axil.wdata       = s_axil_wdata_i;
  assign axil.wstrb       = s_axil_wstrb_i;
  assign s_axil_bvalid_o  = axil.bvalid;
  assign axil.bready      = s_axil_bready_i;
  assign s_axil_bresp_o   = axil.bresp;
  assign axil.arvalid     = s_axil_arvalid_i;
  assign s_axil_arready_o = axil.arready;
  assign axil.araddr      = s_axil_araddr_i;
  assign s_axil_rvalid_o  = axil.rvalid;
  assign axil.rready      = s_axil_rready_i;
  assign s_axil_rdata_o   = axil.rdata;
  assign s_axil_rresp_o   = axil.rresp;

  // RECORD MASTER PORTS
  assign m_axi_awvalid_o  = axi.awvalid;
  assign axi.awready      = m_axi_awready_i;
  assign m_axi_awaddr_o   = axi.awaddr;
  assign m_axi_awlen_o    = axi.awlen;
  assign m_axi_awsize_o   = axi.awsize;
  assign m_axi_awburst_o  = axi.awburst;
  assign m_axi_awcache_o  = axi.awcache;
  assign m_axi_awprot_o   = axi.awprot;
  assign m_axi_wvalid_o   = axi.wvalid;
  assign axi.wready       = m_axi_wready_i;
  assign m_axi_wdata_o    = axi.wdata;
  assign m_axi_wstrb_o    = axi.wstrb;
  assign m_axi_wlast_o    = axi.wlast;
  assign axi.bvalid       = m_axi_bvalid_i;
  assign m_axi_bready_o   = axi.bready;
  assign axi.bresp        = m_axi_bresp_i;

  // FRONT END
  fg_ingest #(
    .N(N)
  ) u_ingest (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .s_axis_tvalid_i(s_axis_tvalid_i),
    .s_axis_tdata_i (s_axis_tdata_i),
    .s_axis_tuser_i (s_axis_tuser_i),
    .pps_i          (pps_i),
    .time_port      (time_port),
    .cfg            (cfg),
    .snap           (snap),
    .cal            (cal),
    .beat           (beat),
    .stat           (stat)
  );

  fg_couple #(
    .N(N)
  ) u_couple (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .beat  (beat),
    .cal   (cal),
    .port  (couple)
  );

  fg_dwell #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_dwell (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .snap   (snap),
    .push   (push),
    .slot   (slot),
    .cfg    (cfg),
    .cal    (cal),
    .take   (take),
    .closed (closed),
    .late   (cmpl_late),
    .stat   (stat)
  );

  fg_rvt #(
    .N(N)
  ) u_rvt (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .take  (take),
    .vec   (vec)
  );

  fg_cov #(
    .N   (N),
    .MACS(COV_MACS)
  ) u_cov (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .vec       (vec),
    .closed    (closed),
    .mat       (mat),
    .overrun   (cmpl_overrun_a),
    .cov_export(cov_export)
  );

  // STAGE A
  fg_jacobi #(
    .N(N)
  ) u_jacobi (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .mat   (mat),
    .eigen (eigen),
    .stat  (stat)
  );

  fg_rank #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_rank (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .eigen  (eigen),
    .sub    (sub),
    .overrun(cmpl_overrun_b)
  );

  // STAGE B
  fg_steer #(
    .N(N)
  ) u_steer (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sub   (sub),
    .point (point),
    .steer (steer)
  );

  fg_spec #(
    .N      (N),
    .SPEC_II(SPEC_II)
  ) u_spec (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sub   (sub),
    .steer (steer),
    .pval  (pval),
    .pencil(pencil)
  );

  fg_polar #(
    .N(N)
  ) u_polar (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sub   (sub),
    .pencil(pencil),
    .pol   (pol)
  );

  fg_valley #(
    .N           (N),
    .M_MAX       (M_MAX),
    .SPEC_II     (SPEC_II),
    .PIPE_LATENCY(PIPE_LATENCY),
    .POL_LATENCY (POL_LATENCY)
  ) u_valley (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .sub   (sub),
    .point (point),
    .pval  (pval),
    .pol   (pol),
    .result(cmpl_result),
    .dump  (dump),
    .stat  (stat)
  );

  // RECORDS AND REGISTERS
  fg_dma #(
    .N    (N),
    .M_MAX(M_MAX)
  ) u_dma (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .slot          (slot),
    .result        (cmpl_result),
    .late          (cmpl_late),
    .overrun_a     (cmpl_overrun_a),
    .overrun_b     (cmpl_overrun_b),
    .dump          (dump),
    .cov_export    (cov_export),
    .cfg           (cfg),
    .axi           (axi),
    .stat          (stat),
    .res_strobe_o  (res_strobe_o),
    .res_dwell_id_o(res_dwell_id_o),
    .res_error_o   (res_error_o)
  );

  fg_csr #(
    .N                    (N),
    .M_MAX                (M_MAX),
    .RECENTRE_ALONG_RESET (RECENTRE_ALONG_RESET),
    .RECENTRE_ACROSS_RESET(RECENTRE_ACROSS_RESET)
  ) u_csr (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .axil     (axil),
    .push     (push),
    .time_port(time_port),
    .cfg      (cfg),
    .couple   (couple),
    .stat     (stat),
    .irq_o    (irq_o)
  );

endmodule
