// Sorted list of the smallest keys inserted since the last clear.
module fg_valley_list #(
  parameter int unsigned DEPTH   = 6,
  parameter int unsigned KEY_W   = 64,
  parameter int unsigned TAG_W   = 32,
  parameter int unsigned MATCH_W = 32
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        clear_i,
  input  logic                        insert_i,
  input  logic                        dedup_i,   // drop a key whose low MATCH_W bits are listed
  input  logic [KEY_W-1:0]            key_i,
  input  logic [TAG_W-1:0]            tag_i,
  output logic [DEPTH-1:0]            valid_o,
  output logic [DEPTH-1:0][KEY_W-1:0] key_o,
  output logic [DEPTH-1:0][TAG_W-1:0] tag_o
);

  logic [DEPTH-1:0] valid_q;
  logic [DEPTH-1:0][KEY_W-1:0] key_q;
  logic [DEPTH-1:0][TAG_W-1:0] tag_q;

  logic [DEPTH-1:0] below;
  logic [DEPTH-1:0] lead;  // slot that takes the new key
  logic [DEPTH-1:0] match;
  logic [DEPTH-1:0] valid_up;
  logic [DEPTH-1:0][KEY_W-1:0] key_up;
  logic [DEPTH-1:0][TAG_W-1:0] tag_up;
  logic accept;

  // ORDER AND DUPLICATES
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      below[i] = !valid_q[i] || (key_i < key_q[i]);
      match[i] = valid_q[i] && (key_i[MATCH_W-1:0] == key_q[i][MATCH_W-1:0]);
    end
  end

  assign accept      = insert_i && !(dedup_i && |match);

  // SHIFT INSERT
  // The valid entries form a sorted prefix, so below is a suffix mask and lead
  // has at most one bit set.
  assign lead[0]     = below[0];
  assign valid_up[0] = 1'b1;
  assign key_up[0]   = key_i;
  assign tag_up[0]   = tag_i;

  for (genvar i = 1; i < DEPTH; i++) begin : g_up
    assign lead[i]     = below[i] && !below[i-1];
    assign valid_up[i] = valid_q[i-1];
    assign key_up[i]   = key_q[i-1];
    assign tag_up[i]   = tag_q[i-1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni || clear_i) begin
      valid_q <= '0;
    end else if (accept) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (below[i]) begin
          valid_q[i] <= lead[i] || valid_up[i];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      for (int i = 0; i < DEPTH; i++) begin
        if (lead[i]) begin
          key_q[i] <= key_i;
          tag_q[i] <= tag_i;
        end else if (below[i]) begin
          key_q[i] <= key_up[i];
          tag_q[i] <= tag_up[i];
        end
      end
    end
  end

  assign valid_o = valid_q;
  assign key_o   = key_q;
  assign tag_o   = tag_q;

endmodule
