// Bus error capture of the record writer.
module fg_dma_status
  import fg_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  response_i,
    input  logic [           1:0] response_code_i,
    input  logic [AXI_ADDR_W-1:0] response_addr_i,
    input  logic [      ID_W-1:0] response_id_i,
    output logic                  bus_error_o,
    output logic [           1:0] bus_resp_o,
    output logic [AXI_ADDR_W-1:0] bus_addr_o,
    output logic [      ID_W-1:0] bus_id_o
);

  // SLVERR and DECERR pulse the error one clock later and keep the last
  // failed burst's response, address and dwell ID.
  logic failed;
  logic bus_error_q;
  logic [1:0] bus_resp_q;
  logic [AXI_ADDR_W-1:0] bus_addr_q;
  logic [ID_W-1:0] bus_id_q;

  assign failed = response_i && response_code_i[1];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bus_error_q <= 1'b0;
      bus_resp_q  <= '0;
      bus_addr_q  <= '0;
      bus_id_q    <= '0;
    end else begin
      bus_error_q <= failed;
      if (failed) begin
        bus_resp_q <= response_code_i;
        bus_addr_q <= response_addr_i;
        bus_id_q   <= response_id_i;
      end
    end
  end

  assign bus_error_o = bus_error_q;
  assign bus_resp_o  = bus_resp_q;
  assign bus_addr_o  = bus_addr_q;
  assign bus_id_o    = bus_id_q;

endmodule
