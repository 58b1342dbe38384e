// Decode of one cache element.
module hh_deq_elem (
    dtype,
    raw,
    elem,
    nonfinite
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  input [DTYPE_W-1:0] dtype;
  input [BF16_W-1:0] raw;  // 8-bit codes in [7:0], FP4 codes in [3:0]
  output reg [DEC_W-1:0] elem;
  output reg nonfinite;

  // FIELD OFFSETS
  localparam signed [DEC_EXP_W-1:0] FP8_EXP_OFFSET = 10;
  localparam signed [DEC_EXP_W-1:0] BF16_EXP_OFFSET = 134;
  localparam signed [DEC_EXP_W-1:0] FP4_EXP_OFFSET = 2;

  // Subnormals take the exponent field of the smallest normal
  localparam [FP8_EXP_W-1:0] FP8_EXP_MIN = 1;
  localparam [BF16_EXP_W-1:0] BF16_EXP_MIN = 1;
  localparam [FP4_EXP_W-1:0] FP4_EXP_MIN = 1;

  // FP8 E4M3
  wire fp8_sign = raw[7];
  wire [FP8_EXP_W-1:0] fp8_exp = raw[6:3];
  wire [FP8_MAN_W-1:0] fp8_man = raw[2:0];
  wire fp8_normal = |fp8_exp;
  wire [DEC_MAG_W-1:0] fp8_mag = {{(DEC_MAG_W - FP8_MAG_W) {1'b0}}, fp8_normal, fp8_man};
  wire [DEC_EXP_W-1:0] fp8_scale =
      {{(DEC_EXP_W - FP8_EXP_W) {1'b0}}, fp8_normal ? fp8_exp : FP8_EXP_MIN} - FP8_EXP_OFFSET;
  wire fp8_nan = &{fp8_exp, fp8_man};

  // INT8
  wire [INT8_W-1:0] int8_code = raw[INT8_W-1:0];
  wire int8_sign = int8_code[INT8_W-1];
  wire [DEC_MAG_W-1:0] int8_mag = int8_sign ? -int8_code : int8_code;

  // BF16
  wire bf16_sign = raw[15];
  wire [BF16_EXP_W-1:0] bf16_exp = raw[14:7];
  wire [BF16_MAN_W-1:0] bf16_man = raw[6:0];
  wire bf16_normal = |bf16_exp;
  wire [DEC_MAG_W-1:0] bf16_mag = {bf16_normal, bf16_man};
  wire [DEC_EXP_W-1:0] bf16_scale =
      {{(DEC_EXP_W - BF16_EXP_W) {1'b0}}, bf16_normal ? bf16_exp : BF16_EXP_MIN} - BF16_EXP_OFFSET;
  wire bf16_special = &bf16_exp;

  // FP4 E2M1, before its block scale
  wire fp4_sign = raw[3];
  wire [FP4_EXP_W-1:0] fp4_exp = raw[2:1];
  wire [FP4_MAN_W-1:0] fp4_man = raw[0];
  wire fp4_normal = |fp4_exp;
  wire [DEC_MAG_W-1:0] fp4_mag = {{(DEC_MAG_W - FP4_MAG_W) {1'b0}}, fp4_normal, fp4_man};
  wire [DEC_EXP_W-1:0] fp4_scale =
      {{(DEC_EXP_W - FP4_EXP_W) {1'b0}}, fp4_normal ? fp4_exp : FP4_EXP_MIN} - FP4_EXP_OFFSET;

  // SELECT
  always @(*) begin
    case (dtype)
      DTYPE_FP8: begin
        elem      = {fp8_sign, fp8_scale, fp8_mag};
        nonfinite = fp8_nan;
      end
      DTYPE_FP4: begin
        elem      = {fp4_sign, fp4_scale, fp4_mag};
        nonfinite = 1'b0;
      end
      DTYPE_INT8: begin
        elem      = {int8_sign, {DEC_EXP_W{1'b0}}, int8_mag};
        nonfinite = 1'b0;
      end
      default: begin
        elem      = {bf16_sign, bf16_scale, bf16_mag};
        nonfinite = bf16_special;
      end
    endcase
  end

endmodule
