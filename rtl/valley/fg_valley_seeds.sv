// Seed table of the track dwells and the copy that a running track dwell uses.
module fg_valley_seeds
  import fg_pkg::*;
#(
  parameter int unsigned M_MAX = 6
) (
  input logic clk_i,
  input logic rst_ni,
  // table write at a completion
  input logic write_i,
  input logic [DIM_W-1:0] write_count_i,
  input logic [SEQ_W-1:0] write_seq_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] write_az_i,
  input logic [M_MAX-1:0][ANGLE_W-1:0] write_el_i,
  // copy at the start of a track dwell
  input logic copy_i,
  input logic [ANGLE_W-1:0] fill_az_i,  // centre of every window of an empty table
  input logic [ANGLE_W-1:0] fill_el_i,
  output logic [M_MAX-1:0] seed_valid_o,  // entry below the seed count
  output logic [SEQ_W-1:0] seed_seq_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] seed_az_o,
  output logic [M_MAX-1:0][ANGLE_W-1:0] seed_el_o
);

  // TABLE
  logic [M_MAX-1:0]              table_valid_q;  // thermometer of the seed count
  logic [SEQ_W-1:0]              table_seq_q;
  logic [M_MAX-1:0][ANGLE_W-1:0] table_az_q;
  logic [M_MAX-1:0][ANGLE_W-1:0] table_el_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      table_valid_q <= '0;
      table_seq_q   <= '0;
    end else if (write_i) begin
      for (int i = 0; i < M_MAX; i++) begin
        table_valid_q[i] <= (32'(i) < 32'(write_count_i));
      end
      table_seq_q <= write_seq_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      table_az_q <= write_az_i;
      table_el_q <= write_el_i;
    end
  end

  // COPY
  // Windows beyond the seed count repeat window 0, and an empty table puts
  // every window on the fill point, so the copy alone places the windows.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_valid_o <= '0;
      seed_seq_o   <= '0;
    end else if (copy_i) begin
      seed_valid_o <= table_valid_q;
      seed_seq_o   <= table_seq_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (copy_i) begin
      for (int i = 0; i < M_MAX; i++) begin
        if (table_valid_q[i]) begin
          seed_az_o[i] <= table_az_q[i];
          seed_el_o[i] <= table_el_q[i];
        end else if (table_valid_q[0]) begin
          seed_az_o[i] <= table_az_q[0];
          seed_el_o[i] <= table_el_q[0];
        end else begin
          seed_az_o[i] <= fill_az_i;
          seed_el_o[i] <= fill_el_i;
        end
      end
    end
  end

endmodule
