// Slot address of a bulk source, base + index * stride in 4 KB pages by shift-add.
module fg_dma_slot_addr
  import fg_pkg::*;
#(
    parameter int unsigned INDEX_W = 16,  // ring index, RING_LOG2_SIZE <= 16
    localparam int unsigned PAGE_SHIFT = 12,
    localparam int unsigned PAGE_W = AXI_ADDR_W - PAGE_SHIFT
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               start_i,
    input  logic [INDEX_W-1:0] index_i,
    input  logic [ PAGE_W-1:0] stride_page_i,
    input  logic [ PAGE_W-1:0] base_page_i,
    output logic [ PAGE_W-1:0] page_o,
    output logic               done_o          // page_o holds the product of the last start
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

  assign page_o = {page_high_q, page_low_q};
  assign done_o = (step_q == '0);

endmodule
