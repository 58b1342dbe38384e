// Element decode and block-scale fold of one chunk.
module hh_deq_chunk #(
    parameter DOT_WIDTH = 128
) (
    clk,
    dtype,
    bfmt,
    narrow,
    data,
    bscale,
    elem,
    nonfinite
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  localparam ELEM_RAW_W = BF16_W;
  localparam GROUP_SIZE = 16;  // elements of an NV block
  localparam GROUPS = DOT_WIDTH / GROUP_SIZE;
  localparam SMAG_W = FP8_MAG_W;
  localparam FOLD_MAG_W = FP4_MAG_W + SMAG_W;
  localparam LEAD_W = $clog2(FOLD_MAG_W);
  localparam TOP_W = DEC_EXP_W + 1;
  localparam signed [DEC_EXP_W-1:0] E8M0_BIAS = 127;
  localparam signed [DEC_EXP_W-1:0] FP8_EXP_OFFSET = 10;
  localparam [FP8_EXP_W-1:0] FP8_EXP_MIN = 1;  // exponent that E4M3 subnormals take
  localparam [SMAG_W-1:0] E8M0_MAG = 1;  // E8M0 scales are powers of two
  localparam signed [TOP_W-1:0] FOLD_TOP_LIMIT = 128;  // folded magnitude 2^128 and above

  input clk;
  input [DTYPE_W-1:0] dtype;
  input [BFMT_W-1:0] bfmt;
  input narrow;  // d = 64, so elements 64 and above and their block scales are unused
  input [DOT_WIDTH*ELEM_RAW_W-1:0] data;
  input [BSCALE_W-1:0] bscale;
  output [DOT_WIDTH*DEC_W-1:0] elem;  // three cycles after the inputs
  output nonfinite;

  // STAGE 1 REGISTERS
  reg [DTYPE_W-1:0] dtype_s1;
  reg [BFMT_W-1:0] bfmt_s1;
  reg narrow_s1;
  reg [DOT_WIDTH*ELEM_RAW_W-1:0] raw_s1;
  reg [BSCALE_W-1:0] bscale_s1;

  always @(posedge clk) begin
    dtype_s1  <= dtype;
    bfmt_s1   <= bfmt;
    narrow_s1 <= narrow;
    raw_s1    <= data;
    bscale_s1 <= bscale;
  end

  wire fp4_s1 = (dtype_s1 == DTYPE_FP4);

  // ELEMENT DECODE
  wire [DOT_WIDTH*DEC_W-1:0] dec;
  wire [DOT_WIDTH-1:0] dec_nonfinite;

  genvar i;
  generate
    for (i = 0; i < DOT_WIDTH; i = i + 1) begin : g_elem
      // BF16 and FP4 elements take 16 bits each, FP8 and INT8 elements one byte.
      wire [ELEM_RAW_W-1:0] raw = ((dtype_s1 == DTYPE_BF16) || fp4_s1) ?
          raw_s1[i*ELEM_RAW_W+:ELEM_RAW_W] :
          {{(ELEM_RAW_W - FP8_W) {1'b0}}, raw_s1[i*FP8_W+:FP8_W]};

      hh_deq_elem u_elem (
          .dtype    (dtype_s1),
          .raw      (raw),
          .elem     (dec[i*DEC_W+:DEC_W]),
          .nonfinite(dec_nonfinite[i])
      );
    end
  endgenerate

  // BLOCK-SCALE DECODE
  // Scales are decoded once per group of 16 elements, an MX block taking two
  // groups, so that each element reads its group without a format select.
  wire [GROUPS-1:0] group_sign;
  wire [GROUPS*SMAG_W-1:0] group_mag;
  wire [GROUPS*DEC_EXP_W-1:0] group_exp;
  wire [GROUPS-1:0] group_nan;

  genvar g;
  generate
    for (g = 0; g < GROUPS; g = g + 1) begin : g_group
      wire [SCALE_W-1:0] code =
          (bfmt_s1 == BFMT_NV) ? bscale_s1[g*SCALE_W+:SCALE_W] : bscale_s1[(g/2)*SCALE_W+:SCALE_W];
      wire used = !narrow_s1 || (g < GROUPS / 2);

      // E8M0
      wire [DEC_EXP_W-1:0] mx_exp = {{(DEC_EXP_W - SCALE_W) {1'b0}}, code} - E8M0_BIAS;
      wire mx_nan = &code;

      // E4M3
      wire [FP8_EXP_W-1:0] nv_code_exp = code[6:3];
      wire [FP8_MAN_W-1:0] nv_code_man = code[2:0];
      wire nv_normal = |nv_code_exp;
      wire [DEC_EXP_W-1:0] nv_exp =
          {{(DEC_EXP_W - FP8_EXP_W) {1'b0}}, nv_normal ? nv_code_exp : FP8_EXP_MIN} -
          FP8_EXP_OFFSET;
      wire nv_nan = &{nv_code_exp, nv_code_man};

      wire nv = (bfmt_s1 == BFMT_NV);
      assign group_sign[g] = nv && code[7];
      assign group_mag[g*SMAG_W+:SMAG_W] = nv ? {nv_normal, nv_code_man} : E8M0_MAG;
      assign group_exp[g*DEC_EXP_W+:DEC_EXP_W] = nv ? nv_exp : mx_exp;
      assign group_nan[g] = fp4_s1 && used && (nv ? nv_nan : mx_nan);
    end
  endgenerate

  // STAGE 2 REGISTERS
  reg fp4_s2;
  reg narrow_s2;
  reg [DOT_WIDTH*DEC_W-1:0] dec_s2;
  reg dec_nonfinite_s2;
  reg [GROUPS-1:0] group_sign_s2;
  reg [GROUPS*SMAG_W-1:0] group_mag_s2;
  reg [GROUPS*DEC_EXP_W-1:0] group_exp_s2;
  reg scale_nan_s2;

  always @(posedge clk) begin
    fp4_s2           <= fp4_s1;
    narrow_s2        <= narrow_s1;
    dec_s2           <= dec;
    dec_nonfinite_s2 <= |dec_nonfinite;
    group_sign_s2    <= group_sign;
    group_mag_s2     <= group_mag;
    group_exp_s2     <= group_exp;
    scale_nan_s2     <= |group_nan;
  end

  // FOLD
  // Exponent of the leading one, zero for a zero magnitude
  function [LEAD_W-1:0] lead_bit;
    input [FOLD_MAG_W-1:0] mag;
    integer b;
    begin
      lead_bit = {LEAD_W{1'b0}};
      for (b = 1; b < FOLD_MAG_W; b = b + 1) begin
        if (mag[b]) lead_bit = b[LEAD_W-1:0];
      end
    end
  endfunction

  wire [DOT_WIDTH*DEC_W-1:0] folded;
  wire [DOT_WIDTH-1:0] fold_over;

  generate
    for (i = 0; i < DOT_WIDTH; i = i + 1) begin : g_fold
      localparam integer GROUP = i / GROUP_SIZE;
      wire used = !narrow_s2 || (GROUP < GROUPS / 2);
      wire [DEC_W-1:0] plain = dec_s2[i*DEC_W+:DEC_W];
      wire [FP4_MAG_W-1:0] elem_mag = plain[DEC_MAG_LSB+:FP4_MAG_W];
      wire [DEC_EXP_W-1:0] elem_exp = plain[DEC_EXP_LSB+:DEC_EXP_W];
      wire [SMAG_W-1:0] scale_mag = group_mag_s2[GROUP*SMAG_W+:SMAG_W];
      wire [DEC_EXP_W-1:0] scale_exp = group_exp_s2[GROUP*DEC_EXP_W+:DEC_EXP_W];

      wire [FOLD_MAG_W-1:0] mag = elem_mag * scale_mag;
      wire [DEC_EXP_W-1:0] exp = elem_exp + scale_exp;
      wire sign = plain[DEC_SIGN_BIT] ^ group_sign_s2[GROUP];

      wire [LEAD_W-1:0] lead = lead_bit(mag);
      wire signed [TOP_W-1:0] top = {elem_exp[DEC_EXP_W-1], elem_exp} +
          {scale_exp[DEC_EXP_W-1], scale_exp} + {{(TOP_W - LEAD_W) {1'b0}}, lead};

      assign folded[i*DEC_W+:DEC_W] = {sign, exp, {(DEC_MAG_W - FOLD_MAG_W) {1'b0}}, mag};
      assign fold_over[i] = used && (mag != {FOLD_MAG_W{1'b0}}) && (top >= FOLD_TOP_LIMIT);
    end
  endgenerate

  // STAGE 3 REGISTERS
  reg [DOT_WIDTH*DEC_W-1:0] elem_s3;
  reg nonfinite_s3;

  always @(posedge clk) begin
    elem_s3      <= fp4_s2 ? folded : dec_s2;
    nonfinite_s3 <= dec_nonfinite_s2 || (fp4_s2 && (scale_nan_s2 || (|fold_over)));
  end

  assign elem      = elem_s3;
  assign nonfinite = nonfinite_s3;

endmodule
