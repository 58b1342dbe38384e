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
  input [15:0] raw;  // 8-bit codes in [7:0], FP4 codes in [3:0]
  output reg [DEC_W-1:0] elem;
  output reg nonfinite;

  // FIELD OFFSETS
  localparam signed [DEC_EXP_W-1:0] FP8_EXP_OFFSET = 10;
  localparam signed [DEC_EXP_W-1:0] BF16_EXP_OFFSET = 134;
  localparam signed [DEC_EXP_W-1:0] FP4_EXP_OFFSET = 2;

  // FP8 E4M3
  wire [3:0] fp8_exp = raw[6:3];
  wire fp8_normal = (fp8_exp != 4'd0);
  wire [DEC_MAG_W-1:0] fp8_mag = {4'd0, fp8_normal, raw[2:0]};
  wire [DEC_EXP_W-1:0] fp8_scale = {5'd0, fp8_normal ? fp8_exp : 4'd1} - FP8_EXP_OFFSET;
  wire fp8_nan = (raw[6:0] == 7'h7F);

  // INT8
  wire int8_sign = raw[7];
  wire [DEC_MAG_W-1:0] int8_mag = int8_sign ? (~raw[7:0] + 8'd1) : raw[7:0];

  // BF16
  wire [7:0] bf16_exp = raw[14:7];
  wire bf16_normal = (bf16_exp != 8'd0);
  wire [DEC_MAG_W-1:0] bf16_mag = {bf16_normal, raw[6:0]};
  wire [DEC_EXP_W-1:0] bf16_scale = {1'b0, bf16_normal ? bf16_exp : 8'd1} - BF16_EXP_OFFSET;
  wire bf16_special = (bf16_exp == 8'hFF);

  // FP4 E2M1, before its block scale
  wire [1:0] fp4_exp = raw[2:1];
  wire fp4_normal = (fp4_exp != 2'd0);
  wire [DEC_MAG_W-1:0] fp4_mag = {6'd0, fp4_normal, raw[0]};
  wire [DEC_EXP_W-1:0] fp4_scale = {7'd0, fp4_normal ? fp4_exp : 2'd1} - FP4_EXP_OFFSET;

  // SELECT
  always @(*) begin
    case (dtype)
      DTYPE_FP8: begin
        elem      = {raw[7], fp8_scale, fp8_mag};
        nonfinite = fp8_nan;
      end
      DTYPE_FP4: begin
        elem      = {raw[3], fp4_scale, fp4_mag};
        nonfinite = 1'b0;
      end
      DTYPE_INT8: begin
        elem      = {int8_sign, {DEC_EXP_W{1'b0}}, int8_mag};
        nonfinite = 1'b0;
      end
      default: begin
        elem      = {raw[15], bf16_scale, bf16_mag};
        nonfinite = bf16_special;
      end
    endcase
  end

endmodule
