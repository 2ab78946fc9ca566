// AXI4 write-only memory slave with random backpressure and error responses.

// The model's queues and memory change in place at the clock edge, and only
// the bus outputs use nonblocking assignments.
/* verilator lint_off BLKSEQ */

module fg_axi_mem_model
  import fg_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  awvalid,
  output logic                  awready,
  input  logic [AXI_ADDR_W-1:0] awaddr,
  input  logic [           7:0] awlen,
  input  logic                  wvalid,
  output logic                  wready,
  input  logic [AXI_DATA_W-1:0] wdata,
  input  logic                  wlast,
  output logic                  bvalid,
  input  logic                  bready,
  output logic [           1:0] bresp,
  // settings, percent or clocks
  input  int                    aw_ready_pct,
  input  int                    w_ready_pct,
  input  int                    b_delay_max,
  input  int                    error_pct,
  input  logic                  error_at,       // SLVERR for the burst at error_addr
  input  logic [AXI_ADDR_W-1:0] error_addr,
  input  logic                  stall          // no address or data accepted
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    len;
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [1:0] resp;
    longint     due;
  } response_t;

  // Memory in 16-byte words, read by the testbench
  logic      [AXI_DATA_W-1:0] mem      [longint];

  burst_t                     bursts   [$];
  response_t                  responses[$];
  int                         beat;
  longint                     now;
  int                         errors;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      bursts.delete();
      responses.delete();
      beat = 0;
      now  = 0;
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      bresp   <= RESP_OKAY;
    end else begin
      now = now + 1;

      // Address channel
      if (awvalid && awready) begin
        burst_t burst;
        burst.addr = awaddr;
        burst.len  = int'(awlen);
        burst.resp = RESP_OKAY;
        if ($urandom_range(0, 99) < error_pct) begin
          burst.resp = ($urandom_range(0, 1) != 0) ? RESP_SLVERR : RESP_DECERR;
        end
        if (error_at && awaddr == error_addr) begin
          burst.resp = RESP_SLVERR;
        end
        bursts.push_back(burst);
      end
      awready <= !stall && ($urandom_range(0, 99) < aw_ready_pct);

      // Data channel
      if (wvalid && wready) begin
        if (bursts.size() == 0) begin
          $error("memory: write data with no address");
          errors++;
        end else begin
          mem[longint'({24'd0, bursts[0].addr>>4})+longint'(beat)] = wdata;
          if (wlast != (beat == bursts[0].len)) begin
            $error("memory: wlast on beat %0d of a %0d-beat burst", beat, bursts[0].len + 1);
            errors++;
          end
          if (wlast) begin
            response_t response;
            response.resp = bursts[0].resp;
            response.due  = now + longint'($urandom_range(0, b_delay_max));
            responses.push_back(response);
            void'(bursts.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end
      end
      wready <= !stall && ($urandom_range(0, 99) < w_ready_pct);

      // Response channel
      if (bvalid && bready) begin
        bvalid <= 1'b0;
      end
      if ((!bvalid || bready) && responses.size() != 0 && responses[0].due <= now) begin
        bvalid <= 1'b1;
        bresp  <= responses[0].resp;
        void'(responses.pop_front());
      end
    end
  end

endmodule
