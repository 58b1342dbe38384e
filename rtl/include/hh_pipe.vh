// Fixed datapath latencies from the entry gate to hh_out.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// LATENCIES IN CYCLES
localparam DEQ_K_LAT = 3;  // kvf_k_* to deq_k_*
localparam DEQ_V_LAT = 3;  // kvf_v_* to deq_v_*
localparam SCORE_LAT = 13;  // deq_k_* of a key's last chunk to score_*
localparam WGT_LAT = 12;  // score_* to wgt_* of the same key
localparam SCORE_TREE_LAT = 2;  // key to tree_keep of hh_score_tree
localparam ROPE_LAT = 12;  // deq_k_* to rope_k_* of the items of a RoPE pass
localparam LOGIT_LAT = 12;  // score_* to logit_* of the items of a logit pass
localparam TANH_LAT = 5;  // u to T(u) in hh_logit_tanh

// Delay V so that its first chunk meets the key's weight item at hh_out.
localparam V_DELAY = DEQ_K_LAT + SCORE_LAT + WGT_LAT - DEQ_V_LAT;

// An operation may read a word written OUT_OP_LAT or more cycles earlier.
localparam OUT_OP_LAT = 4;
/* verilator lint_on UNUSEDPARAM */
