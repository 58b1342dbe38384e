// FP32 score difference to format X, saturating at 128.
module hh_fp32_to_x (
    input  [31:0] f,
    output [33:0] x
);

  localparam [7:0] EXP_HALF = 8'd126;  // 2^-1, the first exponent with a fraction beyond 2^-24
  localparam [7:0] EXP_LIMIT = 8'd134;  // 2^7 and above saturate
  localparam [7:0] MAX_RSHIFT = 8'd26;

  wire [ 7:0] exponent = f[30:23];
  wire [23:0] mant = {1'b1, f[22:0]};
  wire        zero = (exponent == 8'd0);
  wire        saturate = (exponent >= EXP_LIMIT);
  wire        left = (exponent >= EXP_HALF);

  // LEFT SHIFT, EXACT
  wire [ 2:0] lshift = exponent[2:0] - EXP_HALF[2:0];
  wire [30:0] mag_left = {7'd0, mant} << lshift;

  // ROUNDED RIGHT SHIFT
  wire [ 7:0] rdist = EXP_HALF - exponent;
  wire [ 4:0] rshift = (rdist > MAX_RSHIFT) ? 5'd26 : rdist[4:0];
  wire [49:0] wide = {mant, 26'd0} >> rshift;
  wire        round_up = !left && wide[25] && ((|wide[24:0]) || wide[26]);
  wire [30:0] mag = left ? mag_left : {7'd0, wide[49:26]};

  // ROUND AND NEGATE
  wire [33:0] operand = f[31] ? ~{3'd0, mag} : {3'd0, mag};
  wire        carry_in = f[31] ? !round_up : round_up;
  wire [33:0] value = operand + {33'd0, carry_in};

  assign x = zero ? 34'd0 : saturate ? (f[31] ? 34'h3_8000_0000 : 34'h0_8000_0000) : value;

endmodule
