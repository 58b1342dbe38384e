// Engine tanh T(u) of an FP32 score, from a table of quadratic segments.
module hh_logit_tanh (
    input         clk,
    input  [31:0] u,
    output [31:0] t
);

  localparam FRAC_W = 23;
  localparam SEG_W = 9;
  localparam X_W = 19;
  localparam SQ_W = 2 * X_W;
  localparam Q_W = SQ_W - X_W - 1;  // q = (x x) >> 20
  localparam BASE_W = 27;
  localparam SLOPE_W = 22;
  localparam CURVE_W = 16;
  localparam LINE_W = SLOPE_W + X_W;
  localparam BEND_W = CURVE_W + Q_W + 1;
  localparam SUM_W = 45;  // A0 2^18 + A1 x + 4 A2 q
  localparam SUM_SHIFT = 18;
  localparam Y_W = BASE_W;
  localparam MANT_W = 24;

  localparam [7:0] SMALL_EXP = 8'd114;  // 2^-13
  localparam [7:0] ONE_EXP = 8'd127;
  localparam [7:0] BIG_EXP = 8'd130;  // 8
  localparam [7:0] SPECIAL_EXP = 8'd255;
  localparam [7:0] HIGH_EXP_BASE = 8'd126;
  localparam [SEG_W-1:0] HIGH_SEG_FIRST = 9'd208;
  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [30:0] ONE_MAG = 31'h3F80_0000;

  // STAGE 1: CLASSIFY, TABLE AND SQUARE
  wire [7:0] exp_in = u[30:23];
  wire [FRAC_W-1:0] frac_in = u[FRAC_W-1:0];
  wire below_one = (exp_in < ONE_EXP);

  // Binades 0 to 12 below one and 0 to 2 above, from the low exponent bits
  wire [3:0] low_binade = exp_in[3:0] - SMALL_EXP[3:0];
  wire [1:0] high_binade = exp_in[1:0] - ONE_EXP[1:0];

  wire [SEG_W-1:0] seg = below_one ?
      {1'b0, low_binade, frac_in[22:19]} :
      HIGH_SEG_FIRST + {2'b00, high_binade, frac_in[22:18]};
  wire [X_W-1:0] x = below_one ? frac_in[18:0] : {1'b0, frac_in[17:0]};

  wire [BASE_W-1:0] base;
  wire [SLOPE_W-1:0] slope;
  wire [CURVE_W-1:0] curve;

  hh_logit_tanh_rom u_rom (
      .seg  (seg),
      .base (base),
      .slope(slope),
      .curve(curve)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  wire [SQ_W-1:0] square = x * x;
  /* verilator lint_on UNUSEDSIGNAL */

  // Results outside the table leave as the whole word. A segment value keeps
  // its sign and exponent base in the same word until the last stage.
  reg bypass;
  reg [31:0] word;

  always @(*) begin
    bypass = 1'b1;
    word   = 32'd0;
    if (exp_in == SPECIAL_EXP) begin
      word = CANON_NAN;
    end else if (exp_in >= BIG_EXP) begin
      word = {u[31], ONE_MAG};
    end else if (exp_in >= SMALL_EXP) begin
      bypass = 1'b0;
      word   = {u[31], below_one ? exp_in - 8'd1 : HIGH_EXP_BASE, {FRAC_W{1'b0}}};
    end else if (exp_in != 8'd0) begin
      word = u;
    end
  end

  reg [BASE_W-1:0] base_s1;
  reg [SLOPE_W-1:0] slope_s1;
  reg [CURVE_W-1:0] curve_s1;
  reg [X_W-1:0] x_s1;
  reg [Q_W-1:0] q_s1;
  reg bypass_s1;
  reg [31:0] word_s1;

  always @(posedge clk) begin
    base_s1   <= base;
    slope_s1  <= slope;
    curve_s1  <= curve;
    x_s1      <= x;
    q_s1      <= square[SQ_W-1:X_W+1];
    bypass_s1 <= bypass;
    word_s1   <= word;
  end

  // STAGE 2: PRODUCTS
  wire signed [BEND_W-1:0] bend = $signed(curve_s1) * $signed({1'b0, q_s1});

  reg [LINE_W-1:0] line_s2;
  reg signed [BEND_W-1:0] bend_s2;
  reg [BASE_W-1:0] base_s2;
  reg bypass_s2;
  reg [31:0] word_s2;

  always @(posedge clk) begin
    line_s2   <= slope_s1 * x_s1;
    bend_s2   <= bend;
    base_s2   <= base_s1;
    bypass_s2 <= bypass_s1;
    word_s2   <= word_s1;
  end

  // STAGE 3: SUM
  // A1 x + 4 A2 q lies from 0 to 2^40 - 1 for every entry, so the whole sum
  // is below 2^45 and never negative, and is taken modulo 2^45.
  wire [SUM_W-1:0] bend_wide = {{(SUM_W - BEND_W - 2) {bend_s2[BEND_W-1]}}, bend_s2, 2'b00};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] sum = {base_s2, {SUM_SHIFT{1'b0}}} + {{(SUM_W - LINE_W) {1'b0}}, line_s2} + bend_wide;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [Y_W-1:0] y_s3;
  reg bypass_s3;
  reg [31:0] word_s3;

  always @(posedge clk) begin
    y_s3      <= sum[SUM_W-1:SUM_SHIFT];
    bypass_s3 <= bypass_s2;
    word_s3   <= word_s2;
  end

  // STAGE 4: ROUND
  // Y lies from 2^25 to 2^27 - 1, so its leading one is bit 26 or bit 25.
  wire top = y_s3[Y_W-1];
  wire [MANT_W-1:0] mant_pre = top ? y_s3[26:3] : y_s3[25:2];
  wire guard = top ? y_s3[2] : y_s3[1];
  wire sticky = top ? (|y_s3[1:0]) : y_s3[0];
  wire round_up = guard && (sticky || mant_pre[0]);
  wire [MANT_W:0] mant = {1'b0, mant_pre} + {{MANT_W{1'b0}}, round_up};

  reg [FRAC_W-1:0] frac_s4;
  reg [1:0] exp_step_s4;
  reg bypass_s4;
  reg [31:0] word_s4;

  always @(posedge clk) begin
    frac_s4     <= mant[FRAC_W-1:0];
    exp_step_s4 <= {1'b0, top} + {1'b0, mant[MANT_W]};
    bypass_s4   <= bypass_s3;
    word_s4     <= word_s3;
  end

  // STAGE 5: PACK
  wire [ 7:0] exp_out = word_s4[30:23] + {6'd0, exp_step_s4};

  reg  [31:0] t_s5;

  always @(posedge clk) begin
    t_s5 <= bypass_s4 ? word_s4 : {word_s4[31], exp_out, frac_s4};
  end

  assign t = t_s5;

endmodule
