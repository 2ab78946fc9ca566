// Protocol and reset assertions at the ports of the direction finder.
module fg_doa_chk
  import fg_pkg::*;
#(
  parameter int unsigned N     = 16,
  parameter int unsigned M_MAX = 6
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   s_axis_tvalid_i,
  input logic                   pps_i,
  input logic                   s_axil_awvalid_i,
  input logic                   s_axil_awready_o,
  input logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
  input logic                   s_axil_wvalid_i,
  input logic                   s_axil_wready_o,
  input logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
  input logic [            3:0] s_axil_wstrb_i,
  input logic                   s_axil_bvalid_o,
  input logic                   s_axil_bready_i,
  input logic [            1:0] s_axil_bresp_o,
  input logic                   s_axil_arvalid_i,
  input logic                   s_axil_arready_o,
  input logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
  input logic                   s_axil_rvalid_o,
  input logic                   s_axil_rready_i,
  input logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
  input logic [            1:0] s_axil_rresp_o,
  input logic                   m_axi_awvalid_o,
  input logic                   m_axi_awready_i,
  input logic [ AXI_ADDR_W-1:0] m_axi_awaddr_o,
  input logic [            7:0] m_axi_awlen_o,
  input logic [            2:0] m_axi_awsize_o,
  input logic [            1:0] m_axi_awburst_o,
  input logic [            3:0] m_axi_awcache_o,
  input logic [            2:0] m_axi_awprot_o,
  input logic                   m_axi_wvalid_o,
  input logic                   m_axi_wready_i,
  input logic [ AXI_DATA_W-1:0] m_axi_wdata_o,
  input logic [ AXI_STRB_W-1:0] m_axi_wstrb_o,
  input logic                   m_axi_wlast_o,
  input logic                   m_axi_bvalid_i,
  input logic                   m_axi_bready_o,
  input logic [            1:0] m_axi_bresp_i,
  input logic                   irq_o,
  input logic                   res_strobe_o,
  input logic [       ID_W-1:0] res_dwell_id_o,
  input logic                   res_error_o
);

  localparam int unsigned BEATS = record_beats(N, M_MAX);
  localparam int unsigned OUTSTANDING_MAX = 4;
  localparam int unsigned COUNT_W = 32;
  localparam logic [2:0] SIZE_16_BYTES = 3'd4;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam logic [3:0] CACHE_MODIFIABLE = 4'b0011;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned DUMP_LEN_MAX = 15;  // awlen of a dump or export burst
  localparam int unsigned LEN_DEPTH = 8;
  localparam int unsigned LEN_PTR_W = 3;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_LOG2_SIZE = 12'h098;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h0A0;

  // HANDSHAKES
  logic axil_aw_fire;
  logic axil_w_fire;
  logic axil_b_fire;
  logic axil_ar_fire;
  logic axil_r_fire;
  logic axi_aw_fire;
  logic axi_w_fire;
  logic axi_b_fire;

  assign axil_aw_fire = s_axil_awvalid_i && s_axil_awready_o;
  assign axil_w_fire  = s_axil_wvalid_i && s_axil_wready_o;
  assign axil_b_fire  = s_axil_bvalid_o && s_axil_bready_i;
  assign axil_ar_fire = s_axil_arvalid_i && s_axil_arready_o;
  assign axil_r_fire  = s_axil_rvalid_o && s_axil_rready_i;
  assign axi_aw_fire  = m_axi_awvalid_o && m_axi_awready_i;
  assign axi_w_fire   = m_axi_wvalid_o && m_axi_wready_i;
  assign axi_b_fire   = m_axi_bvalid_i && m_axi_bready_o;

  // TRANSFER COUNTS
  logic [  COUNT_W-1:0] axil_aw_count;
  logic [  COUNT_W-1:0] axil_w_count;
  logic [  COUNT_W-1:0] axil_b_count;
  logic [  COUNT_W-1:0] axil_ar_count;
  logic [  COUNT_W-1:0] axil_r_count;
  logic [  COUNT_W-1:0] axi_aw_count;
  logic [  COUNT_W-1:0] axi_burst_count;  // bursts whose last beat was sent
  logic [  COUNT_W-1:0] axi_b_count;
  logic [          7:0] axi_beat;  // beat within the current burst
  logic                 reset_seen;

  // LENGTHS OF ACCEPTED BURSTS, IN DATA ORDER
  logic [          7:0] burst_len                                                [LEN_DEPTH];
  logic [LEN_PTR_W-1:0] len_write;
  logic [LEN_PTR_W-1:0] len_read;
  logic [          7:0] data_len;  // awlen of the burst whose data is on the bus

  assign data_len = len_write == len_read ? m_axi_awlen_o : burst_len[len_read];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      len_write <= '0;
      len_read  <= '0;
    end else begin
      if (axi_aw_fire) begin
        burst_len[len_write] <= m_axi_awlen_o;
        len_write            <= len_write + 1'b1;
      end
      if (axi_w_fire && m_axi_wlast_o) len_read <= len_read + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      axil_aw_count   <= '0;
      axil_w_count    <= '0;
      axil_b_count    <= '0;
      axil_ar_count   <= '0;
      axil_r_count    <= '0;
      axi_aw_count    <= '0;
      axi_burst_count <= '0;
      axi_b_count     <= '0;
      axi_beat        <= '0;
      reset_seen      <= 1'b1;
    end else begin
      axil_aw_count <= axil_aw_count + COUNT_W'(axil_aw_fire);
      axil_w_count  <= axil_w_count + COUNT_W'(axil_w_fire);
      axil_b_count  <= axil_b_count + COUNT_W'(axil_b_fire);
      axil_ar_count <= axil_ar_count + COUNT_W'(axil_ar_fire);
      axil_r_count  <= axil_r_count + COUNT_W'(axil_r_fire);
      axi_aw_count  <= axi_aw_count + COUNT_W'(axi_aw_fire);
      axi_b_count   <= axi_b_count + COUNT_W'(axi_b_fire);
      if (axi_w_fire) begin
        if (m_axi_wlast_o) begin
          axi_beat        <= '0;
          axi_burst_count <= axi_burst_count + 1'b1;
        end else begin
          axi_beat <= axi_beat + 1'b1;
        end
      end
    end
  end

  // RING OCCUPANCY SEEN FROM THE PORTS
  // Commits since reset give the sequence number of the next commit, and the
  // ring registers are followed through the register writes.
  logic [AXIL_ADDR_W-1:0] write_addr;
  logic [AXIL_DATA_W-1:0] write_data;
  logic [            3:0] write_strb;
  logic                   write_addr_held;
  logic                   write_data_held;
  logic [    COUNT_W-1:0] commits;
  logic [    COUNT_W-1:0] ring_tail;
  logic [            4:0] ring_log2;
  logic                   ring_full;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_addr_held <= 1'b0;
      write_data_held <= 1'b0;
      commits         <= '0;
      ring_tail       <= '0;
      ring_log2       <= '0;
    end else begin
      if (axil_aw_fire) begin
        write_addr      <= s_axil_awaddr_i;
        write_addr_held <= 1'b1;
      end
      if (axil_w_fire) begin
        write_data      <= s_axil_wdata_i;
        write_strb      <= s_axil_wstrb_i;
        write_data_held <= 1'b1;
      end
      if (axil_b_fire) begin
        write_addr_held <= 1'b0;
        write_data_held <= 1'b0;
        if (s_axil_bresp_o == 2'b00 && write_addr_held && write_data_held &&
            write_strb == 4'hF) begin
          if (write_addr[11:2] == REG_RING_TAIL[11:2]) ring_tail <= write_data;
          if (write_addr[11:2] == REG_RING_LOG2_SIZE[11:2]) ring_log2 <= write_data[4:0];
        end
      end
      commits <= commits + COUNT_W'(res_strobe_o);
    end
  end

  assign ring_full = ring_log2 <= 5'd16 && commits - ring_tail >= (COUNT_W'(1) << ring_log2);

  // verible-verilog-format: off
  // RING FULL WHILE DWELLS ARRIVE
  c_ring_full_commit :
  cover property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && res_strobe_o && ring_full);

  c_ring_full_result :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && res_strobe_o && !res_error_o && ring_full);

  // REGISTER SLAVE
  // Each antecedent also holds the sampled reset, because disable iff reads
  // rst_ni already high at the edge that releases it, which for a reset of one
  // clock is its only edge. The shared fg_reset_chk term is not used, because
  // it would also cut the first clock after reset, in which an access may start.
  a_axil_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_awvalid_i && !s_axil_awready_o |=> s_axil_awvalid_i && $stable(
      s_axil_awaddr_i
  ));

  a_axil_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_wvalid_i && !s_axil_wready_o |=>
      s_axil_wvalid_i && $stable(
      {s_axil_wdata_i, s_axil_wstrb_i}
  ));

  a_axil_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_arvalid_i && !s_axil_arready_o |=> s_axil_arvalid_i && $stable(
      s_axil_araddr_i
  ));

  a_axil_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_bvalid_o && !s_axil_bready_i |=> s_axil_bvalid_o && $stable(
      s_axil_bresp_o
  ));

  a_axil_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_rvalid_o && !s_axil_rready_i |=>
      s_axil_rvalid_o && $stable(
      {s_axil_rdata_o, s_axil_rresp_o}
  ));

  a_axil_b_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_bvalid_o |-> axil_aw_count > axil_b_count && axil_w_count > axil_b_count);

  a_axil_r_after_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && s_axil_rvalid_o |-> axil_ar_count > axil_r_count);

  a_axil_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && s_axil_bvalid_o |-> !$isunknown(
      s_axil_bresp_o
  ));

  a_axil_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && s_axil_rvalid_o |-> !$isunknown(
      {s_axil_rdata_o, s_axil_rresp_o}
  ));

  // RECORD MASTER
  a_axi_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_awvalid_o && !m_axi_awready_i |=>
      m_axi_awvalid_o && $stable(
      {m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o,
                                  m_axi_awburst_o, m_axi_awcache_o, m_axi_awprot_o}
  ));

  a_axi_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_wvalid_o && !m_axi_wready_i |=>
      m_axi_wvalid_o && $stable(
      {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o}
  ));

  a_axi_b_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable(
      m_axi_bresp_i
  ));

  a_axi_aw_attributes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_awvalid_o |->
      m_axi_awsize_o == SIZE_16_BYTES &&
      m_axi_awburst_o == BURST_INCR && m_axi_awcache_o == CACHE_MODIFIABLE &&
      m_axi_awprot_o == 3'b000);

  // A record burst has the record's length. A dump or export burst has up to
  // 16 beats and starts on a 256-byte boundary.
  a_axi_aw_length :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_awvalid_o |->
      m_axi_awlen_o == 8'(BEATS - 1) ||
      (m_axi_awlen_o <= 8'(DUMP_LEN_MAX) && m_axi_awaddr_o[7:0] == 8'h00));

  a_axi_4k_boundary :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_awvalid_o |->
      32'(m_axi_awaddr_o[11:0]) + (32'(m_axi_awlen_o) + 1) * 16 <= PAGE_BYTES);

  a_axi_aw_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_awvalid_o |-> m_axi_awaddr_o[3:0] == 4'h0);

  a_axi_full_strobes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_wvalid_o |-> m_axi_wstrb_o == '1);

  a_axi_wlast :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_wvalid_o |-> m_axi_wlast_o == (axi_beat == data_len));

  // A burst's data may go with its address in one clock, never ahead of it.
  a_axi_data_after_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_wvalid_o |-> axi_aw_count + COUNT_W'(axi_aw_fire) > axi_burst_count);

  a_axi_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni |-> axi_aw_count - axi_b_count <= OUTSTANDING_MAX);

  a_axi_b_after_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rst_ni && m_axi_bvalid_i |-> axi_burst_count > axi_b_count);

  // RESET
  a_reset_no_transfer :
  assert property (@(posedge clk_i)
    !rst_ni |-> !(axil_aw_fire || axil_w_fire || axil_b_fire || axil_ar_fire || axil_r_fire ||
                  axi_aw_fire || axi_w_fire || axi_b_fire));

  // Registered outputs take their reset value at the first reset edge, so
  // they are checked from the second clock of a reset.
  a_reset_idle :
  assert property (@(posedge clk_i) !rst_ni && $past(
      !rst_ni
  ) |-> !s_axil_awready_o && !s_axil_wready_o && !s_axil_arready_o && !s_axil_bvalid_o &&
      !s_axil_rvalid_o && !m_axi_awvalid_o && !m_axi_wvalid_o && !irq_o && !res_strobe_o);

  a_outputs_known :
  assert property (@(posedge clk_i) reset_seen |-> !$isunknown(
      {
        s_axil_awready_o,
        s_axil_wready_o,
        s_axil_arready_o,
        s_axil_bvalid_o,
        s_axil_rvalid_o,
        m_axi_awvalid_o,
        m_axi_wvalid_o,
        m_axi_bready_o,
        irq_o,
        res_strobe_o
      }
  ));

  a_inputs_known :
  assert property (@(posedge clk_i) rst_ni |-> !$isunknown({s_axis_tvalid_i, pps_i}));

  // RESULT STROBE
  a_strobe_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && res_strobe_o |-> !$isunknown(
      {res_dwell_id_o, res_error_o}
  ));

  a_aw_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && m_axi_awvalid_o |-> !$isunknown(
      {m_axi_awaddr_o, m_axi_awlen_o}
  ));

  a_w_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && m_axi_wvalid_o |-> !$isunknown(
      {m_axi_wdata_o, m_axi_wlast_o}
  ));

  // verible-verilog-format: on

endmodule

bind fg_doa fg_doa_chk #(
  .N    (N),
  .M_MAX(M_MAX)
) u_doa_chk (
  .clk_i           (clk_i),
  .rst_ni          (rst_ni),
  .s_axis_tvalid_i (s_axis_tvalid_i),
  .pps_i           (pps_i),
  .s_axil_awvalid_i(s_axil_awvalid_i),
  .s_axil_awready_o(s_axil_awready_o),
  .s_axil_awaddr_i (s_axil_awaddr_i),
  .s_axil_wvalid_i (s_axil_wvalid_i),
  .s_axil_wready_o (s_axil_wready_o),
  .s_axil_wdata_i  (s_axil_wdata_i),
  .s_axil_wstrb_i  (s_axil_wstrb_i),
  .s_axil_bvalid_o (s_axil_bvalid_o),
  .s_axil_bready_i (s_axil_bready_i),
  .s_axil_bresp_o  (s_axil_bresp_o),
  .s_axil_arvalid_i(s_axil_arvalid_i),
  .s_axil_arready_o(s_axil_arready_o),
  .s_axil_araddr_i (s_axil_araddr_i),
  .s_axil_rvalid_o (s_axil_rvalid_o),
  .s_axil_rready_i (s_axil_rready_i),
  .s_axil_rdata_o  (s_axil_rdata_o),
  .s_axil_rresp_o  (s_axil_rresp_o),
  .m_axi_awvalid_o (m_axi_awvalid_o),
  .m_axi_awready_i (m_axi_awready_i),
  .m_axi_awaddr_o  (m_axi_awaddr_o),
  .m_axi_awlen_o   (m_axi_awlen_o),
  .m_axi_awsize_o  (m_axi_awsize_o),
  .m_axi_awburst_o (m_axi_awburst_o),
  .m_axi_awcache_o (m_axi_awcache_o),
  .m_axi_awprot_o  (m_axi_awprot_o),
  .m_axi_wvalid_o  (m_axi_wvalid_o),
  .m_axi_wready_i  (m_axi_wready_i),
  .m_axi_wdata_o   (m_axi_wdata_o),
  .m_axi_wstrb_o   (m_axi_wstrb_o),
  .m_axi_wlast_o   (m_axi_wlast_o),
  .m_axi_bvalid_i  (m_axi_bvalid_i),
  .m_axi_bready_o  (m_axi_bready_o),
  .m_axi_bresp_i   (m_axi_bresp_i),
  .irq_o           (irq_o),
  .res_strobe_o    (res_strobe_o),
  .res_dwell_id_o  (res_dwell_id_o),
  .res_error_o     (res_error_o)
);
