// One lane of an output row.
module hh_out_lane (
    clk,
    clear_s1,
    v_elem_s3,
    v_scaled_s3,
    a_word_s4,
    c_word_s4,
    c_from_v_s4,
    prod_on_s4,
    c_on_s4,
    b_s4,
    we_s7,
    dst_word_s7,
    state
);

  `include "hh_arith.vh"

  localparam WORDS = 4;

  input clk;
  input clear_s1;
  input [DEC_W-1:0] v_elem_s3;
  input [31:0] v_scaled_s3;  // w x v_scale of the row
  input [1:0] a_word_s4;
  input [1:0] c_word_s4;
  input c_from_v_s4;
  input prod_on_s4;
  input c_on_s4;
  input [31:0] b_s4;
  input we_s7;
  input [1:0] dst_word_s7;
  output [WORDS*32-1:0] state;

  // NARROW V PRODUCT
  // v_mag x significand of (w x v_scale) is exact in 32 bits, so c carries no rounding.
  wire v_sign = v_elem_s3[DEC_SIGN_BIT];
  wire [DEC_MAG_W-1:0] v_mag = v_elem_s3[DEC_MAG_LSB+:DEC_MAG_W];
  wire signed [DEC_EXP_W-1:0] v_exp = v_elem_s3[DEC_EXP_LSB+:DEC_EXP_W];
  wire scaled_zero = (v_scaled_s3[30:23] == 8'd0);
  wire [23:0] scaled_sig = {1'b1, v_scaled_s3[22:0]};

  reg v_nan_s4;
  reg v_sign_s4;
  reg [31:0] v_sig_s4;
  reg [10:0] v_cexp_s4;

  always @(posedge clk) begin
    v_nan_s4  <= (v_scaled_s3[30:23] == 8'hFF);
    v_sign_s4 <= v_sign ^ v_scaled_s3[31];
    v_sig_s4  <= scaled_zero ? 32'd0 : v_mag * scaled_sig;
    v_cexp_s4 <= {{2{v_exp[DEC_EXP_W-1]}}, v_exp} + {3'd0, v_scaled_s3[30:23]} + 11'd8;
  end

  // STATE WORDS
  reg [31:0] word_q[0:WORDS-1];
  wire [31:0] result_s7;

  integer i;
  always @(posedge clk) begin
    if (clear_s1) begin
      for (i = 0; i < WORDS; i = i + 1) begin
        word_q[i] <= 32'd0;
      end
    end else if (we_s7) begin
      word_q[dst_word_s7] <= result_s7;
    end
  end

  // OPERANDS
  wire [31:0] a_word = word_q[a_word_s4];
  wire [31:0] c_word = word_q[c_word_s4];
  wire c_sign = c_from_v_s4 ? v_sign_s4 : c_word[31];
  wire c_nan = c_from_v_s4 ? v_nan_s4 : (c_word[30:23] == 8'hFF);
  wire [31:0] c_sig = c_from_v_s4 ? v_sig_s4 :
                      (c_word[30:23] == 8'd0) ? 32'd0 : {1'b1, c_word[22:0], 8'd0};
  wire [10:0] c_exp = c_from_v_s4 ? v_cexp_s4 : {3'd0, c_word[30:23]};

  hh_out_fma u_fma (
      .clk       (clk),
      .a_s1      (a_word),
      .b_s1      (b_s4),
      .prod_on_s1(prod_on_s4),
      .c_on_s1   (c_on_s4),
      .c_sign_s1 (c_sign),
      .c_nan_s1  (c_nan),
      .c_sig_s1  (c_sig),
      .c_exp_s1  (c_exp),
      .result_s4 (result_s7)
  );

  assign state = {word_q[3], word_q[2], word_q[1], word_q[0]};

endmodule
