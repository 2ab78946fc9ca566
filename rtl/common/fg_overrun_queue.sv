// Queue of the overrun completions of a pipeline stage.
module fg_overrun_queue
  import fg_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          push_i,
    input ctx_t          ctx_i,
          fg_cmpl_if.src overrun
);

  // Every waiting completion holds a record slot, so a queue of SLOTS entries
  // never overflows however long the record buffer leaves the port not ready.
  localparam int unsigned QUEUE_W = $clog2(SLOTS);

  // fields that an overrun record sets
  typedef struct packed {
    logic [31:0]       end_cycle;
    logic [TIME_W-1:0] end_time;
    logic [TIME_W-1:0] start_time;
    logic [LEN_W-1:0]  snapshots;
    logic [FLAG_W-1:0] flags;
    logic [ID_W-1:0]   dwell_id;
    logic [SEQ_W-1:0]  seq;
  } overrun_entry_t;

  // POINTERS
  // The head is the RAM's read register and is loaded only from an entry
  // written in an earlier clock. A read therefore never meets the write of its
  // own word, which the register-file macros return undefined.
  logic             take;
  logic             fetch;
  logic [QUEUE_W:0] write_ptr_q;
  logic [QUEUE_W:0] read_ptr_q;
  logic             head_valid_q;

  assign take  = head_valid_q && overrun.ready;
  assign fetch = write_ptr_q != read_ptr_q && (!head_valid_q || take);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push_i) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (fetch) begin
        read_ptr_q   <= read_ptr_q + 1'b1;
        head_valid_q <= 1'b1;
      end else if (take) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // ENTRIES
  // verilator lint_off UNUSEDSIGNAL
  record_t        entry_record;  // result fields stay zero
  // verilator lint_on UNUSEDSIGNAL
  overrun_entry_t entry_in;
  overrun_entry_t entry_out;
  record_t        head_record;

  assign entry_record = error_record(ctx_i, FLAG_W'(1) << FLAG_OVERRUN);

  always_comb begin
    entry_in.end_cycle  = entry_record.end_cycle;
    entry_in.end_time   = entry_record.end_time;
    entry_in.start_time = entry_record.start_time;
    entry_in.snapshots  = entry_record.snapshots;
    entry_in.flags      = entry_record.flags;
    entry_in.dwell_id   = entry_record.dwell_id;
    entry_in.seq        = entry_record.seq;
  end

  fg_ram_1r1w #(
      .DEPTH(SLOTS),
      .WIDTH($bits(overrun_entry_t))
  ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (push_i),
      .wr_addr_i(write_ptr_q[QUEUE_W-1:0]),
      .wr_data_i(entry_in),
      .rd_en_i  (fetch),
      .rd_addr_i(read_ptr_q[QUEUE_W-1:0]),
      .rd_data_o(entry_out)
  );

  // HEAD
  always_comb begin
    head_record            = '0;
    head_record.end_cycle  = entry_out.end_cycle;
    head_record.end_time   = entry_out.end_time;
    head_record.start_time = entry_out.start_time;
    head_record.snapshots  = entry_out.snapshots;
    head_record.flags      = entry_out.flags;
    head_record.dwell_id   = entry_out.dwell_id;
    head_record.seq        = entry_out.seq;
  end

  assign overrun.valid  = head_valid_q;
  assign overrun.kind   = CMPL_OVERRUN;
  assign overrun.record = head_record;

endmodule
