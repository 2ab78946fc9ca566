// Assertion on the next stamp that the ingest shows the dwell sequencer.
module fg_ingest_time_chk
  import fg_pkg::*;
#(
  parameter int unsigned SETTLE = 3
) (
  input logic              clk_i,
  input logic              rst_ni,
  input logic              snap_valid,
  input logic [TIME_W-1:0] snap_stamp,
  input logic [TIME_W-1:0] snap_next_time
);

  localparam int unsigned AGE_W = $clog2(SETTLE + 1);

  // NEXT STAMP HISTORY
  logic [SETTLE-1:0][TIME_W-1:0] seen_q;  // [0] is one clock back
  logic [ AGE_W-1:0]             age_q;  // clocks out of reset, saturating
  logic                          settled;

  always_ff @(posedge clk_i) begin
    seen_q <= {seen_q[SETTLE-2:0], snap_next_time};
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else if (age_q != AGE_W'(SETTLE)) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_comb begin
    settled = 1'b1;
    for (int k = 0; k < SETTLE; k++) begin
      if (seen_q[k] != snap_stamp) begin
        settled = 1'b0;
      end
    end
  end

  // PROOF PROPERTY
  // The late check of the dwell sequencer compares against snap.next_time
  // three clocks ahead of the beat, so the stamp must already show then.
  a_next_time_settled :
  assert property (@(posedge clk_i) !rst_ni || !snap_valid || age_q != AGE_W'(SETTLE) || settled);

endmodule

bind fg_ingest fg_ingest_time_chk #(
  .SETTLE(3)
) u_ingest_time_chk (
  .clk_i         (clk_i),
  .rst_ni        (rst_ni),
  .snap_valid    (snap.valid),
  .snap_stamp    (snap.time_stamp),
  .snap_next_time(snap.next_time)
);
