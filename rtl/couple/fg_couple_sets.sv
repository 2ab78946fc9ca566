// Pending and active coupling sets, with the register port of the pending set.
module fg_couple_sets
  import fg_pkg::*;
#(
  parameter int unsigned N = 16
) (
  input  logic                                              clk_i,
  input  logic                                              rst_ni,
  input  logic                                              write_i,
  input  logic [COUPLE_INDEX_W-1:0]                         write_index_i,
  input  logic                                              write_imag_i,
  input  logic [        COEF_W-1:0]                         write_data_i,
  input  logic [               2:0]                         write_strb_i,
  input  logic                                              read_i,
  input  logic [COUPLE_INDEX_W-1:0]                         read_index_i,
  input  logic                                              read_imag_i,
  output logic [        COEF_W-1:0]                         read_data_o,
  input  logic                                              load_i,         // active <= pending
  output logic [             N-1:0][N-1:0][1:0][COEF_W-1:0] active_o        // [m][n], [0] real
);

  localparam int unsigned ENTRIES = N * N;
  localparam int unsigned GROUP_W = 4;  // index bits resolved in the first read clock
  localparam int unsigned GROUP = 1 << GROUP_W;
  localparam int unsigned GROUPS = (ENTRIES + GROUP - 1) / GROUP;
  localparam int unsigned SELECT_W = COUPLE_INDEX_W - GROUP_W;
  localparam logic [COEF_W-1:0] ONE = COEF_W'(1) << COEF_FRAC;

  if (COUPLE_READ_LATENCY != 2) begin : g_read_latency_check
    $error("fg_couple_sets: the read multiplexer has two stages");
  end
  if (ENTRIES > (1 << COUPLE_INDEX_W)) begin : g_index_check
    $error("fg_couple_sets: COUPLE_INDEX_W is too narrow for N");
  end

  typedef logic [N-1:0][N-1:0][1:0][COEF_W-1:0] set_t;

  function automatic set_t identity();
    set_t value;
    for (int m = 0; m < N; m++) begin
      for (int n = 0; n < N; n++) begin
        value[m][n] = '0;
      end
      value[m][m][0] = ONE;
    end
    return value;
  endfunction

  // BYTE LANES
  // Lanes 0 and 1 hold bits 7:0 and 15:8, lane 2 bits 17:16.
  logic [COEF_W-1:0] strb_mask;

  always_comb begin
    strb_mask = '0;
    for (int bit_index = 0; bit_index < COEF_W; bit_index++) begin
      strb_mask[bit_index] = write_strb_i[bit_index/8];
    end
  end

  // PENDING SET
  set_t pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= identity();
    end else if (write_i) begin
      for (int m = 0; m < N; m++) begin
        for (int n = 0; n < N; n++) begin
          if (write_index_i == COUPLE_INDEX_W'(N * m + n)) begin
            pending_q[m][n][write_imag_i] <= (write_data_i & strb_mask)
                | (pending_q[m][n][write_imag_i] & ~strb_mask);
          end
        end
      end
    end
  end

  // ACTIVE SET
  set_t active_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= identity();
    end else if (load_i) begin
      active_q <= pending_q;
    end
  end

  assign active_o = active_q;

  // READ
  // The first clock picks one word in each group of 16 indices, the second
  // picks the group. Indices at or beyond N N read as zero.
  logic [GROUPS*GROUP-1:0][1:0][COEF_W-1:0] flat;

  always_comb begin
    for (int k = 0; k < GROUPS * GROUP; k++) begin
      flat[k] = '0;
    end
    for (int m = 0; m < N; m++) begin
      for (int n = 0; n < N; n++) begin
        flat[N*m+n] = pending_q[m][n];
      end
    end
  end

  logic [  GROUPS-1:0][COEF_W-1:0] group_q;
  logic [SELECT_W-1:0]             select_q;
  logic                            read_q;

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < GROUPS; g++) begin
      group_q[g] <= flat[GROUP*g+int'(read_index_i[GROUP_W-1:0])][read_imag_i];
    end
    select_q <= read_index_i[COUPLE_INDEX_W-1:GROUP_W];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
    end else begin
      read_q <= read_i;
    end
  end

  logic [COEF_W-1:0] read_data_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_data_q <= '0;
    end else if (read_q) begin
      read_data_q <= '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (select_q == SELECT_W'(g)) begin
          read_data_q <= group_q[g];
        end
      end
    end
  end

  assign read_data_o = read_data_q;

endmodule
