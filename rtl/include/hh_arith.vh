// Number formats shared by the datapath units.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// DECODED ELEMENT
// The value is (-1)^sign * mag * 2^exp, with mag holding the significand as an integer.
// The exponent is max(e, 1) - 10 for FP8 E4M3 and max(e, 1) - 134 for BF16. An FP4
// element leaves hh_deq with its block scale folded in, at exponents from -128 to 129.
localparam DEC_MAG_W = 8;
localparam DEC_EXP_W = 9;
localparam DEC_W = 1 + DEC_EXP_W + DEC_MAG_W;
localparam DEC_MAG_LSB = 0;
localparam DEC_EXP_LSB = DEC_MAG_W;
localparam DEC_SIGN_BIT = DEC_MAG_W + DEC_EXP_W;

// CACHE ELEMENT CODES
// A magnitude width counts the hidden bit.
localparam INT8_W = 8;
localparam FP8_W = 8;  // E4M3
localparam FP8_EXP_W = 4;
localparam FP8_MAN_W = 3;
localparam FP8_MAG_W = 1 + FP8_MAN_W;
localparam BF16_EXP_W = 8;
localparam BF16_MAN_W = 7;
localparam BF16_MAG_W = 1 + BF16_MAN_W;
localparam FP4_W = 4;  // E2M1
localparam FP4_EXP_W = 2;
localparam FP4_MAN_W = 1;
localparam FP4_MAG_W = 1 + FP4_MAN_W;

// BLOCK SCALE CODES
localparam SCALE_W = 8;  // E8M0 for MX, E4M3 for NV

// KEY ELEMENT
// The key format that hh_score reads, with the same value rule. A decoded element
// maps to it exactly, its magnitude zero-extended and its exponent sign-extended.
localparam KEY_MAG_W = 16;
localparam KEY_EXP_W = 10;
localparam KEY_W = 1 + KEY_EXP_W + KEY_MAG_W;
localparam KEY_MAG_LSB = 0;
localparam KEY_EXP_LSB = KEY_MAG_W;
localparam KEY_SIGN_BIT = KEY_MAG_W + KEY_EXP_W;

// Decoded element widened, value unchanged
// The hiding warning is off here, because Verilator reports the function as
// hiding itself once a module that includes this file is inlined into a
// generate block of another.
/* verilator lint_off VARHIDDEN */
function [KEY_W-1:0] key_from_dec;
  input [DEC_W-1:0] dec;
  begin
    key_from_dec = {
      dec[DEC_SIGN_BIT],
      {(KEY_EXP_W - DEC_EXP_W) {dec[DEC_EXP_LSB+DEC_EXP_W-1]}},
      dec[DEC_EXP_LSB+:DEC_EXP_W],
      {(KEY_MAG_W - DEC_MAG_W) {1'b0}},
      dec[DEC_MAG_LSB+:DEC_MAG_W]
    };
  end
endfunction
/* verilator lint_on VARHIDDEN */

// KEY ROTATION
localparam RPHASE_W = 48;  // phase, in units of 2^-48 of a turn
localparam RDELTA_W = 7;  // tree depth less node index, two's complement
localparam RBEAT_WORDS = 4;  // 64-bit record words per M-port beat
localparam RNODE_W = 6;  // tree node within a record
localparam RWORD_W = 22;  // rotator word, two's complement

// FP32 CONSTANTS
localparam [31:0] FP32_MAX_POS = 32'h7F7F_FFFF;
localparam [31:0] FP32_MAX_NEG = 32'hFF7F_FFFF;
localparam [31:0] FP32_ONE = 32'h3F80_0000;
localparam [15:0] BF16_CANON_NAN = 16'h7FC0;

// SHARED FP32 PIPELINES
localparam FP32_MUL_LAT = 2;  // hh_fp32_mul
localparam FP32_MUL_SPLIT_LAT = 3;  // hh_fp32_mul with PRODUCT_STAGES = 2
localparam FP32_ADD_LAT = 2;  // hh_fp32_add
localparam FP32_ADD_SPLIT_LAT = 3;  // hh_fp32_add with STAGES = 3

// WEIGHT FIXED POINT
localparam FIX_FRAC = 24;  // fraction bits of x and ln w
localparam X_W = 34;  // x, two's complement
localparam L_W = 32;  // ln w, two's complement Q8.24
/* verilator lint_on UNUSEDPARAM */
