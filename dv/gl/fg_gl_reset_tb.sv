// Control outputs of the synthesized large build after a short reset from unknown state.
module fg_gl_reset_tb
  import fg_pkg::*;
();

  localparam logic [11:0] REG_BUILD = 12'h000;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam int unsigned CONTROLS = 10;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int unsigned cycle = 0;

  always begin
    #1 clk = 1'b1;
    #1 clk = 1'b0;
    cycle++;
  end

  // PORTS OF THE BLOCK
  // A data input is unknown whenever its valid is low.
  logic                   s_axis_tvalid = 1'b0;
  logic [          511:0] s_axis_tdata = 'x;
  logic [            1:0] s_axis_tuser = 'x;
  logic                   pps = 1'b0;
  logic                   s_axil_awvalid = 1'b0;
  logic                   s_axil_awready;
  logic [AXIL_ADDR_W-1:0] s_axil_awaddr = 'x;
  logic                   s_axil_wvalid = 1'b0;
  logic                   s_axil_wready;
  logic [AXIL_DATA_W-1:0] s_axil_wdata = 'x;
  logic [            3:0] s_axil_wstrb = 'x;
  logic                   s_axil_bvalid;
  logic                   s_axil_bready = 1'b1;
  logic [            1:0] s_axil_bresp;
  logic                   s_axil_arvalid = 1'b0;
  logic                   s_axil_arready;
  logic [AXIL_ADDR_W-1:0] s_axil_araddr = 'x;
  logic                   s_axil_rvalid;
  logic                   s_axil_rready = 1'b1;
  logic [AXIL_DATA_W-1:0] s_axil_rdata;
  logic [            1:0] s_axil_rresp;
  logic                   m_axi_awvalid;
  logic                   m_axi_awready = 1'b1;
  logic [ AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [            7:0] m_axi_awlen;
  logic [            2:0] m_axi_awsize;
  logic [            1:0] m_axi_awburst;
  logic [            3:0] m_axi_awcache;
  logic [            2:0] m_axi_awprot;
  logic                   m_axi_wvalid;
  logic                   m_axi_wready = 1'b1;
  logic [ AXI_DATA_W-1:0] m_axi_wdata;
  logic [ AXI_STRB_W-1:0] m_axi_wstrb;
  logic                   m_axi_wlast;
  logic                   m_axi_bvalid = 1'b0;
  logic                   m_axi_bready;
  logic [            1:0] m_axi_bresp = 'x;
  logic                   irq;
  logic                   res_strobe;
  logic [       ID_W-1:0] res_dwell_id;
  logic                   res_error;

  fg_doa_large u_dut (
    .clk_i           (clk),
    .rst_ni          (rst_ni),
    .s_axis_tvalid_i (s_axis_tvalid),
    .s_axis_tdata_i  (s_axis_tdata),
    .s_axis_tuser_i  (s_axis_tuser),
    .pps_i           (pps),
    .s_axil_awvalid_i(s_axil_awvalid),
    .s_axil_awready_o(s_axil_awready),
    .s_axil_awaddr_i (s_axil_awaddr),
    .s_axil_wvalid_i (s_axil_wvalid),
    .s_axil_wready_o (s_axil_wready),
    .s_axil_wdata_i  (s_axil_wdata),
    .s_axil_wstrb_i  (s_axil_wstrb),
    .s_axil_bvalid_o (s_axil_bvalid),
    .s_axil_bready_i (s_axil_bready),
    .s_axil_bresp_o  (s_axil_bresp),
    .s_axil_arvalid_i(s_axil_arvalid),
    .s_axil_arready_o(s_axil_arready),
    .s_axil_araddr_i (s_axil_araddr),
    .s_axil_rvalid_o (s_axil_rvalid),
    .s_axil_rready_i (s_axil_rready),
    .s_axil_rdata_o  (s_axil_rdata),
    .s_axil_rresp_o  (s_axil_rresp),
    .m_axi_awvalid_o (m_axi_awvalid),
    .m_axi_awready_i (m_axi_awready),
    .m_axi_awaddr_o  (m_axi_awaddr),
    .m_axi_awlen_o   (m_axi_awlen),
    .m_axi_awsize_o  (m_axi_awsize),
    .m_axi_awburst_o (m_axi_awburst),
    .m_axi_awcache_o (m_axi_awcache),
    .m_axi_awprot_o  (m_axi_awprot),
    .m_axi_wvalid_o  (m_axi_wvalid),
    .m_axi_wready_i  (m_axi_wready),
    .m_axi_wdata_o   (m_axi_wdata),
    .m_axi_wstrb_o   (m_axi_wstrb),
    .m_axi_wlast_o   (m_axi_wlast),
    .m_axi_bvalid_i  (m_axi_bvalid),
    .m_axi_bready_o  (m_axi_bready),
    .m_axi_bresp_i   (m_axi_bresp),
    .irq_o           (irq),
    .res_strobe_o    (res_strobe),
    .res_dwell_id_o  (res_dwell_id),
    .res_error_o     (res_error)
  );

  // CONTROL OUTPUTS
  // The interface's reset rules hold all of them but m_axi_bready_o low while
  // rst_ni is low.
  string control_names[CONTROLS] = '{
      "s_axil_awready_o",
      "s_axil_wready_o",
      "s_axil_bvalid_o",
      "s_axil_arready_o",
      "s_axil_rvalid_o",
      "m_axi_awvalid_o",
      "m_axi_wvalid_o",
      "irq_o",
      "res_strobe_o",
      "m_axi_bready_o"
  };
  localparam logic [CONTROLS-1:0] LOW_IN_RESET = 10'b01_1111_1111;

  function automatic logic [CONTROLS-1:0] controls();
    return {m_axi_bready, res_strobe, irq, m_axi_wvalid, m_axi_awvalid,
            s_axil_rvalid, s_axil_arready, s_axil_bvalid, s_axil_wready, s_axil_awready};
  endfunction

  // CHECKS
  int unsigned errors = 0;
  int unsigned samples = 0;
  int unsigned reset_samples = 0;
  bit checking = 1'b0;

  task automatic fail(input string what);
    if (errors < 20) $display("GL_ERROR clock %0d: %s", cycle, what);
    errors++;
  endtask

  // Sample between edges, where the zero-delay netlist has settled.
  always @(negedge clk) begin
    logic [CONTROLS-1:0] value;
    if (checking) begin
      value = controls();
      samples++;
      if (rst_ni === 1'b0) reset_samples++;
      for (int i = 0; i < CONTROLS; i++) begin
        if ($isunknown(value[i])) fail($sformatf("%s is %b", control_names[i], value[i]));
        else if (rst_ni === 1'b0 && LOW_IN_RESET[i] && value[i] !== 1'b0)
          fail($sformatf("%s is high in reset", control_names[i]));
      end
      if (s_axil_bvalid === 1'b1 && $isunknown(s_axil_bresp))
        fail($sformatf("s_axil_bresp_o is %b with bvalid", s_axil_bresp));
      if (s_axil_rvalid === 1'b1 && $isunknown({s_axil_rdata, s_axil_rresp}))
        fail($sformatf("s_axil_rdata_o %h, rresp %b with rvalid", s_axil_rdata, s_axil_rresp));
      if (m_axi_awvalid === 1'b1 && $isunknown({m_axi_awaddr, m_axi_awlen, m_axi_awsize,
                                                 m_axi_awburst, m_axi_awcache, m_axi_awprot}))
        fail("m_axi_aw* unknown with awvalid");
      if (m_axi_wvalid === 1'b1 && $isunknown({m_axi_wdata, m_axi_wstrb, m_axi_wlast}))
        fail("m_axi_wdata_o, wstrb or wlast unknown with wvalid");
      if (res_strobe === 1'b1 && $isunknown({res_dwell_id, res_error}))
        fail("res_dwell_id_o or res_error_o unknown with res_strobe");
    end
  end

  // REGISTER ACCESSES
  // The tasks start and end just after a falling edge. A handshake is taken
  // from the settled values there, which the next rising edge sees unchanged.
  task automatic read(input logic [11:0] address, output logic [31:0] data);
    bit done;
    s_axil_araddr  = address;
    s_axil_arvalid = 1'b1;
    do begin
      done = s_axil_arready === 1'b1;
      @(negedge clk);
    end while (!done);
    s_axil_arvalid = 1'b0;
    s_axil_araddr  = 'x;
    do begin
      done = s_axil_rvalid === 1'b1;
      data = s_axil_rdata;
      if (done && s_axil_rresp !== 2'b00)
        fail($sformatf("read 0x%03h: response %b", address, s_axil_rresp));
      @(negedge clk);
    end while (!done);
  endtask

  task automatic write(input logic [11:0] address, input logic [31:0] data);
    bit address_taken;
    bit data_taken;
    bit done;
    s_axil_awaddr  = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata   = data;
    s_axil_wstrb   = 4'hF;
    s_axil_wvalid  = 1'b1;
    while (s_axil_awvalid || s_axil_wvalid) begin
      address_taken = s_axil_awvalid && s_axil_awready === 1'b1;
      data_taken = s_axil_wvalid && s_axil_wready === 1'b1;
      @(negedge clk);
      if (address_taken) begin
        s_axil_awvalid = 1'b0;
        s_axil_awaddr  = 'x;
      end
      if (data_taken) begin
        s_axil_wvalid = 1'b0;
        s_axil_wdata  = 'x;
        s_axil_wstrb  = 'x;
      end
    end
    do begin
      done = s_axil_bvalid === 1'b1;
      if (done && s_axil_bresp !== 2'b00)
        fail($sformatf("write 0x%03h: response %b", address, s_axil_bresp));
      @(negedge clk);
    end while (!done);
  endtask

  // SEQUENCE
  int unsigned reset_clocks;
  int unsigned run_clocks;
  bit accesses_done = 1'b0;

  initial begin
    string names;
    logic [31:0] data;
    if (!$value$plusargs("reset_clocks=%d", reset_clocks)) reset_clocks = 1;
    if (!$value$plusargs("run_clocks=%d", run_clocks)) run_clocks = 1000;
    names = control_names[0];
    for (int i = 1; i < CONTROLS; i++) names = {names, " ", control_names[i]};
    $display("GL_INFO reset of %0d clocks from unknown state, then %0d clocks checked",
             reset_clocks, run_clocks);
    $display("GL_INFO control outputs: %s", names);
    $display("GL_INFO known while valid: s_axil_bresp_o, s_axil_rdata_o, s_axil_rresp_o, %s",
             "m_axi_aw*, m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o, res_dwell_id_o, res_error_o");

    // Checks start behind the first edge with the reset low.
    @(posedge clk);
    checking = 1'b1;
    repeat (reset_clocks - 1) @(posedge clk);
    rst_ni <= 1'b1;
    @(negedge clk);

    // Read in the first clock after reset, then a write and its read-back
    read(REG_BUILD, data);
    $display("GL_INFO clock %0d: BUILD reads 0x%08h", cycle, data);
    if ($isunknown(data)) fail("BUILD read is unknown");
    write(REG_IRQ_ENABLE, 32'h7F);
    read(REG_IRQ_ENABLE, data);
    if (data !== 32'h7F) fail($sformatf("IRQ_ENABLE reads 0x%08h, wrote 0x7F", data));
    accesses_done = 1'b1;
  end

  initial begin
    wait (cycle >= reset_clocks + run_clocks && run_clocks > 0);
    @(negedge clk);
    checking = 1'b0;
    if (!accesses_done) fail("the register accesses did not finish");
    $display("GL_INFO %0d samples of %0d control outputs, %0d of them in reset, %0d errors",
             samples, CONTROLS, reset_samples, errors);
    if (errors == 0) $display("TEST PASSED");
    else begin
      $display("TEST FAILED (%0d errors)", errors);
      $fatal(1, "control output unknown");
    end
    $finish;
  end

endmodule
