// Order, room and handshake properties of an overrun completion queue.
module fg_overrun_queue_chk
  import fg_pkg::*;
(
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         push,
    input ctx_t                         push_ctx,
    input logic       [$clog2(SLOTS):0] queue_used,     // entries behind the head
    input logic                         overrun_valid,
    input logic                         overrun_ready,
    input cmpl_kind_e                   overrun_kind,
    input record_t                      overrun_record
);

  localparam int unsigned QUEUE_W = $clog2(SLOTS);

  logic off;

  fg_reset_chk #(
      .DEPTH(1)
  ) u_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .off_o (off)
  );

  // COMPLETIONS MADE AND TAKEN
  // A completion can be shown from the second clock after its push, so the
  // one made in the last clock is counted apart.
  logic    [31:0] made_q;
  logic    [31:0] taken_q;
  logic    [31:0] waiting;
  logic           push_q;
  logic           take;
  record_t        made_record_q[SLOTS];

  assign take    = overrun_valid && overrun_ready;
  assign waiting = made_q - taken_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      made_q  <= '0;
      taken_q <= '0;
      push_q  <= 1'b0;
    end else begin
      made_q  <= made_q + 32'(push);
      taken_q <= taken_q + 32'(take);
      push_q  <= push;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      made_record_q[made_q[QUEUE_W-1:0]] <= error_record(push_ctx, FLAG_W'(1) << FLAG_OVERRUN);
    end
  end

  // QUEUE
  a_overrun_room :
  assert property (@(posedge clk_i) disable iff (off) push |-> waiting < 32'(SLOTS));

  a_overrun_kept :
  assert property (@(posedge clk_i) disable iff (off)
    waiting == 32'(queue_used) + 32'(overrun_valid));

  a_overrun_shown :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid == (made_q - 32'(push_q) != taken_q));

  a_overrun_visible :
  assert property (@(posedge clk_i) disable iff (off) push |-> ##2 overrun_valid);

  // PORT
  a_overrun_hold :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid && !overrun_ready |=> overrun_valid && $stable(
      overrun_record
  ));

  a_overrun_kind :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid |-> overrun_kind == CMPL_OVERRUN && overrun_record.flags[FLAG_OVERRUN]);

  a_overrun_order :
  assert property (@(posedge clk_i) disable iff (off)
    overrun_valid |-> overrun_record == made_record_q[taken_q[QUEUE_W-1:0]]);

  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni |=> !overrun_valid);

  // COVER
  c_overrun_waiting :
  cover property (@(posedge clk_i) disable iff (off) push && overrun_valid && !overrun_ready);

  c_overrun_two :
  cover property (@(posedge clk_i) disable iff (off) waiting == 2);

  c_overrun_behind_two :
  cover property (@(posedge clk_i) disable iff (off) push && waiting >= 2);

  c_overrun_full :
  cover property (@(posedge clk_i) disable iff (off) push && waiting == 32'(SLOTS - 1));

endmodule

bind fg_overrun_queue fg_overrun_queue_chk u_fg_overrun_queue_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .push          (push_i),
    .push_ctx      (ctx_i),
    .queue_used    (write_ptr_q - read_ptr_q),
    .overrun_valid (overrun.valid),
    .overrun_ready (overrun.ready),
    .overrun_kind  (overrun.kind),
    .overrun_record(overrun.record)
);
