// Address map and byte-lane functions of the register block.
package fg_csr_pkg;

  import fg_pkg::*;

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  // ADDRESS MAP
  localparam addr_t REG_BUILD = 12'h000;
  localparam addr_t REG_CTRL = 12'h004;
  localparam addr_t REG_STATUS = 12'h008;
  localparam addr_t REG_ERROR = 12'h00C;
  localparam addr_t REG_IRQ_STATUS = 12'h010;
  localparam addr_t REG_IRQ_ENABLE = 12'h014;
  localparam addr_t REG_LATENCY = 12'h018;
  localparam addr_t REG_DESC_START_LO = 12'h020;
  localparam addr_t REG_DESC_START_HI = 12'h024;
  localparam addr_t REG_DESC_SNAPSHOTS = 12'h028;
  localparam addr_t REG_DESC_DECIM = 12'h02C;
  localparam addr_t REG_DESC_RHO = 12'h030;
  localparam addr_t REG_DESC_MODE = 12'h034;
  localparam addr_t REG_DESC_ID = 12'h038;
  localparam addr_t REG_DESC_PUSH = 12'h03C;
  localparam addr_t REG_PUSH_SEQ = 12'h040;
  localparam addr_t REG_LEVELS = 12'h044;
  localparam addr_t REG_TIME_LO = 12'h050;
  localparam addr_t REG_TIME_HI = 12'h054;
  localparam addr_t REG_PPS_TIME_LO = 12'h058;
  localparam addr_t REG_PPS_TIME_HI = 12'h05C;
  localparam addr_t REG_PPS_ARM = 12'h060;
  localparam addr_t REG_AUTO_THRESH = 12'h070;
  localparam addr_t REG_NOISE_FLOOR = 12'h074;
  localparam addr_t REG_SIGNAL_FLOOR = 12'h078;
  localparam addr_t REG_DEAD_FLOOR = 12'h07C;
  localparam addr_t REG_DEPTH_THRESH = 12'h080;
  localparam addr_t REG_COUNT_RULE = 12'h084;
  localparam addr_t REG_CFG_COMMIT = 12'h088;
  localparam addr_t REG_MERGE_SEP = 12'h08C;
  localparam addr_t REG_RING_BASE_LO = 12'h090;
  localparam addr_t REG_RING_BASE_HI = 12'h094;
  localparam addr_t REG_RING_LOG2_SIZE = 12'h098;
  localparam addr_t REG_RING_HEAD = 12'h09C;
  localparam addr_t REG_RING_TAIL = 12'h0A0;
  localparam addr_t REG_RING_ISSUE = 12'h0A4;
  localparam addr_t REG_DUMP_BASE_LO = 12'h0A8;
  localparam addr_t REG_DUMP_BASE_HI = 12'h0AC;
  localparam addr_t REG_DUMP_STRIDE = 12'h0B0;
  localparam addr_t REG_EXPORT_BASE_LO = 12'h0B4;
  localparam addr_t REG_EXPORT_BASE_HI = 12'h0B8;
  localparam addr_t REG_EXPORT_STRIDE = 12'h0BC;
  localparam addr_t REG_BUS_ERR_ADDR_LO = 12'h0C0;
  localparam addr_t REG_BUS_ERR_ADDR_HI = 12'h0C4;
  localparam addr_t REG_BUS_ERR_INFO = 12'h0C8;
  localparam addr_t REG_CNT_FIRST = 12'h0D0;  // eight counters, 4 bytes apart
  localparam addr_t REG_POL_RATIO = 12'h0F0;
  localparam addr_t REG_POL_EL_MIN = 12'h0F4;
  localparam addr_t REG_COUPLE_STATUS = 12'h0F8;
  localparam addr_t REG_COUPLE_SEQ = 12'h0FC;

  // Arrays: grid profiles at 0x100 + 0x20p, RECENTRE at 0x180 + 4p, ALPHA at 0x200 + 4k,
  // CAL at 0x300 + 8n, COUPLE_RE and COUPLE_IM at 0x800 + 8(N m + n)
  localparam logic [4:0] GRID_PAGE = 5'b00010;
  localparam logic [7:0] RECENTRE_PAGE = 8'h18;
  localparam logic [3:0] ALPHA_PAGE = 4'h2;
  localparam logic [3:0] CAL_PAGE = 4'h3;
  localparam logic COUPLE_PAGE = 1'b1;  // address bit 11
  localparam logic [2:0] GRID_AZ_START = 3'd0;
  localparam logic [2:0] GRID_AZ_STEP = 3'd1;
  localparam logic [2:0] GRID_AZ_COUNT = 3'd2;
  localparam logic [2:0] GRID_EL_START = 3'd3;
  localparam logic [2:0] GRID_EL_STEP = 3'd4;
  localparam logic [2:0] GRID_EL_COUNT = 3'd5;
  localparam logic [2:0] GRID_FINE = 3'd6;
  localparam logic [2:0] GRID_MID = 3'd7;

  // Byte-lane merge
  function automatic word_t merge(input word_t old, input word_t data, input logic [3:0] strb);
    word_t merged;
    for (int lane = 0; lane < 4; lane++) begin
      merged[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic word_t lane_mask(input logic [3:0] strb);
    word_t mask;
    for (int lane = 0; lane < 4; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

  function automatic logic word_match(input addr_t addr, input addr_t reg_addr);
    return ((addr ^ reg_addr) & ~addr_t'(3)) == '0;  // byte offset ignored
  endfunction

endpackage
