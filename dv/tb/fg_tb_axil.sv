// AXI4-Lite master of the register port, one access at a time.
module fg_tb_axil
  import fg_pkg::*;
(
  input  logic                   clk_i,
  output logic                   awvalid_o,
  input  logic                   awready_i,
  output logic [AXIL_ADDR_W-1:0] awaddr_o,
  output logic                   wvalid_o,
  input  logic                   wready_i,
  output logic [AXIL_DATA_W-1:0] wdata_o,
  output logic [            3:0] wstrb_o,
  input  logic                   bvalid_i,
  output logic                   bready_o,
  input  logic [            1:0] bresp_i,
  output logic                   arvalid_o,
  input  logic                   arready_i,
  output logic [AXIL_ADDR_W-1:0] araddr_o,
  input  logic                   rvalid_i,
  output logic                   rready_o,
  input  logic [AXIL_DATA_W-1:0] rdata_i,
  input  logic [            1:0] rresp_i
);

  localparam int unsigned TIMEOUT = 10000;

  bit busy;  // taken by the task that owns the bus
  int unsigned jitter = 0;  // percent of accesses with random delays
  int unsigned errors = 0;

  initial begin
    awvalid_o = 1'b0;
    awaddr_o  = '0;
    wvalid_o  = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    bready_o  = 1'b0;
    arvalid_o = 1'b0;
    araddr_o  = '0;
    rready_o  = 1'b0;
  end

  // BUS OWNERSHIP
  // The check and the set run without a wait between them, so two callers
  // released by the same edge cannot both take the bus.
  task automatic acquire_counted(output int unsigned clocks);
    clocks = 0;
    while (busy) begin
      @(posedge clk_i);
      clocks++;
    end
    busy = 1'b1;
  endtask

  task automatic acquire();
    int unsigned clocks;
    acquire_counted(clocks);
  endtask

  task automatic release_bus();
    busy = 1'b0;
  endtask

  function automatic int unsigned random_delay();
    if (jitter == 0 || ($urandom % 100) >= jitter) return 0;
    return $urandom % 4;
  endfunction

  // WRITE
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       input logic [3:0] strb, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int unsigned wait_count;
    int unsigned aw_delay;
    int unsigned w_delay;
    acquire();
    aw_delay = random_delay();
    w_delay = random_delay();
    aw_done = 1'b0;
    w_done = 1'b0;
    wait_count = 0;
    while (!(aw_done && w_done)) begin
      if (!aw_done) begin
        if (aw_delay == 0) begin
          awvalid_o <= 1'b1;
          awaddr_o  <= addr;
        end else aw_delay--;
      end
      if (!w_done) begin
        if (w_delay == 0) begin
          wvalid_o <= 1'b1;
          wdata_o  <= data;
          wstrb_o  <= strb;
        end else w_delay--;
      end
      @(posedge clk_i);
      if (awvalid_o && awready_i) begin
        aw_done = 1'b1;
        awvalid_o <= 1'b0;
      end
      if (wvalid_o && wready_i) begin
        w_done = 1'b1;
        wvalid_o <= 1'b0;
      end
      wait_count++;
      if (wait_count > TIMEOUT) begin
        $display("TB_ERROR axil write 0x%03h: no address or data handshake", addr);
        errors++;
        break;
      end
    end
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    repeat (random_delay()) @(posedge clk_i);
    take_response(addr, "write", resp);
    release_bus();
  endtask

  // WRITE RESPONSE
  task automatic take_response(input logic [AXIL_ADDR_W-1:0] addr, input string what,
                               output logic [1:0] resp);
    int unsigned wait_count;
    bready_o <= 1'b1;
    wait_count = 0;
    do begin
      @(posedge clk_i);
      wait_count++;
    end while (!(bvalid_i && bready_o) && wait_count <= TIMEOUT);
    resp = bresp_i;
    if (wait_count > TIMEOUT) begin
      $display("TB_ERROR axil %s 0x%03h: no write response", what, addr);
      errors++;
      resp = 2'bxx;
    end
    bready_o <= 1'b0;
  endtask

  // TIMED WRITE
  // Each valid is raised so that the slave first samples it aw_wait + 1 (or
  // w_wait + 1) clocks after the call, and the handshake clocks are returned in
  // the same count, so a caller can hold a write against another event. The
  // count includes the clocks spent waiting for the bus. A valid whose clock
  // passed in that wait is raised at once, and its late handshake is returned
  // as it came.
  task automatic write_timed(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                             input int unsigned aw_wait, input int unsigned w_wait,
                             output int unsigned aw_at, output int unsigned w_at,
                             output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int unsigned clock;
    acquire_counted(clock);
    aw_done = 1'b0;
    w_done = 1'b0;
    aw_at = 0;
    w_at = 0;
    while (!(aw_done && w_done) && clock <= TIMEOUT) begin
      if (!aw_done && clock >= aw_wait) begin
        awvalid_o <= 1'b1;
        awaddr_o  <= addr;
      end
      if (!w_done && clock >= w_wait) begin
        wvalid_o <= 1'b1;
        wdata_o  <= data;
        wstrb_o  <= 4'hF;
      end
      @(posedge clk_i);
      clock++;
      if (!aw_done && awvalid_o && awready_i) begin
        aw_done = 1'b1;
        aw_at = clock;
        awvalid_o <= 1'b0;
      end
      if (!w_done && wvalid_o && wready_i) begin
        w_done = 1'b1;
        w_at = clock;
        wvalid_o <= 1'b0;
      end
    end
    if (!(aw_done && w_done)) begin
      $display("TB_ERROR axil timed write 0x%03h: no address or data handshake", addr);
      errors++;
    end
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    take_response(addr, "timed write", resp);
    release_bus();
  endtask

  // READ
  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned wait_count;
    acquire();
    repeat (random_delay()) @(posedge clk_i);
    arvalid_o <= 1'b1;
    araddr_o  <= addr;
    wait_count = 0;
    do begin
      @(posedge clk_i);
      wait_count++;
    end while (!(arvalid_o && arready_i) && wait_count <= TIMEOUT);
    arvalid_o <= 1'b0;
    if (wait_count > TIMEOUT) begin
      $display("TB_ERROR axil read 0x%03h: no address handshake", addr);
      errors++;
    end
    repeat (random_delay()) @(posedge clk_i);
    take_read_data(addr, "read", data, resp);
    release_bus();
  endtask

  // READ DATA
  task automatic take_read_data(input logic [AXIL_ADDR_W-1:0] addr, input string what,
                                output logic [31:0] data, output logic [1:0] resp);
    int unsigned wait_count;
    rready_o <= 1'b1;
    wait_count = 0;
    do begin
      @(posedge clk_i);
      wait_count++;
    end while (!(rvalid_i && rready_o) && wait_count <= TIMEOUT);
    data = rdata_i;
    resp = rresp_i;
    if (wait_count > TIMEOUT) begin
      $display("TB_ERROR axil %s 0x%03h: no read data", what, addr);
      errors++;
      data = 'x;
      resp = 2'bxx;
    end
    rready_o <= 1'b0;
  endtask

  // TIMED READ
  // The address valid is raised so that the slave first samples it ar_wait + 1
  // clocks after the call, and the handshake clock is returned in that count,
  // which includes the wait for the bus as in write_timed.
  task automatic read_timed(input logic [AXIL_ADDR_W-1:0] addr, input int unsigned ar_wait,
                            output int unsigned ar_at, output logic [31:0] data,
                            output logic [1:0] resp);
    int unsigned clock;
    acquire_counted(clock);
    ar_at = 0;
    while (ar_at == 0 && clock <= ar_wait + TIMEOUT) begin
      if (clock >= ar_wait) begin
        arvalid_o <= 1'b1;
        araddr_o  <= addr;
      end
      @(posedge clk_i);
      clock++;
      if (arvalid_o && arready_i) begin
        ar_at = clock;
        arvalid_o <= 1'b0;
      end
    end
    arvalid_o <= 1'b0;
    if (ar_at == 0) begin
      $display("TB_ERROR axil timed read 0x%03h: no address handshake", addr);
      errors++;
    end
    take_read_data(addr, "timed read", data, resp);
    release_bus();
  endtask

  // READ AND COMPARE
  task automatic read_check(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] expected,
                            input logic [31:0] mask, input logic [1:0] expected_resp);
    logic [31:0] data;
    logic [ 1:0] resp;
    read(addr, data, resp);
    if (resp !== expected_resp) begin
      $display("TB_ERROR read 0x%03h: response %0d, expected %0d", addr, resp, expected_resp);
      errors++;
    end else if (((data ^ expected) & mask) !== 32'h0) begin
      $display("TB_ERROR read 0x%03h: 0x%08h, expected 0x%08h under mask 0x%08h", addr, data,
               expected, mask);
      errors++;
    end
  endtask

  // Drive random values on every master output, for the clocks of a reset.
  task automatic scramble(input int unsigned clocks);
    for (int unsigned i = 0; i < clocks; i++) begin
      awvalid_o <= 1'($urandom);
      awaddr_o  <= AXIL_ADDR_W'($urandom);
      wvalid_o  <= 1'($urandom);
      wdata_o   <= $urandom;
      wstrb_o   <= 4'($urandom);
      bready_o  <= 1'($urandom);
      arvalid_o <= 1'($urandom);
      araddr_o  <= AXIL_ADDR_W'($urandom);
      rready_o  <= 1'($urandom);
      @(posedge clk_i);
    end
    idle();
  endtask

  // Idle the bus at once, for a reset in mid-traffic.
  task automatic idle();
    awvalid_o <= 1'b0;
    wvalid_o  <= 1'b0;
    bready_o  <= 1'b0;
    arvalid_o <= 1'b0;
    rready_o  <= 1'b0;
  endtask

endmodule
