// Set-bit count of one 64-bit bitmap as a balanced adder tree.
module hh_deq_popcount (
    bits,
    count
);

  `include "hh_defs.vh"

  localparam LEVELS = 6;  // log2 of MASK_WORD_W

  input [MASK_WORD_W-1:0] bits;
  output [TSIZE_W-1:0] count;

  // Level k holds MASK_WORD_W >> k partial sums. The upper bits of the narrow levels
  // are constant zero and fall away in synthesis.
  wire [MASK_WORD_W*TSIZE_W-1:0] level[0:LEVELS];

  genvar i;
  genvar k;
  generate
    for (i = 0; i < MASK_WORD_W; i = i + 1) begin : g_leaf
      assign level[0][i*TSIZE_W+:TSIZE_W] = {{(TSIZE_W - 1) {1'b0}}, bits[i]};
    end
    for (k = 1; k <= LEVELS; k = k + 1) begin : g_level
      for (i = 0; i < (MASK_WORD_W >> k); i = i + 1) begin : g_add
        assign level[k][i*TSIZE_W+:TSIZE_W] =
            level[k-1][(2*i)*TSIZE_W+:TSIZE_W] + level[k-1][(2*i+1)*TSIZE_W+:TSIZE_W];
      end
      for (i = (MASK_WORD_W >> k); i < MASK_WORD_W; i = i + 1) begin : g_pad
        assign level[k][i*TSIZE_W+:TSIZE_W] = {TSIZE_W{1'b0}};
      end
    end
  endgenerate

  assign count = level[LEVELS][0+:TSIZE_W];

endmodule
