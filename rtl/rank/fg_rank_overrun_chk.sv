// Queue properties of the overrun completions of the ranking unit.
module fg_rank_overrun_chk
  import fg_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         push,
    input logic       [$clog2(SLOTS):0] queue_used,     // entries behind the head
    input logic                         overrun_valid,
    input logic                         overrun_ready,
    input cmpl_kind_e                   overrun_kind,
    input record_t                      overrun_record
);

  localparam int unsigned USED_W = $clog2(SLOTS) + 1;

  // Attempts are also cut in the clock after reset, where the synchronous reset
  // acts while the driven reset may already be released.
  logic rst_q;
  logic off;

  always_ff @(posedge clk_i) begin
    rst_q <= rst_ni;
  end

  assign off = !rst_ni || !rst_q;

  // COMPLETIONS MADE AND TAKEN
  // Every completion made must stay on the port until it is taken, in order,
  // however long ready stays low.
  logic [31:0] made_q;
  logic [31:0] taken_q;
  logic        take;

  assign take = overrun_valid && overrun_ready;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      made_q  <= '0;
      taken_q <= '0;
    end else begin
      made_q  <= made_q + 32'(push);
      taken_q <= taken_q + 32'(take);
    end
  end

  // QUEUE
  a_overrun_room :
  assert property (@(posedge clk_i) disable iff (off) push |-> queue_used < USED_W'(SLOTS));

  a_overrun_kept :
  assert property (@(posedge clk_i) disable iff (off)
    made_q - taken_q == 32'(queue_used) + 32'(overrun_valid));

  a_overrun_shown :
  assert property (@(posedge clk_i) disable iff (off) made_q != taken_q && !take |=> overrun_valid);

  a_overrun_hold :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid && !overrun_ready |=> overrun_valid && $stable(
      overrun_record
  ));

  a_overrun_kind :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid |-> overrun_kind == CMPL_OVERRUN && overrun_record.flags[FLAG_OVERRUN]);

  // COVER
  c_overrun_waiting :
  cover property (@(posedge clk_i) disable iff (off) push && overrun_valid && !overrun_ready);

endmodule

bind fg_rank_overrun fg_rank_overrun_chk u_fg_rank_overrun_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push          (push_i),
    .queue_used    (write_ptr_q - read_ptr_q),
    .overrun_valid (overrun.valid),
    .overrun_ready (overrun.ready),
    .overrun_kind  (overrun.kind),
    .overrun_record(overrun.record)
);
