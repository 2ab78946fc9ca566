// AXI4 write-only memory with random backpressure, error injection and a
// monitor of the record ring.
module fg_tb_axi_mem
  import fg_pkg::*;
#(
  parameter int unsigned EXPORT_BEATS = 30
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  awvalid_i,
  output logic                  awready_o,
  input  logic [AXI_ADDR_W-1:0] awaddr_i,
  input  logic [           7:0] awlen_i,
  input  logic [           2:0] awsize_i,
  input  logic [           1:0] awburst_i,
  input  logic [           3:0] awcache_i,
  input  logic [           2:0] awprot_i,
  input  logic                  wvalid_i,
  output logic                  wready_o,
  input  logic [AXI_DATA_W-1:0] wdata_i,
  input  logic [AXI_STRB_W-1:0] wstrb_i,
  input  logic                  wlast_i,
  output logic                  bvalid_o,
  input  logic                  bready_i,
  output logic [           1:0] bresp_o
);

  localparam int unsigned RESP_DELAY_MAX = 12;
  localparam int unsigned EXPORT_OPEN_MAX = 2;  // export bursts without a response
  localparam longint unsigned ADDR_MASK = (64'd1 << AXI_ADDR_W) - 1;

  // KINDS OF BURSTS
  localparam int unsigned BURST_RECORD = 0;
  localparam int unsigned BURST_DUMP = 1;
  localparam int unsigned BURST_EXPORT = 2;

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int unsigned           beats;
    int unsigned           ordinal;
    int unsigned           kind;
    int                    slot;   // ring index of a dump or export burst
    logic [1:0]            resp;
  } burst_t;

  typedef struct {
    logic [1:0]            resp;
    longint unsigned       due;   // cycle from which the response may be sent
    int unsigned           kind;
    int                    slot;
    logic [AXI_ADDR_W-1:0] addr;
  } response_t;

  // PORTS
  // The channel state is registered, and reset holds every ready and valid
  // low at once, so no transfer can complete in any clock of a reset.
  logic awready_q;
  logic wready_q;
  logic bvalid_q;

  assign awready_o = awready_q && rst_ni;
  assign wready_o  = wready_q && rst_ni;
  assign bvalid_o  = bvalid_q && rst_ni;

  // BEHAVIOUR KNOBS
  int unsigned aw_stall;  // percent of clocks with ready low
  int unsigned w_stall;
  int unsigned b_stall;  // percent chance of an extra response delay
  int unsigned b_latency;  // clocks from a last data beat to its response, 0 for random
  logic [1:0] error_of[int unsigned];  // response by burst ordinal
  logic [1:0] error_at[longint unsigned];  // response by start address, used once

  // RING UNDER WATCH
  bit ring_enabled;
  logic [AXI_ADDR_W-1:0] ring_base;
  int unsigned ring_log2;
  bit slot_written[int unsigned];  // written and not yet freed by the reader

  // SPECTRUM DUMP UNDER WATCH
  bit dump_enabled;
  logic [AXI_ADDR_W-1:0] dump_base;
  longint unsigned dump_stride;
  int unsigned dump_open[int unsigned];  // dump bursts of a slot without a response

  // DUMP BEATS WRITTEN SINCE EACH SLOT WAS FREED
  bit dump_hit[longint unsigned];  // slot * 2^24 + beat index
  int unsigned dump_distinct[int unsigned];
  int unsigned dump_top[int unsigned];  // highest beat index + 1
  bit dump_again[int unsigned];  // a beat written twice

  // COVARIANCE EXPORT UNDER WATCH
  bit export_enabled;
  logic [AXI_ADDR_W-1:0] export_base;
  longint unsigned export_stride;
  int unsigned export_open[int unsigned];  // export bursts of a slot without a response
  int unsigned exports_open;  // export bursts without a response
  int unsigned max_exports_open;
  int unsigned export_bursts;
  logic [31:0] export_header[int unsigned];  // seq of the header written since reset
  bit [127:0] export_seen[int unsigned];  // beats written since the slot's header

  // FIRST ERROR RESPONSE
  bit first_error_seen;
  logic [AXI_ADDR_W-1:0] first_error_addr;
  logic [1:0] first_error_resp;
  int unsigned first_error_kind;
  int first_error_slot;  // ring index of a dump or export burst
  logic [15:0] first_error_id;  // from the header of the record or export, once written
  bit first_error_id_known;

  // STORAGE AND COUNTS
  logic [AXI_DATA_W-1:0] mem[longint unsigned];
  burst_t address_queue[$];
  response_t response_queue[$];
  int unsigned bursts_accepted;
  int unsigned record_bursts;  // bursts outside the dump and export areas
  int unsigned bursts_done;
  int unsigned beat_in_burst;
  int unsigned errors;
  int unsigned max_outstanding;
  longint unsigned cycle;

  initial begin
    aw_stall         = 0;
    w_stall          = 0;
    b_stall          = 0;
    b_latency        = 0;
    ring_enabled     = 1'b0;
    dump_enabled     = 1'b0;
    dump_base        = '0;
    dump_stride      = 0;
    export_enabled   = 1'b0;
    export_base      = '0;
    export_stride    = 0;
    exports_open     = 0;
    max_exports_open = 0;
    export_bursts    = 0;
    ring_base        = '0;
    ring_log2        = 0;
    bursts_accepted  = 0;
    record_bursts    = 0;
    bursts_done      = 0;
    beat_in_burst    = 0;
    errors           = 0;
    max_outstanding  = 0;
    cycle            = 0;
    first_error_seen = 1'b0;
    awready_q        = 1'b0;
    wready_q         = 1'b0;
    bvalid_q         = 1'b0;
    bresp_o          = 2'b00;
  end

  function automatic bit draw_ready(input int unsigned stall);
    return ($urandom % 100) >= stall;
  endfunction

  function automatic string kind_name(input int unsigned kind);
    if (kind == BURST_DUMP) return "dump";
    if (kind == BURST_EXPORT) return "export";
    return "record";
  endfunction

  // Beat of 16 bytes at a beat address (byte address / 16).
  function automatic logic [AXI_DATA_W-1:0] read_beat(input longint unsigned key);
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  // Ring slot of an address, or -1 outside the ring.
  function automatic int ring_slot(input logic [AXI_ADDR_W-1:0] addr);
    logic [AXI_ADDR_W-1:0] offset;
    if (addr < ring_base) return -1;
    offset = addr - ring_base;
    if ((offset >> 8) >= (1 << ring_log2)) return -1;
    return int'(offset >> 8);
  endfunction

  function automatic void set_ring(input logic [AXI_ADDR_W-1:0] base, input int unsigned log2);
    ring_enabled = 1'b1;
    ring_base    = base;
    ring_log2    = log2;
    slot_written.delete();
  endfunction

  function automatic void set_dump(input logic [AXI_ADDR_W-1:0] base,
                                   input longint unsigned stride);
    dump_enabled = 1'b1;
    dump_base    = base;
    dump_stride  = stride;
    dump_open.delete();
  endfunction

  function automatic void set_export(input logic [AXI_ADDR_W-1:0] base,
                                     input longint unsigned stride);
    export_enabled = 1'b1;
    export_base    = base;
    export_stride  = stride;
    export_open.delete();
    export_header.delete();
    export_seen.delete();
  endfunction

  // Dump slot of an address, or -1 outside the dump area.
  function automatic int dump_slot_of(input logic [AXI_ADDR_W-1:0] addr);
    longint unsigned offset;
    if (!dump_enabled || dump_stride == 0 || addr < dump_base) return -1;
    offset = 64'(addr - dump_base);
    if (offset / dump_stride >= 64'(1 << ring_log2)) return -1;
    return int'(offset / dump_stride);
  endfunction

  // Export slot of an address, or -1 outside the export area. The area wraps
  // at 2^40 like the block's own slot addresses.
  function automatic int export_slot_of(input logic [AXI_ADDR_W-1:0] addr);
    longint unsigned offset;
    if (!export_enabled || export_stride == 0) return -1;
    offset = 64'(addr - export_base);
    if (offset / export_stride >= 64'(1 << ring_log2)) return -1;
    return int'(offset / export_stride);
  endfunction

  // Beat index of an address within its export slot.
  function automatic longint unsigned export_index(input logic [AXI_ADDR_W-1:0] addr,
                                                   input int unsigned slot);
    return (64'(addr - export_base) - 64'(slot) * export_stride) / 16;
  endfunction

  // Beat address of the first beat of an export slot.
  function automatic longint unsigned export_first_beat(input int unsigned slot);
    return ((64'(export_base) + 64'(slot) * export_stride) & ADDR_MASK) >> 4;
  endfunction

  // Whether a header of this sequence number was written to the slot since
  // reset, and whether every beat of the slot followed it.
  function automatic bit export_holds(input int unsigned slot, input logic [31:0] seq);
    return export_header.exists(slot) && export_header[slot] == seq;
  endfunction

  function automatic bit export_whole(input int unsigned slot);
    bit [127:0] all;
    all = (128'd1 << EXPORT_BEATS) - 128'd1;
    return export_seen.exists(slot) && (export_seen[slot] & all) == all;
  endfunction

  // Address checks of a burst, which set its kind and slot.
  function automatic void check_address(inout burst_t burst, input logic [7:0] len);
    int              slot;
    int              dump;
    int              export_slot;
    longint unsigned index;
    slot = ring_slot(burst.addr);
    dump = dump_slot_of(burst.addr);
    export_slot = export_slot_of(burst.addr);
    burst.kind = BURST_RECORD;
    burst.slot = -1;
    if (!ring_enabled) return;

    // dump
    if (dump >= 0) begin
      burst.kind = BURST_DUMP;
      burst.slot = dump;
      if (len > 8'd15 || burst.addr[7:0] != 8'h00)
        fail($sformatf("dump burst at 0x%010h with awlen %0d", burst.addr, len));
      if (slot_written.exists(dump) && slot_written[dump])
        fail($sformatf("dump slot %0d written while its record is unread", dump));
      dump_open[dump] = dump_open.exists(dump) ? dump_open[dump] + 1 : 1;
      return;
    end

    // export
    if (export_slot >= 0) begin
      burst.kind = BURST_EXPORT;
      burst.slot = export_slot;
      index = export_index(burst.addr, export_slot);
      export_bursts++;
      if (len > 8'd15 || burst.addr[7:0] != 8'h00)
        fail($sformatf("export burst at 0x%010h with awlen %0d", burst.addr, len));
      if (index + 64'(len) + 1 > 64'(EXPORT_BEATS))
        fail($sformatf("export burst at 0x%010h with awlen %0d runs past beat %0d of slot %0d",
                       burst.addr, len, EXPORT_BEATS, export_slot));
      if (slot_written.exists(export_slot) && slot_written[export_slot])
        fail($sformatf("export slot %0d written while its record is unread", export_slot));
      exports_open++;
      if (exports_open > EXPORT_OPEN_MAX)
        fail($sformatf("%0d export bursts outstanding at 0x%010h", exports_open, burst.addr));
      if (exports_open > max_exports_open) max_exports_open = exports_open;
      export_open[export_slot] = export_open.exists(export_slot) ? export_open[export_slot] + 1 : 1;
      return;
    end

    // record
    if (slot < 0) fail($sformatf("burst at 0x%010h outside the ring", burst.addr));
    else if (burst.addr[7:0] != 8'h00)
      fail($sformatf("burst at 0x%010h off a slot boundary", burst.addr));
    else if (slot_written.exists(slot) && slot_written[slot])
      fail($sformatf("ring slot %0d written again before software freed it", slot));
    else if (dump_open.exists(slot) && dump_open[slot] != 0)
      fail($sformatf("record of ring slot %0d ahead of its dump's responses", slot));
    else if (export_open.exists(slot) && export_open[slot] != 0)
      fail($sformatf("record of ring slot %0d ahead of its export's responses", slot));
    if (slot >= 0) slot_written[slot] = 1'b1;
  endfunction

  function automatic void fail(input string text);
    $display("TB_ERROR memory: %s", text);
    errors++;
  endfunction

  function automatic void free_slot(input int unsigned slot);
    slot_written[slot] = 1'b0;
    forget_dump(slot);
  endfunction

  function automatic void forget_dump(input int unsigned slot);
    if (dump_top.exists(slot))
      for (int unsigned i = 0; i < dump_top[slot]; i++)
        if (dump_hit.exists(64'(slot) << 24 | 64'(i))) dump_hit.delete(64'(slot) << 24 | 64'(i));
    dump_distinct[slot] = 0;
    dump_top[slot] = 0;
    dump_again[slot] = 1'b0;
  endfunction

  function automatic void note_dump_beat(input int unsigned slot, input longint unsigned index);
    longint unsigned key;
    key = 64'(slot) << 24 | index;
    if (!dump_distinct.exists(slot)) forget_dump(slot);
    if (dump_hit.exists(key)) dump_again[slot] = 1'b1;
    else begin
      dump_hit[key] = 1'b1;
      dump_distinct[slot]++;
    end
    if (index + 1 > 64'(dump_top[slot])) dump_top[slot] = int'(index + 1);
  endfunction

  // Beat 0 of an export starts the slot afresh.
  function automatic void note_export_beat(input int unsigned slot, input longint unsigned index,
                                           input logic [AXI_DATA_W-1:0] data);
    if (index == 0) begin
      export_header[slot] = data[31:0];
      export_seen[slot] = '0;
      if (first_error_seen && !first_error_id_known && first_error_kind == BURST_EXPORT &&
          first_error_slot == int'(slot)) begin
        first_error_id = data[47:32];
        first_error_id_known = 1'b1;
      end
    end
    if (!export_seen.exists(slot)) export_seen[slot] = '0;
    if (index < 128) export_seen[slot][7'(index)] = 1'b1;
  endfunction

  // Dump beats of a slot since it was freed, and whether they are exactly
  // beats 0 up, once each.
  function automatic int unsigned dump_written(input int unsigned slot, output bit in_order);
    if (!dump_distinct.exists(slot)) begin
      in_order = 1'b1;
      return 0;
    end
    in_order = !dump_again[slot] && dump_top[slot] == dump_distinct[slot];
    return dump_distinct[slot];
  endfunction

  function automatic void clear();
    address_queue.delete();
    response_queue.delete();
    slot_written.delete();
    dump_open.delete();
    dump_hit.delete();
    dump_distinct.delete();
    dump_top.delete();
    dump_again.delete();
    export_open.delete();
    export_header.delete();
    export_seen.delete();
    exports_open = 0;
    first_error_seen = 1'b0;
    beat_in_burst = 0;
  endfunction

  // First error response: its address, and the dwell ID from the header of
  // the record or export, or later from the dump's record.
  function automatic void capture_error(input response_t response);
    longint unsigned header;
    first_error_seen = 1'b1;
    first_error_addr = response.addr;
    first_error_resp = response.resp;
    first_error_kind = response.kind;
    first_error_slot = response.slot;
    first_error_id_known = 1'b0;
    if (response.kind == BURST_RECORD) begin
      first_error_id = read_beat(64'(response.addr[AXI_ADDR_W-1:4]))[47:32];
      first_error_id_known = 1'b1;
    end else if (response.kind == BURST_EXPORT && export_header.exists(response.slot)) begin
      header = export_first_beat(response.slot);
      first_error_id = read_beat(header)[47:32];
      first_error_id_known = 1'b1;
    end
  endfunction

  // CHANNELS
  // The model keeps its state in blocking assignments and drives the port
  // with nonblocking ones, like the snapshot source.
  initial
    forever begin
      burst_t      burst;
      response_t   response;
      int unsigned delay;
      @(posedge clk_i);
      cycle = cycle + 1;
      if (!rst_ni) begin
        awready_q <= 1'b0;
        wready_q  <= 1'b0;
        bvalid_q  <= 1'b0;
        clear();
      end else begin
        // address
        if (awvalid_i && awready_q) begin
          burst.addr    = awaddr_i;
          burst.beats   = int'(awlen_i) + 1;
          burst.ordinal = bursts_accepted;
          bursts_accepted++;
          if (awsize_i != 3'd4 || awburst_i != 2'b01 || awcache_i != 4'b0011 || awprot_i != 3'd0)
        begin
            $display("TB_ERROR memory: burst at 0x%010h with size %0d burst %0d cache %0d prot %0d",
                     awaddr_i, awsize_i, awburst_i, awcache_i, awprot_i);
            errors++;
          end
          check_address(burst, awlen_i);
          if (burst.kind == BURST_RECORD) record_bursts++;
          burst.resp = 2'b00;
          if (error_at.exists(64'(awaddr_i))) begin
            burst.resp = error_at[64'(awaddr_i)];
            error_at.delete(64'(awaddr_i));
          end
          if (error_of.exists(burst.ordinal)) burst.resp = error_of[burst.ordinal];
          address_queue.push_back(burst);
        end

        // data
        if (wvalid_i && wready_q) begin
          if (address_queue.size() == 0) begin
            $display("TB_ERROR memory: write data before its address");
            errors++;
          end else begin
            burst = address_queue[0];
            mem[64'(burst.addr[AXI_ADDR_W-1:4])+64'(beat_in_burst)] = wdata_i;
            if (burst.kind == BURST_DUMP)
              note_dump_beat(burst.slot,
                             (64'(burst.addr) - 64'(dump_base) - 64'(burst.slot) * dump_stride)
                             / 16 + 64'(beat_in_burst));
            else if (burst.kind == BURST_EXPORT)
              note_export_beat(burst.slot, export_index(burst.addr, burst.slot) +
                               64'(beat_in_burst), wdata_i);
            else if (beat_in_burst == 0 && first_error_seen && !first_error_id_known &&
                     first_error_kind == BURST_DUMP && ring_slot(burst.addr) == first_error_slot)
            begin
              first_error_id = wdata_i[47:32];
              first_error_id_known = 1'b1;
            end
            if (wstrb_i !== '1) begin
              $display("TB_ERROR memory: partial strobes 0x%04h", wstrb_i);
              errors++;
            end
            beat_in_burst++;
            if (wlast_i !== (beat_in_burst == burst.beats)) begin
              $display("TB_ERROR memory: wlast %0b on beat %0d of %0d", wlast_i, beat_in_burst,
                       burst.beats);
              errors++;
            end
            if (beat_in_burst == burst.beats) begin
              void'(address_queue.pop_front());
              beat_in_burst = 0;
              response.resp = burst.resp;
              // A fixed latency counts from this clock to the one in which
              // bvalid is first sampled, so it is driven one clock ahead.
              if (b_latency != 0) begin
                response.due = cycle + 64'(b_latency) - 1;
              end else begin
                delay = ($urandom % 100) < b_stall ? $urandom % RESP_DELAY_MAX : 0;
                response.due = cycle + 1 + 64'(delay);
              end
              response.kind = burst.kind;
              response.slot = burst.slot;
              response.addr = burst.addr;
              response_queue.push_back(response);
            end
          end
        end

        // response
        if (bvalid_q && bready_i) begin
          if (response_queue[0].kind == BURST_DUMP) dump_open[response_queue[0].slot]--;
          if (response_queue[0].kind == BURST_EXPORT) begin
            export_open[response_queue[0].slot]--;
            exports_open--;
          end
          if (response_queue[0].resp != 2'b00 && !first_error_seen)
            capture_error(response_queue[0]);
          void'(response_queue.pop_front());
          bursts_done++;
        end
        if (response_queue.size() > 0 && response_queue[0].due <= cycle) begin
          bvalid_q <= 1'b1;
          bresp_o  <= response_queue[0].resp;
        end else begin
          bvalid_q <= 1'b0;
        end

        if (bursts_accepted - bursts_done > max_outstanding)
          max_outstanding = bursts_accepted - bursts_done;
        awready_q <= draw_ready(aw_stall);
        wready_q  <= draw_ready(w_stall);
      end
    end

endmodule
