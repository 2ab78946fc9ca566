// CORDIC constants of the ranking unit, written by fg_rank_trig_tables.py.
package fg_rank_trig_pkg;

  localparam int unsigned TRIG_ITERATIONS = 34;
  localparam int unsigned TRIG_XY_FRAC = 34;
  localparam int unsigned TRIG_Z_FRAC = 20;
  localparam logic [34:0] TRIG_START = 35'd10432525985;

  // atan(2^-i) in 0.01 degree with 20 fraction bits
  localparam logic [33:0] TRIG_ATAN[34] = '{
    34'd4718592000,
    34'd2785547510,
    34'd1471806803,
    34'd747112114,
    34'd375005839,
    34'd187685731,
    34'd93865767,
    34'd46935748,
    34'd23468232,
    34'd11734161,
    34'd5867086,
    34'd2933544,
    34'd1466772,
    34'd733386,
    34'd366693,
    34'd183346,
    34'd91673,
    34'd45837,
    34'd22918,
    34'd11459,
    34'd5730,
    34'd2865,
    34'd1432,
    34'd716,
    34'd358,
    34'd179,
    34'd90,
    34'd45,
    34'd22,
    34'd11,
    34'd6,
    34'd3,
    34'd1,
    34'd1
  };

endpackage
