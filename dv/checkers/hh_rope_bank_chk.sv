// Bound checker of hh_top: hh_rope's bank follows the query bank of hh_score.
module hh_rope_bank_chk (
    input logic clk,
    input logic rst_n,
    input logic rope_start,
    input logic rope_next,
    input logic score_next
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A START reaches hh_rope only after the previous pass was released, so every
  // earlier START has passed hh_score and the two bank counters must agree.
  a_rope_bank_follows_query_bank :
  assert property (rope_start |-> rope_next == score_next)
  else $error("hh_rope takes bank %0d where hh_score takes %0d", rope_next, score_next);

endmodule

bind hh_top hh_rope_bank_chk u_rope_bank_chk (
    .clk       (clk),
    .rst_n     (u_rope.rst_n),
    .rope_start(u_rope.u_path.path_start),
    .rope_next (u_rope.u_path.path_next),
    .score_next(u_score.score_bank_next_q)
);
