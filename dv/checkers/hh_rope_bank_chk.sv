// Bound checker of hh_top: hh_rope's bank and path follow hh_score's query bank and pass record.
module hh_rope_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic rope_start,
    input logic rope_next,
    input logic score_next,
    input logic score_start,
    input logic rope_long,
    input logic rec_rope,
    input logic rec_tree,
    input logic rec_alibi
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A START reaches hh_rope only after the previous pass was released, so every
  // earlier START has passed hh_score and the two bank counters must agree.
  a_rope_bank_follows_query_bank :
  assert property (rope_start |-> rope_next == score_next)
  else $error("hh_rope takes bank %0d where hh_score takes %0d", rope_next, score_next);

  // A START leaves hh_rope in the cycle it enters hh_score, which pops its record
  // then. The pass takes the long path for RoPE and for a tree with ALiBi.
  a_rope_path_follows_record :
  assert property (score_start |-> rope_long == (rec_rope || (rec_tree && rec_alibi)))
  else
    $error(
        "pass with RoPE %0d, tree %0d, ALiBi %0d took the %s path",
        rec_rope,
        rec_tree,
        rec_alibi,
        rope_long ? "long" : "short"
    );

endmodule

bind hh_top hh_rope_bank_chk u_rope_bank_chk (
    .clk        (clk),
    .rst_n      (u_rope.rst_n),
    .rope_start (u_rope.u_path.path_start),
    .rope_next  (u_rope.u_path.path_next),
    .score_next (u_score.score_bank_next_q),
    .score_start(u_score.score_rec_pop),
    .rope_long  (u_rope.path_long),
    .rec_rope   (seq_score_rec[R_RMODE_LSB+:RMODE_W] != RMODE_NONE),
    .rec_tree   (seq_score_rec[R_TREE_BIT]),
    .rec_alibi  (seq_score_rec[R_ALIBI_BIT])
);
