// FP32 multiplier in two stages, rounded as R32 of the arithmetic specification.
module hh_fp32_mul (
    input         clk,
    input  [31:0] a,
    input  [31:0] b,
    output [31:0] p
);

  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [30:0] MAX_MAG = 31'h7F7F_FFFF;
  localparam [9:0] EXP_BIAS = 10'd127;
  localparam [9:0] EXP_LIMIT = 10'd255;

  // STAGE 1: UNPACK AND MULTIPLY
  wire        a_zero = (a[30:23] == 8'd0);
  wire        b_zero = (b[30:23] == 8'd0);
  wire        a_special = (a[30:23] == 8'hFF);
  wire        b_special = (b[30:23] == 8'hFF);
  wire [23:0] a_mant = {1'b1, a[22:0]};
  wire [23:0] b_mant = {1'b1, b[22:0]};

  reg  [47:0] prod_s1;
  reg  [ 9:0] exp_s1;
  reg         sign_s1;
  reg         nan_s1;
  reg         zero_s1;

  always @(posedge clk) begin
    prod_s1 <= a_mant * b_mant;
    exp_s1  <= {2'b00, a[30:23]} + {2'b00, b[30:23]} - EXP_BIAS;
    sign_s1 <= a[31] ^ b[31];
    nan_s1  <= a_special || b_special;
    zero_s1 <= a_zero || b_zero;
  end

  // STAGE 2: NORMALIZE, ROUND, PACK
  wire        carry = prod_s1[47];
  wire [22:0] frac_pre = carry ? prod_s1[46:24] : prod_s1[45:23];
  wire        guard = carry ? prod_s1[23] : prod_s1[22];
  wire        sticky = carry ? (|prod_s1[22:0]) : (|prod_s1[21:0]);
  wire        round_up = guard && (sticky || frac_pre[0]);
  wire [23:0] frac_rnd = {1'b0, frac_pre} + {23'd0, round_up};
  wire [ 9:0] exp_norm = exp_s1 + {9'd0, carry} + {9'd0, frac_rnd[23]};
  wire [22:0] frac = frac_rnd[22:0];
  wire        underflow = exp_norm[9] || (exp_norm == 10'd0);
  wire        overflow = !exp_norm[9] && (exp_norm >= EXP_LIMIT);

  reg  [31:0] result_s2;

  always @(posedge clk) begin
    if (nan_s1) begin
      result_s2 <= CANON_NAN;
    end else if (zero_s1 || underflow) begin
      result_s2 <= 32'd0;
    end else if (overflow) begin
      result_s2 <= {sign_s1, MAX_MAG};
    end else begin
      result_s2 <= {sign_s1, exp_norm[7:0], frac};
    end
  end

  assign p = result_s2;

endmodule
