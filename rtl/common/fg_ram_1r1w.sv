// Simple dual-port RAM, one write and one registered read port.
module fg_ram_1r1w #(
  parameter int unsigned DEPTH = 32,
  parameter int unsigned WIDTH = 128,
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

  localparam int unsigned REGISTER_BITS_MAX = 4096;  // larger arrays are macros

  if (DEPTH * WIDTH <= REGISTER_BITS_MAX) begin : g_registers
    // A read of the address written in the same clock returns the old word.
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end else begin : g_macro
    // Platform register files, the smallest depth that holds the array,
    // tiled in depth and width. Unlike the register path, a read of the word
    // written in the same clock gives an undefined word, so callers discard it.
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned ROW_SLOTS = (ROWS > 1) ? (1 << ROW_W) : 1;
    localparam int unsigned FULL_ADDR_W = TILE_ADDR_W + ROW_W;
    localparam int unsigned PADDED_W = COLUMNS * TILE_WIDTH;

    logic [FULL_ADDR_W-1:0] wr_addr;
    logic [FULL_ADDR_W-1:0] rd_addr;
    logic [ROW_W-1:0] wr_row;
    logic [ROW_W-1:0] rd_row;
    logic [PADDED_W-1:0] wr_data;
    logic [ROW_SLOTS-1:0][PADDED_W-1:0] rd_data;  // rows past the last read zero
    logic [PADDED_W-1:0] rd_word;

    assign wr_addr = FULL_ADDR_W'(wr_addr_i);
    assign rd_addr = FULL_ADDR_W'(rd_addr_i);
    assign wr_row  = (ROWS > 1) ? wr_addr[FULL_ADDR_W-1:TILE_ADDR_W] : '0;
    assign rd_row  = (ROWS > 1) ? rd_addr[FULL_ADDR_W-1:TILE_ADDR_W] : '0;
    assign wr_data = PADDED_W'(wr_data_i);

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fg_ram_1r1w_tile #(
          .DEPTH(TILE_DEPTH),
          .WIDTH(TILE_WIDTH)
        ) u_tile (
          .clk_i    (clk_i),
          .wr_en_i  (wr_en_i && wr_row == ROW_W'(row)),
          .wr_addr_i(wr_addr[TILE_ADDR_W-1:0]),
          .wr_data_i(wr_data[column*TILE_WIDTH+:TILE_WIDTH]),
          .rd_en_i  (rd_en_i && rd_row == ROW_W'(row)),
          .rd_addr_i(rd_addr[TILE_ADDR_W-1:0]),
          .rd_data_o(rd_data[row][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end

    for (genvar row = ROWS; row < ROW_SLOTS; row++) begin : g_pad
      assign rd_data[row] = '0;
    end

    // Row of the last read, for the output select
    if (ROWS > 1) begin : g_rows
      logic [ROW_W-1:0] rd_row_q;

      always_ff @(posedge clk_i) begin
        if (rd_en_i) begin
          rd_row_q <= rd_row;
        end
      end

      assign rd_word = rd_data[rd_row_q];
    end else begin : g_one_row
      assign rd_word = rd_data[0];
    end

    assign rd_data_o = rd_word[WIDTH-1:0];

    // Padding bits of the last column are written as zero and never read.
    logic unused;
    assign unused = ^{rd_word, wr_row, rd_row};
  end

endmodule
