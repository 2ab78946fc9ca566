// Latency, setup and field properties of the polarization unit.
module fg_polar_chk
  import fg_pkg::*;
#(
    parameter int unsigned LATENCY = 80
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             start,
    input logic             setup_ready,
    input logic             pencil_valid,
    input logic [      1:0] pencil_pass,   // search tag bits [15:14]
    input logic             pol_valid,
    input logic [POL_W-1:0] pol_state
);

  localparam logic [1:0] POL_PASS = 2'd3;

  logic selected;
  logic [LATENCY-1:0] selected_history_q;
  logic [15:0] tilt;
  logic [2:0] marks;

  assign selected = pencil_valid && (pencil_pass == POL_PASS);
  assign tilt = pol_state[15:0];
  assign marks = pol_state[18:16];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      selected_history_q <= '0;
    end else begin
      selected_history_q <= LATENCY'({selected_history_q, selected});
    end
  end

  // FIXED LATENCY
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pol_valid == selected_history_q[LATENCY-1])
  else $error("polarization state not exactly %0d clocks after its pencil", LATENCY);

  // SETUP BEFORE THE PASS
  assert property (@(posedge clk_i) disable iff (!rst_ni) selected |-> setup_ready && !start)
  else $error("pencil of the polarization pass before the dwell's whitening factor is ready");

  // FIELD
  assert property (@(posedge clk_i) disable iff (!rst_ni) pol_valid |-> tilt <= 16'd17999)
  else $error("tilt %0d out of range", tilt);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pol_valid && marks != '0 |-> tilt == '0)
  else $error("marked source with a tilt of %0d", tilt);

  assert property (@(posedge clk_i) disable iff (!rst_ni) pol_valid |-> pol_state[31:19] == '0)
  else $error("reserved bits of the polarization field set");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pol_valid |-> pol_state[47:32] <= pol_state[63:48])
  else $error("mu1 code above mu2 code");

  // KNOWN VALUES
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(pol_valid))
  else $error("polarization valid unknown");

  assert property (@(posedge clk_i) disable iff (!rst_ni) pol_valid |-> !$isunknown(pol_state))
  else $error("polarization state unknown while valid");

endmodule

bind fg_polar fg_polar_chk #(
    .LATENCY(LATENCY)
) u_polar_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .start       (sub.start),
    .setup_ready (setup_ready),
    .pencil_valid(pencil.valid),
    .pencil_pass (pencil.meta[META_W-1-:2]),
    .pol_valid   (pol.valid),
    .pol_state   (pol.state)
);
