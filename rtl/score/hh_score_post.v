// One row's chunk combine and score-scale multiply.
module hh_score_post (
    clk,
    comb_first,
    comb_pair,
    chunk_sum,
    scale,
    score
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  input clk;
  input comb_first;  // chunk 0 of a two-chunk key
  input comb_pair;  // last chunk of a two-chunk key
  input [FP32_W-1:0] chunk_sum;
  input [FP32_W-1:0] scale;  // in step with the key sum
  output [FP32_W-1:0] score;

  // CHUNK HOLD
  reg [FP32_W-1:0] post_hold_q;
  always @(posedge clk) begin
    if (comb_first) begin
      post_hold_q <= chunk_sum;
    end
  end

  // CHUNK ADD
  // The adder orders its operands in a stage of its own because the array's wires
  // are long.
  wire [FP32_W-1:0] post_pair_sum;
  reg [FP32_W-1:0] post_single_s1;
  reg [FP32_W-1:0] post_single_s2;
  reg [FP32_W-1:0] post_single_s3;
  reg post_pair_s1;
  reg post_pair_s2;
  reg post_pair_s3;

  hh_fp32_add #(
      .STAGES(3)
  ) u_chunk_add (
      .clk(clk),
      .a  (post_hold_q),
      .b  (chunk_sum),
      .s  (post_pair_sum)
  );

  always @(posedge clk) begin
    post_single_s1 <= chunk_sum;
    post_single_s2 <= post_single_s1;
    post_single_s3 <= post_single_s2;
    post_pair_s1   <= comb_pair;
    post_pair_s2   <= post_pair_s1;
    post_pair_s3   <= post_pair_s2;
  end

  // SCALE MULTIPLY
  // The significand product takes two stages so that the first has room for the
  // scale's fanout to every row.
  wire [FP32_W-1:0] post_key = post_pair_s3 ? post_pair_sum : post_single_s3;
  wire [FP32_W-1:0] post_product;

  hh_fp32_mul #(
      .PRODUCT_STAGES(2)
  ) u_scale_mul (
      .clk(clk),
      .a  (post_key),
      .b  (scale),
      .p  (post_product)
  );

  assign score = post_product;

endmodule
