// Proof harness of the bitmap count that hh_rope_tree_prove takes as given: every set bit of a word.
module hh_rope_count_prove (
    input [63:0] bits
);

  `include "hh_defs.vh"
  `include "hh_rope_count.vh"

  wire [TSIZE_W-1:0] count;

  hh_deq_popcount u_count (
      .bits (bits),
      .count(count)
  );

  always @(*) begin
    assert (count == count_of(bits));
  end

endmodule
