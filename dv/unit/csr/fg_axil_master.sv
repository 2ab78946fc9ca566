// AXI4-Lite master tasks for register tests.

// Task-local bookkeeping is updated in place at the clock edge.
/* verilator lint_off BLKSEQ */

module fg_axil_master
  import fg_pkg::*;
(
  input  logic                   clk_i,
  input  logic                   rst_ni,
  output logic                   awvalid,
  input  logic                   awready,
  output logic [AXIL_ADDR_W-1:0] awaddr,
  output logic                   wvalid,
  input  logic                   wready,
  output logic [AXIL_DATA_W-1:0] wdata,
  output logic [            3:0] wstrb,
  input  logic                   bvalid,
  output logic                   bready,
  input  logic [            1:0] bresp,
  output logic                   arvalid,
  input  logic                   arready,
  output logic [AXIL_ADDR_W-1:0] araddr,
  input  logic                   rvalid,
  output logic                   rready,
  input  logic [AXIL_DATA_W-1:0] rdata,
  input  logic [            1:0] rresp
);

  localparam int unsigned WAIT_LIMIT = 1000;

  // A task that sees reset drops its request and returns with an unknown
  // response one clock later, so that a request that follows at once does not
  // write the same valid in the clock of the drop.

  // Timing of the next transfers: 0 sends address and data together, 1
  // sends the address first, 2 the data first. Delays are in clocks.
  int order;
  int gap_max;  // random delay between address and data
  int fixed_gap;  // exact delay between address and data when not negative
  int response_delay_max;  // random delay before bready or rready
  int errors;
  logic [31:0] clock_count;
  logic [31:0] write_taken_clock;  // clock in which address and data were both taken
  logic [31:0] write_done_clock;  // clock of the write response handshake
  logic [31:0] read_taken_clock;  // clock of the read address handshake
  logic [31:0] read_done_clock;  // clock of the read data handshake

  initial begin
    order = 0;
    gap_max = 0;
    fixed_gap = -1;
    response_delay_max = 0;
    errors = 0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    bready = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    awaddr = '0;
    wdata = '0;
    wstrb = '0;
    araddr = '0;
  end

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      clock_count <= '0;
    end else begin
      clock_count <= clock_count + 1'b1;
    end
  end

  task automatic write_strobe(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                              input logic [3:0] strobe, output logic [1:0] resp);
    bit aw_done;
    bit w_done;
    int aw_wait;
    int w_wait;
    int count;
    aw_done = 1'b0;
    w_done = 1'b0;
    aw_wait = 0;
    w_wait = 0;
    resp = 2'bxx;
    case (order)
      1: w_wait = fixed_gap >= 0 ? fixed_gap : $urandom_range(0, gap_max);
      2: aw_wait = fixed_gap >= 0 ? fixed_gap : $urandom_range(0, gap_max);
      default: ;
    endcase
    count = 0;
    while (!(aw_done && w_done) && count < int'(WAIT_LIMIT)) begin
      if (!aw_done && aw_wait == 0) begin
        awvalid <= 1'b1;
        awaddr  <= addr;
      end
      if (!w_done && w_wait == 0) begin
        wvalid <= 1'b1;
        wdata  <= data;
        wstrb  <= strobe;
      end
      @(posedge clk_i);
      if (!rst_ni) begin
        awvalid <= 1'b0;
        wvalid  <= 1'b0;
        @(posedge clk_i);
        return;
      end
      if (awvalid && awready) begin
        aw_done = 1'b1;
        awvalid <= 1'b0;
      end
      if (wvalid && wready) begin
        w_done = 1'b1;
        wvalid <= 1'b0;
      end
      if (aw_wait > 0) aw_wait--;
      if (w_wait > 0) w_wait--;
      count++;
    end
    write_taken_clock = clock_count;
    if (!(aw_done && w_done)) begin
      $display("AXIL ERROR: write 0x%03h not taken", addr);
      errors++;
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      @(posedge clk_i);
      return;
    end
    repeat ($urandom_range(
        0, response_delay_max
    )) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        return;
      end
    end
    bready <= 1'b1;
    count = 0;
    do begin
      @(posedge clk_i);
      count++;
      if (!rst_ni) begin
        bready <= 1'b0;
        return;
      end
    end while (!bvalid && count < int'(WAIT_LIMIT));
    bready <= 1'b0;
    write_done_clock = clock_count;
    if (!bvalid) begin
      $display("AXIL ERROR: no response to write 0x%03h", addr);
      errors++;
    end
    resp = bresp;
  endtask

  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    write_strobe(addr, data, 4'hF, resp);
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    int count;
    data = 'x;
    resp = 2'bxx;
    arvalid <= 1'b1;
    araddr  <= addr;
    count = 0;
    do begin
      @(posedge clk_i);
      count++;
      if (!rst_ni) begin
        arvalid <= 1'b0;
        @(posedge clk_i);
        return;
      end
    end while (!(arvalid && arready) && count < int'(WAIT_LIMIT));
    arvalid <= 1'b0;
    read_taken_clock = clock_count;
    if (count >= int'(WAIT_LIMIT)) begin
      $display("AXIL ERROR: read 0x%03h not taken", addr);
      errors++;
      @(posedge clk_i);
      return;
    end
    repeat ($urandom_range(
        0, response_delay_max
    )) begin
      @(posedge clk_i);
      if (!rst_ni) begin
        return;
      end
    end
    rready <= 1'b1;
    count = 0;
    do begin
      @(posedge clk_i);
      count++;
      if (!rst_ni) begin
        rready <= 1'b0;
        return;
      end
    end while (!rvalid && count < int'(WAIT_LIMIT));
    rready <= 1'b0;
    read_done_clock = clock_count;
    if (!rvalid) begin
      $display("AXIL ERROR: no data for read 0x%03h", addr);
      errors++;
    end
    data = rdata;
    resp = rresp;
  endtask

endmodule
