// CORDIC constants of the polarization unit, written by fg_polar_tables.py.
package fg_polar_pkg;

  localparam int unsigned ANGLE_FRAC = 12;  // fraction bits of an angle in 0.01 degree
  localparam int unsigned ITERATIONS = 24;
  localparam int unsigned VECTOR_STAGES = 22;  // magnitude of the whitened pencil
  localparam int unsigned TILT_STAGES = 24;
  localparam int unsigned TRIG_STAGES = 22;
  localparam int unsigned TRIG_FRAC = 26;
  localparam int unsigned GAIN_INV_FRAC = 35;

  // 2^35 over the gain of the magnitude CORDIC
  localparam longint GAIN_INV = 64'd20865051970;

  // 2^26 over the gain of the sine and cosine CORDIC
  localparam longint TRIG_START = 64'd40752055;

  // atan(2^-i) in 0.01 degree with ANGLE_FRAC fraction bits
  localparam longint ATAN[ITERATIONS] = '{
      64'd18432000,
      64'd10881045,
      64'd5749245,
      64'd2918407,
      64'd1464867,
      64'd733147,
      64'd366663,
      64'd183343,
      64'd91673,
      64'd45837,
      64'd22918,
      64'd11459,
      64'd5730,
      64'd2865,
      64'd1432,
      64'd716,
      64'd358,
      64'd179,
      64'd90,
      64'd45,
      64'd22,
      64'd11,
      64'd6,
      64'd3
  };

endpackage
