// FP32 adder with R32 rounding.
module hh_fp32_add #(
    parameter STAGES = 2  // 3 registers the ordering ahead of the alignment
) (
    input         clk,
    input  [31:0] a,
    input  [31:0] b,
    output [31:0] s
);

  localparam [31:0] CANON_NAN = 32'h7FC0_0000;
  localparam [30:0] MAX_MAG = 31'h7F7F_FFFF;
  localparam [9:0] EXP_LIMIT = 10'd255;
  localparam SUM_W = 28;  // carry, 24 significant bits, guard, round, sticky

  // ORDERED OPERANDS
  localparam NAN_BIT = 0;
  localparam SIGN_BIT = 1;
  localparam EXP_LSB = 2;
  localparam SUB_BIT = 10;
  localparam SHIFT_LSB = 11;
  localparam SMALL_LSB = 16;
  localparam BIG_LSB = 40;
  localparam ORDER_W = 64;

  // STAGE 1: ORDER
  wire a_zero = (a[30:23] == 8'd0);
  wire b_zero = (b[30:23] == 8'd0);
  wire a_special = (a[30:23] == 8'hFF);
  wire b_special = (b[30:23] == 8'hFF);

  // A flushed operand counts as zero and always loses the ordering.
  wire [30:0] a_mag = a_zero ? 31'd0 : a[30:0];
  wire [30:0] b_mag = b_zero ? 31'd0 : b[30:0];
  wire swap = (b_mag > a_mag);
  wire [30:0] big_mag = swap ? b_mag : a_mag;
  wire [30:0] small_mag = swap ? a_mag : b_mag;
  wire big_sign = swap ? b[31] : a[31];
  wire subtract = (a[31] ^ b[31]);

  wire big_zero = (big_mag[30:23] == 8'd0);
  wire small_zero = (small_mag[30:23] == 8'd0);
  wire [23:0] big_mant = {!big_zero, big_mag[22:0]};
  wire [23:0] small_mant = {!small_zero, small_mag[22:0]};
  wire [7:0] shift = big_mag[30:23] - small_mag[30:23];
  wire [4:0] shift_lim = (shift > 8'd26) ? 5'd26 : shift[4:0];

  wire [ORDER_W-1:0] order = {
    big_mant, small_mant, shift_lim, subtract, big_mag[30:23], big_sign, a_special || b_special
  };
  wire [ORDER_W-1:0] order_in;

  generate
    if (STAGES == 3) begin : g_split
      reg [ORDER_W-1:0] order_s1;
      always @(posedge clk) begin
        order_s1 <= order;
      end
      assign order_in = order_s1;
    end else begin : g_whole
      assign order_in = order;
    end
  endgenerate

  // ALIGN AND ADD
  wire [23:0] big_in = order_in[BIG_LSB+:24];
  wire [23:0] small_in = order_in[SMALL_LSB+:24];
  wire [4:0] shift_in = order_in[SHIFT_LSB+:5];
  wire subtract_in = order_in[SUB_BIT];
  wire [7:0] exp_in = order_in[EXP_LSB+:8];
  wire sign_in = order_in[SIGN_BIT];
  wire nan_in = order_in[NAN_BIT];

  wire [49:0] small_wide = {small_in, 26'd0} >> shift_in;
  wire [SUM_W-1:0] small_align = {1'b0, small_wide[49:24], |small_wide[23:0]};
  wire [SUM_W-1:0] big_align = {1'b0, big_in, 3'd0};
  wire [SUM_W-1:0] sum = subtract_in ? (big_align - small_align) : (big_align + small_align);

  reg [SUM_W-1:0] sum_q;
  reg [9:0] exp_q;
  reg sign_q;
  reg nan_q;

  always @(posedge clk) begin
    sum_q  <= sum;
    exp_q  <= {2'b00, exp_in};
    sign_q <= sign_in;
    nan_q  <= nan_in;
  end

  // LAST STAGE: NORMALIZE, ROUND, PACK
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

  wire carry = sum_q[SUM_W-1];
  wire [4:0] zeros = lead_zeros(sum_q[SUM_W-2:0]);
  wire [SUM_W-2:0] left = sum_q[SUM_W-2:0] << zeros;
  // Implied one at bit 26
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-2:0] norm = carry ? {sum_q[SUM_W-1:2], sum_q[1] | sum_q[0]} : left;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [9:0] exp_pre = carry ? (exp_q + 10'd1) : (exp_q - {5'd0, zeros});

  wire [22:0] frac_pre = norm[25:3];
  wire round_up = norm[2] && ((|norm[1:0]) || frac_pre[0]);
  wire [23:0] frac_rnd = {1'b0, frac_pre} + {23'd0, round_up};
  wire [9:0] exp_norm = exp_pre + {9'd0, frac_rnd[23]};
  wire [22:0] frac = frac_rnd[22:0];
  wire result_zero = (sum_q == {SUM_W{1'b0}});
  wire underflow = exp_norm[9] || (exp_norm == 10'd0);
  wire overflow = !exp_norm[9] && (exp_norm >= EXP_LIMIT);

  reg [31:0] result_q;

  always @(posedge clk) begin
    if (nan_q) begin
      result_q <= CANON_NAN;
    end else if (result_zero || underflow) begin
      result_q <= 32'd0;
    end else if (overflow) begin
      result_q <= {sign_q, MAX_MAG};
    end else begin
      result_q <= {sign_q, exp_norm[7:0], frac};
    end
  end

  assign s = result_q;

endmodule
