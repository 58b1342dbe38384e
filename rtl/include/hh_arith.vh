// Number formats shared by the datapath units.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// DECODED ELEMENT
// The value is (-1)^sign * mag * 2^exp, with mag holding the significand as an integer.
// The exponent is max(e, 1) - 10 for FP8 E4M3 and max(e, 1) - 134 for BF16.
localparam DEC_MAG_W = 8;
localparam DEC_EXP_W = 9;
localparam DEC_W = 1 + DEC_EXP_W + DEC_MAG_W;
localparam DEC_MAG_LSB = 0;
localparam DEC_EXP_LSB = DEC_MAG_W;
localparam DEC_SIGN_BIT = DEC_MAG_W + DEC_EXP_W;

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
