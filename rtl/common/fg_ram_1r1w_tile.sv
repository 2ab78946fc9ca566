// One platform register file of the RAM wrapper.
module fg_ram_1r1w_tile #(
  parameter int unsigned DEPTH = 128,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o
);

  localparam logic [WIDTH-1:0] ALL_BITS = '1;

  if (DEPTH == 32 && WIDTH == 46) begin : g_32x46
    fakeregfile_32x46 u_macro (
      .rclk     (clk_i),
      .wclk     (clk_i),
      .ren_in   (rd_en_i),
      .raddr_in (rd_addr_i),
      .rdata_out(rd_data_o),
      .wen_in   (wr_en_i),
      .waddr_in (wr_addr_i),
      .wdata_in (wr_data_i),
      .wmask_in (ALL_BITS)
    );
  end else if (DEPTH == 64 && WIDTH == 64) begin : g_64x64
    fakeregfile_64x64 u_macro (
      .rclk     (clk_i),
      .wclk     (clk_i),
      .ren_in   (rd_en_i),
      .raddr_in (rd_addr_i),
      .rdata_out(rd_data_o),
      .wen_in   (wr_en_i),
      .waddr_in (wr_addr_i),
      .wdata_in (wr_data_i),
      .wmask_in (ALL_BITS)
    );
  end else begin : g_128x64
    initial begin
      assert (DEPTH == 128 && WIDTH == 64)
      else $fatal(1, "fg_ram_1r1w_tile: no register file of %0d x %0d", DEPTH, WIDTH);
    end

    fakeregfile_128x64 u_macro (
      .rclk     (clk_i),
      .wclk     (clk_i),
      .ren_in   (rd_en_i),
      .raddr_in (rd_addr_i),
      .rdata_out(rd_data_o),
      .wen_in   (wr_en_i),
      .waddr_in (wr_addr_i),
      .wdata_in (wr_data_i),
      .wmask_in (ALL_BITS)
    );
  end

endmodule
