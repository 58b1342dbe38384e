// FP32 rounding of a chunk sum by R32.
module hh_score_norm (
    clk,
    sign,
    magnitude,
    exponent,
    value
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  localparam MAG_W = 47;
  localparam PE_W = KEY_EXP_W + 1;
  localparam LZ_W = 6;
  localparam BEXP_W = 12;
  localparam MANT_W = 23;
  // Biased exponent of a normalized magnitude, E - 16 + (MAG_W - 1) + 127, with E
  // arriving 134 high.
  localparam signed [BEXP_W-1:0] BIAS_OFFSET = MAG_W - 24;
  localparam signed [BEXP_W-1:0] BEXP_MAX = 254;

  input clk;
  input sign;
  input [MAG_W-1:0] magnitude;
  input [PE_W-1:0] exponent;  // E + 134
  output [FP32_W-1:0] value;

  // STAGE 1: NORMALIZATION
  wire [MAG_W-1:0] norm_step5 = magnitude;
  wire norm_lz5 = (norm_step5[MAG_W-1-:32] == 32'd0);
  wire [MAG_W-1:0] norm_step4 = norm_lz5 ? (norm_step5 << 32) : norm_step5;
  wire norm_lz4 = (norm_step4[MAG_W-1-:16] == 16'd0);
  wire [MAG_W-1:0] norm_step3 = norm_lz4 ? (norm_step4 << 16) : norm_step4;
  wire norm_lz3 = (norm_step3[MAG_W-1-:8] == 8'd0);
  wire [MAG_W-1:0] norm_step2 = norm_lz3 ? (norm_step3 << 8) : norm_step3;
  wire norm_lz2 = (norm_step2[MAG_W-1-:4] == 4'd0);
  wire [MAG_W-1:0] norm_step1 = norm_lz2 ? (norm_step2 << 4) : norm_step2;
  wire norm_lz1 = (norm_step1[MAG_W-1-:2] == 2'd0);
  wire [MAG_W-1:0] norm_step0 = norm_lz1 ? (norm_step1 << 2) : norm_step1;
  wire norm_lz0 = !norm_step0[MAG_W-1];
  wire [MAG_W-1:0] norm_shifted = norm_lz0 ? (norm_step0 << 1) : norm_step0;
  wire [LZ_W-1:0] norm_lz = {norm_lz5, norm_lz4, norm_lz3, norm_lz2, norm_lz1, norm_lz0};

  reg norm_sign_s1;
  reg norm_zero_s1;
  reg [MAG_W-1:0] norm_frac_s1;
  reg [LZ_W-1:0] norm_lz_s1;
  reg signed [BEXP_W-1:0] norm_unshifted_s1;  // biased exponent before the shift
  always @(posedge clk) begin
    norm_sign_s1 <= sign;
    norm_zero_s1 <= (magnitude == {MAG_W{1'b0}});
    norm_frac_s1 <= norm_shifted;
    norm_lz_s1 <= norm_lz;
    norm_unshifted_s1 <= {{(BEXP_W - PE_W) {exponent[PE_W-1]}}, exponent} + BIAS_OFFSET;
  end

  // STAGE 2: ROUNDING AND RANGE
  // The shift count is complete only at the end of stage 1, so it is taken off
  // the exponent here, beside the rounding.
  wire signed [BEXP_W-1:0] norm_bexp_shifted =
      norm_unshifted_s1 - {{(BEXP_W - LZ_W) {1'b0}}, norm_lz_s1};
  wire [MANT_W:0] norm_top = norm_frac_s1[MAG_W-1-:MANT_W+1];
  wire norm_guard = norm_frac_s1[MAG_W-MANT_W-2];
  wire norm_sticky = |norm_frac_s1[MAG_W-MANT_W-3:0];
  wire norm_up = norm_guard && (norm_sticky || norm_top[0]);
  wire [MANT_W+1:0] norm_rounded = {1'b0, norm_top} + {{(MANT_W + 1) {1'b0}}, norm_up};
  wire signed [BEXP_W-1:0] norm_bexp =
      norm_bexp_shifted + {{(BEXP_W - 1) {1'b0}}, norm_rounded[MANT_W+1]};
  wire [MANT_W-1:0] norm_mant = norm_rounded[MANT_W+1] ? {MANT_W{1'b0}} : norm_rounded[MANT_W-1:0];

  // Saturate above FP32_MAX and flush below 2^-126 to +0.
  reg [FP32_W-1:0] norm_value_s2;
  always @(posedge clk) begin
    if (norm_zero_s1 || (norm_bexp < 1)) begin
      norm_value_s2 <= {FP32_W{1'b0}};
    end else if (norm_bexp > BEXP_MAX) begin
      norm_value_s2 <= norm_sign_s1 ? FP32_MAX_NEG : FP32_MAX_POS;
    end else begin
      norm_value_s2 <= {norm_sign_s1, norm_bexp[7:0], norm_mant};
    end
  end

  assign value = norm_value_s2;

endmodule
