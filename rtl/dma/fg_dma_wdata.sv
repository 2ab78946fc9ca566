// Write data reader of the record writer, with its two-beat output FIFO.
module fg_dma_wdata
  import fg_pkg::*;
#(
  parameter int unsigned BEATS = 9,  // beats of a record
  parameter int unsigned BURST_MAX = 16,  // beats of a bulk burst
  parameter int unsigned BULK_SOURCES = 1,
  localparam int unsigned BEAT_W = $clog2(BURST_MAX),
  localparam int unsigned BEAT_ADDR_W = $clog2(BEATS),
  localparam int unsigned SOURCE_W = $clog2(BULK_SOURCES + 1)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // oldest burst whose address handshake is done
  input  logic                   burst_valid_i,
  input  logic [   SOURCE_W-1:0] burst_source_i,  // 0 for a record, k + 1 for bulk source k
  input  logic [     BEAT_W-1:0] burst_last_i,
  output logic                   burst_pop_o,
  // record buffer read, data one clock later
  output logic                   record_read_o,
  output logic [BEAT_ADDR_W-1:0] record_beat_o,
  output logic [     SLOT_W-1:0] record_slot_o,
  input  logic [ AXI_DATA_W-1:0] record_data_i,
  // bulk source reads, data one clock later
  output logic [ BULK_SOURCES-1:0]                 bulk_read_o,
  input  logic [ BULK_SOURCES-1:0][AXI_DATA_W-1:0] bulk_data_i,
  // write data channel
  output logic                   wvalid_o,
  input  logic                   wready_i,
  output logic [ AXI_DATA_W-1:0] wdata_o,
  output logic                   wlast_o
);

  localparam int unsigned WFIFO_DEPTH = 2;
  localparam int unsigned WFIFO_W = $clog2(WFIFO_DEPTH + 1);
  localparam logic [SOURCE_W-1:0] SOURCE_RECORD = '0;

  // Beats are read only for bursts whose address handshake is done, from the
  // record buffer or a bulk source. A two-entry FIFO holds them stable under
  // backpressure, and a read is started only when the FIFO has room for it.
  logic [BEAT_W-1:0] read_beat_q;
  logic [SLOT_W-1:0] read_slot_q;  // record whose beats are read next
  logic read_busy_q;  // a RAM read returns this clock
  logic [SOURCE_W-1:0] returned_source_q;
  logic returned_last_q;
  logic read_start;
  logic read_last;
  logic w_pop;
  logic [WFIFO_W-1:0] wfifo_count_q;
  logic [WFIFO_DEPTH-1:0][AXI_DATA_W-1:0] wfifo_data_q;
  logic [WFIFO_DEPTH-1:0] wfifo_last_q;
  logic wfifo_wr_ptr_q;
  logic wfifo_rd_ptr_q;
  logic [AXI_DATA_W-1:0] returned_data;

  assign w_pop = wvalid_o && wready_i;
  assign read_start = burst_valid_i
                   && ((wfifo_count_q + WFIFO_W'(read_busy_q) - WFIFO_W'(w_pop))
                       < WFIFO_W'(WFIFO_DEPTH));
  assign read_last = (read_beat_q == burst_last_i);
  assign burst_pop_o = read_start && read_last;
  assign record_read_o = read_start && (burst_source_i == SOURCE_RECORD);
  assign record_beat_o = read_beat_q[BEAT_ADDR_W-1:0];
  assign record_slot_o = read_slot_q;

  for (genvar source = 0; source < BULK_SOURCES; source++) begin : g_bulk_read
    assign bulk_read_o[source] = read_start && (burst_source_i == SOURCE_W'(source + 1));
  end

  always_comb begin
    returned_data = record_data_i;
    for (int source = 0; source < BULK_SOURCES; source++) begin
      if (returned_source_q == SOURCE_W'(source + 1)) begin
        returned_data = bulk_data_i[source];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_beat_q     <= '0;
      read_slot_q     <= '0;
      read_busy_q     <= 1'b0;
      returned_source_q <= SOURCE_RECORD;
      returned_last_q <= 1'b0;
    end else begin
      read_busy_q <= read_start;
      if (read_start) begin
        returned_source_q <= burst_source_i;
        returned_last_q <= read_last;
        if (read_last) begin
          read_beat_q <= '0;
          if (burst_source_i == SOURCE_RECORD) begin
            read_slot_q <= read_slot_q + 1'b1;
          end
        end else begin
          read_beat_q <= read_beat_q + 1'b1;
        end
      end
    end
  end

  // OUTPUT FIFO
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wfifo_count_q  <= '0;
      wfifo_wr_ptr_q <= 1'b0;
      wfifo_rd_ptr_q <= 1'b0;
    end else begin
      if (read_busy_q) begin
        wfifo_wr_ptr_q <= !wfifo_wr_ptr_q;
      end
      if (w_pop) begin
        wfifo_rd_ptr_q <= !wfifo_rd_ptr_q;
      end
      if (read_busy_q && !w_pop) begin
        wfifo_count_q <= wfifo_count_q + 1'b1;
      end else if (w_pop && !read_busy_q) begin
        wfifo_count_q <= wfifo_count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_busy_q) begin
      wfifo_data_q[wfifo_wr_ptr_q] <= returned_data;
      wfifo_last_q[wfifo_wr_ptr_q] <= returned_last_q;
    end
  end

  assign wvalid_o = (wfifo_count_q != '0);
  assign wdata_o  = wfifo_data_q[wfifo_rd_ptr_q];
  assign wlast_o  = wfifo_last_q[wfifo_rd_ptr_q];

endmodule
