// Burst addresses of a bulk source's slot, base + index * stride in 4 KB pages by shift-add.
module fg_dma_slot_addr
  import fg_pkg::*;
#(
    parameter int unsigned INDEX_W = 16,  // ring index, RING_LOG2_SIZE <= 16
    parameter int unsigned BURST_MAX = 16,  // beats, 256 bytes
    localparam int unsigned PAGE_SHIFT = 12,
    localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT,
    localparam int unsigned BLOCK_SHIFT = $clog2(BURST_MAX * AXI_DATA_W / 8),
    localparam int unsigned BLOCK_W = AXI_ADDR_W - BLOCK_SHIFT
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic [   INDEX_W-1:0] index_i,
    input  logic [    PAGE_W-1:0] stride_page_i,
    input  logic [    PAGE_W-1:0] base_page_i,
    input  logic                  busy_i,         // the source's transfer since start_i is open
    input  logic                  take_i,         // a burst is claimed
    output logic                  ready_o,        // addr_o holds the next burst's address
    output logic [AXI_ADDR_W-1:0] addr_o
);

  localparam int unsigned STEP_W = $clog2(INDEX_W + 2);
  localparam int unsigned HALF = PAGE_W / 2;

  // The sum over INDEX_W clocks, modulo the address space, is kept as two
  // halves with the carry between them registered. The extra last step, whose
  // index bit is zero, folds in the final carry.
  logic [     STEP_W-1:0] step_q;
  logic [    INDEX_W-1:0] index_q;
  logic [     PAGE_W-1:0] part_q;
  logic [       HALF-1:0] page_low_q;
  logic [PAGE_W-HALF-1:0] page_high_q;
  logic                   carry_q;
  logic [         HALF:0] low_sum;
  logic [     PAGE_W-1:0] addend;

  assign addend  = index_q[0] ? part_q : '0;
  assign low_sum = {1'b0, page_low_q} + {1'b0, addend[HALF-1:0]};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      step_q <= '0;
    end else if (start_i) begin
      step_q <= STEP_W'(INDEX_W + 1);
    end else if (step_q != '0) begin
      step_q <= step_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      index_q     <= index_i;
      part_q      <= stride_page_i;
      page_low_q  <= base_page_i[HALF-1:0];
      page_high_q <= base_page_i[PAGE_W-1:HALF];
      carry_q     <= 1'b0;
    end else if (step_q != '0) begin
      page_low_q  <= low_sum[HALF-1:0];
      page_high_q <= page_high_q + addend[PAGE_W-1:HALF] + (PAGE_W - HALF)'(carry_q);
      carry_q     <= low_sum[HALF];
      index_q     <= index_q >> 1;
      part_q      <= part_q << 1;
    end
  end

  // BURST BLOCKS
  // Each burst starts on its own 256-byte block, the first at the slot's page.
  logic               done;
  logic               ready_q;
  logic [BLOCK_W-1:0] block_q;

  assign done = (step_q == '0);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || start_i) begin
      ready_q <= 1'b0;
    end else if (done && busy_i) begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done && !ready_q) begin
      block_q <= {page_high_q, page_low_q, (PAGE_SHIFT - BLOCK_SHIFT)'(0)};
    end else if (take_i) begin
      block_q <= block_q + 1'b1;
    end
  end

  assign ready_o = ready_q;
  assign addr_o  = {block_q, BLOCK_SHIFT'(0)};

endmodule
