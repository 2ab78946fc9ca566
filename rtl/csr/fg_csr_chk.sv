// Assertions on the AXI4-Lite slave and the descriptor push.
module fg_csr_chk
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   awvalid,
  input logic                   awready,
  input logic                   wvalid,
  input logic                   wready,
  input logic                   bvalid,
  input logic                   bready,
  input logic [            1:0] bresp,
  input logic                   arvalid,
  input logic                   arready,
  input logic                   rvalid,
  input logic                   rready,
  input logic [AXIL_DATA_W-1:0] rdata,
  input logic [            1:0] rresp,
  input logic                   push_valid,
  input logic                   push_resp_valid,
  input logic                   irq,
  input logic                   arm,
  input logic                   disarm,
  input dwell_cfg_t             next_set,
  input logic   [PROFILES-1:0]  next_profile_ok,
  input logic   [11:0]          export_base_low,
  input logic   [11:0]          export_stride_low,
  input logic                   apply,
  input logic                   set_armed,
  input logic                   claimed,
  input logic                   loaded,
  input logic                   couple_write,
  input logic   [COUPLE_INDEX_W-1:0] couple_write_index,
  input logic                   couple_read,
  input logic   [COUPLE_INDEX_W-1:0] couple_read_index
);

  logic off;

  fg_reset_chk #(
    .DEPTH(1)
  ) u_reset (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .off_o (off)
  );

  // REQUEST AND RESPONSE COUNTS
  logic [31:0] aw_count_q;
  logic [31:0] w_count_q;
  logic [31:0] b_count_q;
  logic [31:0] ar_count_q;
  logic [31:0] r_count_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_count_q <= '0;
      w_count_q  <= '0;
      b_count_q  <= '0;
      ar_count_q <= '0;
      r_count_q  <= '0;
    end else begin
      aw_count_q <= aw_count_q + 32'(awvalid && awready);
      w_count_q  <= w_count_q + 32'(wvalid && wready);
      b_count_q  <= b_count_q + 32'(bvalid && bready);
      ar_count_q <= ar_count_q + 32'(arvalid && arready);
      r_count_q  <= r_count_q + 32'(rvalid && rready);
    end
  end

  // EXPORT SLOTS
  assert property (@(posedge clk_i) export_base_low == '0 && export_stride_low == '0)
  else $error("export base or stride below 4 KB");

  // RESET
  assert property (@(posedge clk_i)
    !rst_ni |-> !awready && !wready && !arready && !bvalid && !rvalid && !irq)
  else $error("a channel is open during reset");

  // HANDSHAKES
  // The handshake checks look one clock back rather than ahead, so that a
  // response in the first clock after a reset is still held to them.
  assert property (@(posedge clk_i) disable iff (off)
    $past(bvalid && !bready) |-> bvalid && $stable(bresp))
  else $error("write response dropped or changed before bready");

  assert property (@(posedge clk_i) disable iff (off)
    $past(rvalid && !rready) |-> rvalid && $stable({rdata, rresp}))
  else $error("read data dropped or changed before rready");

  // ONE RESPONSE PER REQUEST
  assert property (@(posedge clk_i) disable iff (off)
    aw_count_q - b_count_q <= 1 && w_count_q - b_count_q <= 1)
  else $error("more than one write outstanding");

  assert property (@(posedge clk_i) disable iff (off)
    bvalid |-> aw_count_q == b_count_q + 1 && w_count_q == b_count_q + 1)
  else $error("write response without its address and data");

  assert property (@(posedge clk_i) disable iff (off) ar_count_q - r_count_q <= 1)
  else $error("more than one read outstanding");

  assert property (@(posedge clk_i) disable iff (off) rvalid |-> ar_count_q == r_count_q + 1)
  else $error("read response without its address");

  // DESCRIPTOR PUSH AND PPS PULSES
  assert property (@(posedge clk_i) disable iff (off)
    $past(push_valid) |-> !push_valid && push_resp_valid)
  else $error("push not a single clock, or no response in the next clock");

  assert property (@(posedge clk_i) disable iff (off) !(arm && disarm))
  else $error("arm and disarm together");

  // PROFILE CHECK
  // The precomputed bits always agree with the profile check of the set a
  // dwell starting now would use, with whole products.
  function automatic logic [PROFILES-1:0] profiles_valid(input dwell_cfg_t set);
    logic [PROFILES-1:0] valid;
    longint rows;
    longint fine;
    longint mid;
    longint along;
    longint across;
    longint el_step;
    for (int p = 0; p < PROFILES; p++) begin
      rows = longint'(set.grid[p].el_count);
      fine = longint'(set.grid[p].fine_size);
      mid = longint'(set.grid[p].mid_size);
      along = longint'(set.grid[p].recentre_along);
      across = longint'(set.grid[p].recentre_across);
      el_step = longint'(set.grid[p].el_step);
      valid[p] = set.grid[p].az_count != '0 && rows >= 1 && rows <= longint'(EL_ROWS_MAX)
          && set.grid[p].az_step != '0 && longint'(set.grid[p].az_start) <= 35999
          && longint'(set.grid[p].az_count) * longint'(set.grid[p].az_step) <= 36000
          && (rows == 1 || el_step >= 1)
          && longint'(set.grid[p].el_start) + (rows - 1) * el_step <= 9000
          && set.grid[p].fine_step != '0
          && (mid == 0 || set.grid[p].mid_step != '0)
          && fine % 2 == 1 && fine >= 3 && fine < longint'(EL_ROWS_MAX)
          && (mid == 0 || (mid % 2 == 1 && mid >= 3 && mid < longint'(EL_ROWS_MAX)))
          && (fine - 1) * longint'(set.grid[p].fine_step)
             <= (rows - 1) * longint'(set.grid[p].el_step)
          && (mid == 0 || (mid - 1) * longint'(set.grid[p].mid_step)
                          <= (rows - 1) * longint'(set.grid[p].el_step))
          && (along == 0
              || (along % 2 == 1 && along >= 3 && along < longint'(EL_ROWS_MAX)
                  && across % 2 == 1 && across >= 3 && across < longint'(EL_ROWS_MAX)
                  && ((along > across ? along : across) - 1) * longint'(set.grid[p].fine_step)
                     <= (rows - 1) * longint'(set.grid[p].el_step)));
    end
    return valid;
  endfunction

  a_profile_ok :
  assert property (@(posedge clk_i) !rst_ni || next_profile_ok == profiles_valid(next_set));

  // COUPLING CLAIM AND FREEZE
  // A set is claimed only by a start that applies an armed commit, and the
  // claim ends only with the load of that set.
  logic claim;

  assign claim = apply && set_armed;

  a_claim_set :
  assert property (@(posedge clk_i) disable iff (off) $past(claim) |-> claimed)
  else $error("an armed start did not claim the coupling set");

  a_claim_only_by_start :
  assert property (@(posedge clk_i) disable iff (off) $past(!claimed && !claim) |-> !claimed)
  else $error("coupling claimed without an armed start");

  a_claim_held :
  assert property (@(posedge clk_i) disable iff (off) $past(claimed && !loaded) |-> claimed)
  else $error("coupling claim ended without a load");

  a_claim_cleared :
  assert property (@(posedge clk_i) disable iff (off)
    $past(claimed && loaded && !claim) |-> !claimed)
  else $error("coupling claim held after its load");

  a_load_claimed :
  assert property (@(posedge clk_i) disable iff (off) loaded |-> claimed)
  else $error("coupling set loaded with no claim");

  a_no_write_frozen :
  assert property (@(posedge clk_i) disable iff (off) couple_write |-> !set_armed && !claimed)
  else $error("coupling write passed on while frozen");

  a_write_index :
  assert property (@(posedge clk_i) disable iff (off)
    couple_write |-> 32'(couple_write_index) < N * N)
  else $error("coupling write beyond the build's coefficients");

  a_read_index :
  assert property (@(posedge clk_i) disable iff (off)
    couple_read |-> 32'(couple_read_index) < N * N)
  else $error("coupling read beyond the build's coefficients");

endmodule

bind fg_csr fg_csr_chk #(
    .N(N)
) u_fg_csr_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .awvalid        (axil.awvalid),
    .awready        (axil.awready),
    .wvalid         (axil.wvalid),
    .wready         (axil.wready),
    .bvalid         (axil.bvalid),
    .bready         (axil.bready),
    .bresp          (axil.bresp),
    .arvalid        (axil.arvalid),
    .arready        (axil.arready),
    .rvalid         (axil.rvalid),
    .rready         (axil.rready),
    .rdata          (axil.rdata),
    .rresp          (axil.rresp),
    .push_valid     (push.valid),
    .push_resp_valid(push.resp_valid),
    .irq            (irq_o),
    .arm            (time_port.arm),
    .disarm         (time_port.disarm),
    .next_set       (cfg.next_set),
    .next_profile_ok(cfg.next_profile_ok),
    .export_base_low(cfg.export_base[11:0]),
    .export_stride_low(cfg.export_stride[11:0]),
    .apply          (cfg.apply),
    .set_armed      (cfg.set_armed),
    .claimed        (couple_claimed),
    .loaded         (couple.loaded),
    .couple_write   (couple.write),
    .couple_write_index(couple.write_index),
    .couple_read    (couple.read),
    .couple_read_index(couple.read_index)
);
