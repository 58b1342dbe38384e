// Lane multiply-add with one rounding to FP32.
module hh_out_fma (
    input             clk,
    input      [31:0] a_s1,        // state word
    input      [31:0] b_s1,        // row weight, shared by the lanes
    input             prod_on_s1,  // a * b takes part
    input             c_on_s1,     // c takes part
    input             c_sign_s1,
    input             c_nan_s1,    // c is infinite or NaN
    input      [31:0] c_sig_s1,    // c = c_sig * 2^(c_exp - 158)
    input      [10:0] c_exp_s1,    // two's complement
    output reg [31:0] result_s4
);

  localparam WIN_W = 88;  // sticky bit, two low bits, 48 product bits, gap, 32 c bits
  localparam SH_W = 7;
  localparam [SH_W-1:0] SH_MAX = 7'd120;  // c lies wholly in the sticky bit
  localparam [31:0] FP32_MAX_MAG = 32'h7F7F_FFFF;
  localparam [31:0] FP32_QNAN = 32'h7FC0_0000;

  // S1: UNPACK, EXPONENTS, PARTIAL PRODUCTS
  wire a_zero = (a_s1[30:23] == 8'd0);
  wire b_zero = (b_s1[30:23] == 8'd0);
  wire prod_zero = !prod_on_s1 || a_zero || b_zero;
  wire c_zero = !c_on_s1 || (c_sig_s1 == 32'd0);
  wire [23:0] a_sig = {1'b1, a_s1[22:0]};
  wire [23:0] b_sig = {1'b1, b_s1[22:0]};
  // A product that takes no part follows the sign of c, so its sign never selects a subtract.
  wire p_sign = prod_zero ? c_sign_s1 : (a_s1[31] ^ b_s1[31]);
  wire any_nan = (prod_on_s1 && ((a_s1[30:23] == 8'hFF) || (b_s1[30:23] == 8'hFF))) ||
                 (c_on_s1 && c_nan_s1);

  // The product LSB weighs 2^(ea + eb - 300) and the c LSB 2^(c_exp - 158), so
  // d = c_exp + 142 - ea - eb places c against the product.
  wire signed [12:0] c_diff = {{2{c_exp_s1[10]}}, c_exp_s1} + 13'sd142 - $signed(
      {5'd0, a_s1[30:23]}
  ) - $signed(
      {5'd0, b_s1[30:23]}
  );
  wire signed [12:0] c_shift_raw = 13'sd54 - c_diff;
  wire c_on_top = prod_zero || (!c_zero && (c_shift_raw <= 13'sd0));
  wire [SH_W-1:0] c_shift = c_on_top ? {SH_W{1'b0}} : (c_shift_raw >= $signed(
      {6'd0, SH_MAX}
  )) ? SH_MAX : c_shift_raw[SH_W-1:0];

  // Exponent of window bit 0. The product LSB sits at bit 2 and an unshifted c LSB at bit 56.
  wire signed [12:0] base_prod = $signed(
      {5'd0, a_s1[30:23]}
  ) + $signed(
      {5'd0, b_s1[30:23]}
  ) - 13'sd302;
  wire signed [12:0] base_c = {{2{c_exp_s1[10]}}, c_exp_s1} - 13'sd214;
  wire signed [12:0] base_s1 = c_on_top ? base_c : base_prod;

  reg [35:0] pp_lo_s2;
  reg [35:0] pp_hi_s2;
  reg prod_zero_s2;
  reg p_sign_s2;
  reg c_sign_s2;
  reg [31:0] c_sig_s2;
  reg [SH_W-1:0] c_shift_s2;
  reg signed [12:0] base_s2;
  reg nan_s2;

  always @(posedge clk) begin
    pp_lo_s2     <= a_sig * b_sig[11:0];
    pp_hi_s2     <= a_sig * b_sig[23:12];
    prod_zero_s2 <= prod_zero;
    p_sign_s2    <= p_sign;
    c_sign_s2    <= c_sign_s1;
    c_sig_s2     <= c_zero ? 32'd0 : c_sig_s1;
    c_shift_s2   <= c_shift;
    base_s2      <= base_s1;
    nan_s2       <= any_nan;
  end

  // S2: PRODUCT SUM, C ALIGNMENT
  wire [47:0] prod_sig = {12'd0, pp_lo_s2} + {pp_hi_s2, 12'd0};
  wire [WIN_W-1:0] prod_win = prod_zero_s2 ? {WIN_W{1'b0}} : {38'd0, prod_sig, 2'b00};
  wire [WIN_W+WIN_W-1:0] c_full = {c_sig_s2, {(WIN_W - 32) {1'b0}}, {WIN_W{1'b0}}} >> c_shift_s2;
  wire c_sticky = |c_full[WIN_W:0];
  wire [WIN_W-1:0] c_win = {c_full[WIN_W+WIN_W-1:WIN_W+1], c_sticky};

  reg [WIN_W-1:0] prod_win_s3;
  reg [WIN_W-1:0] c_win_s3;
  reg subtract_s3;
  reg p_sign_s3;
  reg c_sign_s3;
  reg nan_s3;
  reg signed [12:0] base_s3;

  always @(posedge clk) begin
    prod_win_s3 <= prod_win;
    c_win_s3    <= c_win;
    subtract_s3 <= p_sign_s2 ^ c_sign_s2;
    p_sign_s3   <= p_sign_s2;
    c_sign_s3   <= c_sign_s2;
    nan_s3      <= nan_s2;
    base_s3     <= base_s2;
  end

  // S3: ADD OR SUBTRACT
  // Both differences are formed so that the magnitude needs no second carry chain.
  wire [WIN_W:0] sum_add = {1'b0, prod_win_s3} + {1'b0, c_win_s3};
  wire [WIN_W:0] diff_pc = {1'b0, prod_win_s3} - {1'b0, c_win_s3};
  wire [WIN_W:0] diff_cp = {1'b0, c_win_s3} - {1'b0, prod_win_s3};
  wire c_larger = diff_pc[WIN_W];
  wire [WIN_W:0] mag = !subtract_s3 ? sum_add : (c_larger ? diff_cp : diff_pc);
  wire mag_sign = !subtract_s3 ? p_sign_s3 : (c_larger ? c_sign_s3 : p_sign_s3);

  reg [WIN_W:0] mag_s4;
  reg mag_sign_s4;
  reg nan_s4;
  reg signed [12:0] base_s4;

  always @(posedge clk) begin
    mag_s4      <= mag;
    mag_sign_s4 <= mag_sign;
    nan_s4      <= nan_s3;
    base_s4     <= base_s3;
  end

  // S4: NORMALIZE AND ROUND
  reg [6:0] lead;
  reg found;
  integer k;
  always @(*) begin
    lead  = 7'd0;
    found = 1'b0;
    for (k = 0; k <= WIN_W; k = k + 1) begin
      if (mag_s4[k]) begin
        lead  = k[6:0];
        found = 1'b1;
      end
    end
  end

  // Leading one to bit WIN_W
  wire [WIN_W:0] norm = mag_s4 << (7'd88 - lead);
  wire [23:0] sig_trunc = norm[WIN_W:WIN_W-23];
  wire guard = norm[WIN_W-24];
  wire sticky = |norm[WIN_W-25:0];
  wire round_up = guard && (sticky || sig_trunc[0]);
  wire [24:0] sig_round = {1'b0, sig_trunc} + {24'd0, round_up};

  wire signed [12:0] exp_lead = base_s4 + $signed({6'd0, lead}) + 13'sd127;
  wire signed [12:0] exp_final = sig_round[24] ? exp_lead + 13'sd1 : exp_lead;
  wire [22:0] frac_final = sig_round[24] ? sig_round[23:1] : sig_round[22:0];

  // Zero and results below 2^-126 after rounding are +0, overflow saturates.
  always @(*) begin
    if (nan_s4) begin
      result_s4 = FP32_QNAN;
    end else if (!found || (exp_final <= 13'sd0)) begin
      result_s4 = 32'd0;
    end else if (exp_final >= 13'sd255) begin
      result_s4 = {mag_sign_s4, FP32_MAX_MAG[30:0]};
    end else begin
      result_s4 = {mag_sign_s4, exp_final[7:0], frac_final};
    end
  end

endmodule
