// FP32 multiplier with R32 rounding.
module hh_fp32_mul #(
    parameter PRODUCT_STAGES = 1  // 2 splits the significand product over two stages
) (
    input         clk,
    input  [31:0] a,
    input  [31:0] b,
    output [31:0] p
);

  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [30:0] MAX_MAG = 31'h7F7F_FFFF;
  localparam [9:0] EXP_BIAS = 10'd127;
  localparam [9:0] EXP_LIMIT = 10'd255;
  localparam HALF_W = 12;
  localparam PART_W = 24 + HALF_W;
  localparam FLAGS_W = 13;  // exponent, sign, NaN, zero

  // STAGE 1: UNPACK AND MULTIPLY
  wire               a_zero = (a[30:23] == 8'd0);
  wire               b_zero = (b[30:23] == 8'd0);
  wire               a_special = (a[30:23] == 8'hFF);
  wire               b_special = (b[30:23] == 8'hFF);
  wire [       23:0] a_mant = {1'b1, a[22:0]};
  wire [       23:0] b_mant = {1'b1, b[22:0]};
  wire [        9:0] exp_sum = {2'b00, a[30:23]} + {2'b00, b[30:23]} - EXP_BIAS;
  wire [FLAGS_W-1:0] flags = {exp_sum, a[31] ^ b[31], a_special || b_special, a_zero || b_zero};

  wire [       47:0] prod_full;
  wire [FLAGS_W-1:0] flags_full;

  generate
    if (PRODUCT_STAGES == 2) begin : g_split
      // Split the product into two 24 x 12 halves to leave timing room for operand fanout.
      reg [ PART_W-1:0] low_s1;
      reg [ PART_W-1:0] high_s1;
      reg [FLAGS_W-1:0] flags_s1;
      always @(posedge clk) begin
        low_s1   <= a_mant * b_mant[HALF_W-1:0];
        high_s1  <= a_mant * b_mant[23:HALF_W];
        flags_s1 <= flags;
      end

      // STAGE 2: PARTIAL PRODUCT SUM
      reg [47:0] prod_s2;
      reg [FLAGS_W-1:0] flags_s2;
      always @(posedge clk) begin
        prod_s2  <= {{HALF_W{1'b0}}, low_s1} + {high_s1, {HALF_W{1'b0}}};
        flags_s2 <= flags_s1;
      end

      assign prod_full  = prod_s2;
      assign flags_full = flags_s2;
    end else begin : g_whole
      reg [47:0] prod_s1;
      reg [FLAGS_W-1:0] flags_s1;
      always @(posedge clk) begin
        prod_s1  <= a_mant * b_mant;
        flags_s1 <= flags;
      end

      assign prod_full  = prod_s1;
      assign flags_full = flags_s1;
    end
  endgenerate

  // LAST STAGE: NORMALIZE, ROUND, PACK
  wire [ 9:0] exp_in = flags_full[FLAGS_W-1:3];
  wire        sign_in = flags_full[2];
  wire        nan_in = flags_full[1];
  wire        zero_in = flags_full[0];
  wire        carry = prod_full[47];
  wire [22:0] frac_pre = carry ? prod_full[46:24] : prod_full[45:23];
  wire        guard = carry ? prod_full[23] : prod_full[22];
  wire        sticky = carry ? (|prod_full[22:0]) : (|prod_full[21:0]);
  wire        round_up = guard && (sticky || frac_pre[0]);
  wire [23:0] frac_rnd = {1'b0, frac_pre} + {23'd0, round_up};
  wire [ 9:0] exp_norm = exp_in + {9'd0, carry} + {9'd0, frac_rnd[23]};
  wire [22:0] frac = frac_rnd[22:0];
  wire        underflow = exp_norm[9] || (exp_norm == 10'd0);
  wire        overflow = !exp_norm[9] && (exp_norm >= EXP_LIMIT);

  reg  [31:0] result_q;

  always @(posedge clk) begin
    if (nan_in) begin
      result_q <= CANON_NAN;
    end else if (zero_in || underflow) begin
      result_q <= 32'd0;
    end else if (overflow) begin
      result_q <= {sign_in, MAX_MAG};
    end else begin
      result_q <= {sign_in, exp_norm[7:0], frac};
    end
  end

  assign p = result_q;

endmodule
