// Tree-mask attend rule beside the dot product.
module hh_score_tree #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    key_valid,
    key_pos,
    pass_tree,
    pass_prefix,
    row_bitmap,
    tree_keep
);

  `include "hh_defs.vh"

  localparam OFFSET_W = 6;  // tree token, key position - PREFIX

  input clk;
  input rst_n;
  input key_valid;
  input [POS_W-1:0] key_pos;
  input pass_tree;
  input [POS_W-1:0] pass_prefix;
  input [NUM_ROWS*MASK_WORD_W-1:0] row_bitmap;
  output [NUM_ROWS-1:0] tree_keep;  // SCORE_TREE_LAT after the key, ones outside a tree pass

  // STAGE 1: PREFIX COMPARE
  // Below the prefix the offset wraps, and its bit is not used.
  reg tree_valid_s1;
  reg tree_pass_s1;
  reg tree_prefix_s1;  // key is below PREFIX
  reg [OFFSET_W-1:0] tree_offset_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s1 <= 1'b0;
    end else begin
      tree_valid_s1 <= key_valid;
    end
  end

  always @(posedge clk) begin
    if (key_valid) begin
      tree_pass_s1   <= pass_tree;
      tree_prefix_s1 <= (key_pos < pass_prefix);
      tree_offset_s1 <= key_pos[OFFSET_W-1:0] - pass_prefix[OFFSET_W-1:0];
    end
  end

  // STAGE 2: BIT SELECT
  reg [NUM_ROWS-1:0] tree_bit;
  reg [MASK_WORD_W-1:0] tree_word;
  integer r;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      tree_word   = row_bitmap[r*MASK_WORD_W+:MASK_WORD_W];
      tree_bit[r] = tree_word[tree_offset_s1];
    end
  end

  reg [NUM_ROWS-1:0] tree_keep_s2;
  always @(posedge clk) begin
    if (tree_valid_s1) begin
      tree_keep_s2 <= ~{NUM_ROWS{tree_pass_s1}} | tree_bit | {NUM_ROWS{tree_prefix_s1}};
    end
  end

  assign tree_keep = tree_keep_s2;

endmodule
