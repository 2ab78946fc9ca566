// Running minimum of a key stream with every compare registered ahead of its select.
module fg_valley_min #(
  parameter int unsigned KEY_W = 64
) (
  input  logic             clk_i,
  input  logic             rst_ni,
  input  logic             step_i,     // an event of the stream, at most one a clock
  input  logic             take_i,     // the event's key competes
  input  logic             restart_i,  // the event opens a new minimum
  input  logic [KEY_W-1:0] key_i,
  output logic [KEY_W-1:0] best_o
);

  localparam int unsigned LOW_W = KEY_W / 2;

  logic             event_q;
  logic             take_q;
  logic             restart_q;
  logic [KEY_W-1:0] key_q;  // all ones for an event that does not compete
  logic [      2:0] order_best_q;  // high part below, high part equal, low part below
  logic [      2:0] order_prev_q;
  logic             adjacent_q;  // the event before folds in this event's capture clock
  logic             chose_q;  // the event before became the minimum
  logic [KEY_W-1:0] best_q;
  logic             below;
  logic             choose;

  // Each compare is split in two halves, which the fold joins.
  function automatic logic [2:0] order(logic [KEY_W-1:0] key, logic [KEY_W-1:0] other);
    return {
      key[KEY_W-1:LOW_W] < other[KEY_W-1:LOW_W],
      key[KEY_W-1:LOW_W] == other[KEY_W-1:LOW_W],
      key[LOW_W-1:0] < other[LOW_W-1:0]
    };
  endfunction

  function automatic logic joined(logic [2:0] parts);
    return parts[2] || (parts[1] && parts[0]);
  endfunction

  // CAPTURE
  // A key is compared with the minimum and with the event before it. When
  // that event folds in the same clock as the capture, the minimum does not
  // yet hold it, so the fold picks the compare with the event instead.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      event_q <= 1'b0;
    end else begin
      event_q <= step_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      take_q       <= take_i;
      restart_q    <= restart_i;
      key_q        <= take_i ? key_i : '1;
      order_best_q <= order(key_i, best_q);
      order_prev_q <= order(key_i, key_q);
      adjacent_q   <= event_q;
    end
  end

  // FOLD
  assign below  = (adjacent_q && chose_q) ? joined(order_prev_q) : joined(order_best_q);
  assign choose = restart_q || (take_q && below);

  always_ff @(posedge clk_i) begin
    if (event_q) begin
      chose_q <= choose;
      if (choose) begin
        best_q <= key_q;
      end
    end
  end

  assign best_o = best_q;

endmodule
