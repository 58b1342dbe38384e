// FP32 adder in two stages, rounded as R32 of the arithmetic specification.
module hh_fp32_add (
    input         clk,
    input  [31:0] a,
    input  [31:0] b,
    output [31:0] s
);

  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [30:0] MAX_MAG = 31'h7F7F_FFFF;
  localparam [9:0] EXP_LIMIT = 10'd255;
  localparam SUM_W = 28;  // carry, 24 significant bits, guard, round, sticky

  // STAGE 1: ORDER, ALIGN, ADD
  wire [7:0] a_exp = a[30:23];
  wire [7:0] b_exp = b[30:23];
  wire a_zero = (a_exp == 8'd0);
  wire b_zero = (b_exp == 8'd0);
  wire a_special = (a_exp == 8'hFF);
  wire b_special = (b_exp == 8'hFF);

  // A flushed operand is a true zero, so it always loses the ordering.
  wire [30:0] a_mag = a_zero ? 31'd0 : a[30:0];
  wire [30:0] b_mag = b_zero ? 31'd0 : b[30:0];
  wire [23:0] a_mant = {!a_zero, a_mag[22:0]};
  wire [23:0] b_mant = {!b_zero, b_mag[22:0]};
  wire swap = (b_mag > a_mag);
  wire [23:0] big_mant = swap ? b_mant : a_mant;
  wire [23:0] small_mant = swap ? a_mant : b_mant;
  wire big_sign = swap ? b[31] : a[31];
  wire subtract = (a[31] ^ b[31]);

  // The shift is the exponent distance, formed beside the ordering instead of
  // behind it. Equal exponents shift by 0 whichever operand is larger.
  wire [8:0] exp_diff = {1'b0, a_exp} - {1'b0, b_exp};
  wire [7:0] big_exp = exp_diff[8] ? b_exp : a_exp;
  wire [7:0] exp_dist = exp_diff[8] ? (b_exp - a_exp) : exp_diff[7:0];
  wire [4:0] shift = (exp_dist > 8'd26) ? 5'd26 : exp_dist[4:0];

  // Bits j <= shift - 3 of the small significand fall below the round bit.
  // Their sticky OR is taken beside the shifter, from a decoded mask.
  wire [23:0] drop_mask;
  genvar j;
  generate
    for (j = 0; j < 24; j = j + 1) begin : g_drop
      assign drop_mask[j] = (shift >= j + 3);
    end
  endgenerate
  wire sticky_in = |(small_mant & drop_mask);

  // Bits [23:0] of the shifted word go to the sticky bit above.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [49:0] small_wide = {small_mant, 26'd0} >> shift;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SUM_W-1:0] small_align = {1'b0, small_wide[49:24], sticky_in};
  wire [SUM_W-1:0] big_align = {1'b0, big_mant, 3'd0};
  wire [SUM_W-1:0] sum = subtract ? (big_align - small_align) : (big_align + small_align);

  reg [SUM_W-1:0] sum_s1;
  reg [9:0] exp_s1;
  reg sign_s1;
  reg nan_s1;

  always @(posedge clk) begin
    sum_s1  <= sum;
    exp_s1  <= {2'b00, big_exp};
    sign_s1 <= big_sign;
    nan_s1  <= a_special || b_special;
  end

  // STAGE 2: NORMALIZE, ROUND, PACK
  function [4:0] lead_zeros;
    input [SUM_W-2:0] value;
    integer i;
    begin
      lead_zeros = 5'd27;
      for (i = 0; i < SUM_W - 1; i = i + 1) begin
        if (value[i]) begin
          lead_zeros = 5'd26 - i[4:0];
        end
      end
    end
  endfunction

  wire carry = sum_s1[SUM_W-1];
  wire [4:0] zeros = lead_zeros(sum_s1[SUM_W-2:0]);
  wire [SUM_W-2:0] left = sum_s1[SUM_W-2:0] << zeros;
  // Bit 26 of norm is the leading one and is implied by the exponent.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-2:0] norm = carry ? {sum_s1[SUM_W-1:2], sum_s1[1] | sum_s1[0]} : left;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] exp_pre = carry ? (exp_s1 + 10'd1) : (exp_s1 - {5'd0, zeros});

  wire [22:0] frac_pre = norm[25:3];
  wire round_up = norm[2] && ((|norm[1:0]) || frac_pre[0]);
  wire [23:0] frac_rnd = {1'b0, frac_pre} + {23'd0, round_up};
  wire [9:0] exp_norm = exp_pre + {9'd0, frac_rnd[23]};
  wire [22:0] frac = frac_rnd[22:0];
  wire result_zero = (sum_s1 == {SUM_W{1'b0}});
  wire underflow = exp_norm[9] || (exp_norm == 10'd0);
  wire overflow = !exp_norm[9] && (exp_norm >= EXP_LIMIT);

  reg [31:0] result_s2;

  always @(posedge clk) begin
    if (nan_s1) begin
      result_s2 <= CANON_NAN;
    end else if (result_zero || underflow) begin
      result_s2 <= 32'd0;
    end else if (overflow) begin
      result_s2 <= {sign_s1, MAX_MAG};
    end else begin
      result_s2 <= {sign_s1, exp_norm[7:0], frac};
    end
  end

  assign s = result_s2;

endmodule
