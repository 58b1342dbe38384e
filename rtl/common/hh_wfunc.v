// Sigmoid, log-sigmoid and exponential tail of x.

// Low bits lost to rounding and tail bits beyond the range of x stay unused.
/* verilator lint_off UNUSEDSIGNAL */
module hh_wfunc (
    input         clk,
    input  [33:0] x,           // format X, driven from a register
    output [23:0] sig_w,       // W
    output [31:0] lns_y,       // Y, format L
    output [22:0] tail_frac,   // e1 = {1, tail_frac} * 2^(tail_n - 23), about e^x
    output [ 5:0] tail_n,
    output [15:0] tail_r,      // RNE(e1 * 2^24)
    output [22:0] tail2_frac,  // e2 = {1, tail2_frac} * 2^(tail2_n - 23), about e^(2x) / 2
    output [ 6:0] tail2_n,
    output [ 5:0] tail_q       // RNE(e2 * 2^24)
);

  localparam [13:0] SEG_OFFSET = 14'd96;
  localparam [20:0] LOG2E = 21'd1512775;

  // STAGE A: SEGMENT LOOKUP
  wire [13:0] seg_full = x[33:20] + SEG_OFFSET;
  wire [23:0] sig_base;
  wire [15:0] sig_slope;
  wire [31:0] lns_base;
  wire [15:0] lns_slope;

  hh_sig_rom u_sig_rom (
      .seg      (seg_full[8:0]),
      .sig_base (sig_base),
      .sig_slope(sig_slope),
      .lns_base (lns_base),
      .lns_slope(lns_slope)
  );

  wire signed [21:0] x_scaled = x[29:8];
  wire signed [43:0] t_prod = x_scaled * $signed({1'b0, LOG2E});

  reg [23:0] sig_base_s1;
  reg [15:0] sig_slope_s1;
  reg [31:0] lns_base_s1;
  reg [15:0] lns_slope_s1;
  reg [15:0] dx_s1;
  reg [21:0] t_s1;

  always @(posedge clk) begin
    sig_base_s1  <= sig_base;
    sig_slope_s1 <= sig_slope;
    lns_base_s1  <= lns_base;
    lns_slope_s1 <= lns_slope;
    dx_s1        <= x[19:4];
    t_s1         <= t_prod[41:20];
  end

  // STAGE B: SLOPE PRODUCTS
  // The second power of two uses t2 = 2t - 2^16, whose fraction is t[14:0] << 1
  // and whose integer part is (t >> 15) - 1.
  wire [23:0] exp2_base;
  wire [15:0] exp2_slope;
  wire [23:0] exp2_base2;
  wire [15:0] exp2_slope2;
  wire [ 9:0] dx2 = {t_s1[8:0], 1'b0};

  hh_exp2_rom u_exp2_rom (
      .seg  (t_s1[15:10]),
      .base (exp2_base),
      .slope(exp2_slope)
  );

  hh_exp2_rom u_exp2_rom2 (
      .seg  (t_s1[14:9]),
      .base (exp2_base2),
      .slope(exp2_slope2)
  );

  reg [23:0] sig_base_s2;
  reg [31:0] lns_base_s2;
  reg [31:0] sig_prod_s2;
  reg [31:0] lns_prod_s2;
  reg [23:0] exp2_base_s2;
  reg [25:0] exp2_prod_s2;
  reg [ 5:0] n_s2;
  reg [23:0] exp2_base2_s2;
  reg [25:0] exp2_prod2_s2;
  reg [ 6:0] n2_s2;

  always @(posedge clk) begin
    sig_base_s2   <= sig_base_s1;
    lns_base_s2   <= lns_base_s1;
    sig_prod_s2   <= sig_slope_s1 * dx_s1;
    lns_prod_s2   <= lns_slope_s1 * dx_s1;
    exp2_base_s2  <= exp2_base;
    exp2_prod_s2  <= exp2_slope * t_s1[9:0];
    n_s2          <= t_s1[21:16];
    exp2_base2_s2 <= exp2_base2;
    exp2_prod2_s2 <= exp2_slope2 * dx2;
    n2_s2         <= t_s1[21:15] - 7'd1;
  end

  // STAGE C: SUMS AND TAIL
  wire [32:0] sig_step = {1'b0, sig_prod_s2} + 33'h0000_2000;
  wire [32:0] lns_step = {1'b0, lns_prod_s2} + 33'h0000_0800;
  wire [26:0] exp2_step = {1'b0, exp2_prod_s2} + 27'h80;

  assign sig_w = sig_base_s2 + {5'd0, sig_step[32:14]};
  assign lns_y = lns_base_s2 + {11'd0, lns_step[32:12]};
  wire [23:0] tail_m = exp2_base_s2 + {6'd0, exp2_step[25:8]};

  // Shift by -(n + 1)
  wire [ 5:0] shift = ~n_s2;
  wire [47:0] m_wide = {tail_m, 24'd0} >> shift;
  wire        round_up = m_wide[23] && ((|m_wide[22:0]) || m_wide[24]);

  assign tail_frac = tail_m[22:0];
  assign tail_n = n_s2;
  assign tail_r = m_wide[39:24] + {15'd0, round_up};

  // Q needs only six bits because the shift is at least 18.
  wire [26:0] exp2_step2 = {1'b0, exp2_prod2_s2} + 27'h80;
  wire [23:0] tail_m2 = exp2_base2_s2 + {6'd0, exp2_step2[25:8]};
  wire [ 6:0] shift2 = ~n2_s2;
  wire [47:0] m2_wide = {tail_m2, 24'd0} >> shift2;
  wire        round2_up = m2_wide[23] && ((|m2_wide[22:0]) || m2_wide[24]);

  assign tail2_frac = tail_m2[22:0];
  assign tail2_n = n2_s2;
  assign tail_q = m2_wide[29:24] + {5'd0, round2_up};

endmodule
/* verilator lint_on UNUSEDSIGNAL */
