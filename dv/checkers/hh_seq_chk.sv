// Bound assertions of hh_seq: atomic pass pushes, FIFO discipline, job framing and pass records.
module hh_seq_chk #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_job_valid,
    seq_job_ready,
    cmd_job,
    seq_walk_valid,
    bt_walk_ready,
    seq_walk,
    seq_kvf_rec_valid,
    kvf_rec_pop,
    seq_deq_rec_valid,
    deq_rec_pop,
    seq_score_rec_valid,
    score_rec_pop,
    seq_wgt_rec_valid,
    wgt_rec_pop,
    seq_out_rec_valid,
    out_rec_pop,
    seq_mrg_rec_valid,
    mrg_rec_pop,
    seq_pass_push,
    seq_walk_push,
    seq_rec_room,
    seq_walk_room,
    seq_rec,
    seq_walk_in,
    seq_started_q,
    seq_tag
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_stream.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_TAGS-1:0] cmd_abort;
  input logic cmd_job_valid;
  input logic seq_job_ready;
  input logic [JOB_W-1:0] cmd_job;
  input logic seq_walk_valid;
  input logic bt_walk_ready;
  input logic [WALK_W-1:0] seq_walk;
  input logic seq_kvf_rec_valid;
  input logic kvf_rec_pop;
  input logic seq_deq_rec_valid;
  input logic deq_rec_pop;
  input logic seq_score_rec_valid;
  input logic score_rec_pop;
  input logic seq_wgt_rec_valid;
  input logic wgt_rec_pop;
  input logic seq_out_rec_valid;
  input logic out_rec_pop;
  input logic seq_mrg_rec_valid;
  input logic mrg_rec_pop;
  input logic seq_pass_push;
  input logic seq_walk_push;
  input logic seq_rec_room;
  input logic seq_walk_room;
  input logic [REC_W-1:0] seq_rec;
  input logic [WALK_W-1:0] seq_walk_in;
  input logic seq_started_q;
  input logic [TAG_W-1:0] seq_tag;

  wire [KIND_W-1:0] walk_in_kind = seq_walk_in[W_KIND_LSB+:KIND_W];
  wire job_take = cmd_job_valid && seq_job_ready;
  wire job_end_push = seq_walk_push && (walk_in_kind == KIND_JOB_END);

  // HANDSHAKES
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_walk_valid && !bt_walk_ready |=> seq_walk_valid && $stable(
      seq_walk
  ));

  a_kvf_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) kvf_rec_pop |-> seq_kvf_rec_valid);
  a_deq_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rec_pop |-> seq_deq_rec_valid);
  a_score_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) score_rec_pop |-> seq_score_rec_valid);
  a_wgt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wgt_rec_pop |-> seq_wgt_rec_valid);
  a_out_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_rec_pop |-> seq_out_rec_valid);
  a_mrg_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_rec_pop |-> seq_mrg_rec_valid);

  // ATOMIC PUSH
  a_pass_all_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec_room && seq_walk_room);

  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_walk_push |-> seq_walk_room);

  a_pass_has_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_walk_push && (walk_in_kind == KIND_DATA));

  a_walk_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_walk_push && (walk_in_kind == KIND_DATA) |-> seq_pass_push);

  // JOB FRAMING
  // One JOB_END per job, after its last pass and before the next job is taken.
  logic job_open_q;
  logic job_reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q   <= 1'b0;
      job_reject_q <= 1'b0;
    end else if (job_take) begin
      job_open_q   <= 1'b1;
      job_reject_q <= cmd_job[J_REJECT_BIT];
    end else if (job_end_push) begin
      job_open_q <= 1'b0;
    end
  end

  a_take_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !job_open_q);

  a_job_end_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_end_push |-> job_open_q);

  a_reject_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pass_push |-> !job_reject_q);

  a_last_then_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && seq_rec[R_LAST_BIT] |=> !seq_pass_push until_with job_end_push);

  a_abort_before_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && cmd_abort[seq_tag] |-> seq_started_q && seq_rec[R_LAST_BIT]);

  a_job_end_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_end_push |-> seq_walk_in[W_TAG_LSB+:TAG_W] == seq_tag);

  // RECORD AND WALK AGREE
  a_empty_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_EMPTY_BIT] == seq_walk_in[W_EMPTY_BIT]);

  a_range_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && !seq_rec[R_EMPTY_BIT] |->
      (seq_rec[R_KFIRST_LSB+:POS_W] == seq_walk_in[W_KFIRST_LSB+:POS_W]) &&
      (seq_rec[R_KLAST_LSB+:POS_W] == seq_walk_in[W_KLAST_LSB+:POS_W]) &&
      (seq_walk_in[W_KFIRST_LSB+:POS_W] <= seq_walk_in[W_KLAST_LSB+:POS_W]) &&
      (seq_walk_in[W_PFIRST_LSB+:PIDX_W] <= seq_walk_in[W_PLAST_LSB+:PIDX_W]));

  // Every row with keys lies inside the pass range.
  logic rows_inside;

  always_comb begin
    rows_inside = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (seq_rec[R_LO_LSB+r*POS_W+:POS_W] <= seq_rec[R_HI_LSB+r*POS_W+:POS_W]) begin
        if (seq_rec[R_EMPTY_BIT] || !seq_rec[R_ROWS_LSB+r] ||
            (seq_rec[R_LO_LSB+r*POS_W+:POS_W] < seq_rec[R_KFIRST_LSB+:POS_W]) ||
            (seq_rec[R_HI_LSB+r*POS_W+:POS_W] > seq_rec[R_KLAST_LSB+:POS_W])) begin
          rows_inside = 1'b0;
        end
      end
    end
  end

  a_rows_inside :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pass_push |-> rows_inside);

  // PASS RECORDS
  // Each pass is checked against the job as hh_cmd handed it over, with the
  // layouts of the interface specification recomputed here.
  localparam int KEY_BITS = 64;
  typedef logic [KEY_BITS-1:0] key_t;

  logic [JOB_W-1:0] job_q;
  logic [  KVH_W:0] exp_kvidx_q;
  logic [ PART_W:0] exp_part_q;

  always_ff @(posedge clk) begin
    if (job_take) job_q <= cmd_job;
  end

  wire [JOB_TYPE_W-1:0] job_type = job_q[J_TYPE_LSB+:JOB_TYPE_W];
  wire job_is_part = (job_type == JOB_PARTITION);
  wire job_is_merge = (job_type == JOB_MERGE);
  wire [TSIZE_W-1:0] job_tsize = job_q[J_TSIZE_LSB+:TSIZE_W];
  wire job_is_tree = (job_tsize != '0);
  wire [J_KVHEADS_W-1:0] job_kvheads = job_q[J_KVHEADS_LSB+:J_KVHEADS_W];
  wire [PART_W-1:0] job_part_first = job_q[J_PART_FIRST_LSB+:PART_W];
  wire [PART_W-1:0] job_part_count = job_q[J_PART_COUNT_LSB+:PART_W];
  wire [POS_W-1:0] job_len = job_q[J_LEN_LSB+:POS_W];
  wire [POS_W-1:0] job_qpos = job_q[J_QPOS_LSB+:POS_W];
  wire [POS_W-1:0] job_window = job_q[J_WINDOW_LSB+:POS_W];
  wire [TOKENS_W-1:0] job_tokens = job_q[J_TOKENS_LSB+:TOKENS_W];
  wire [GROUP_W-1:0] job_group = job_q[J_GROUP_LSB+:GROUP_W];
  wire [RMODE_W-1:0] job_rmode = job_q[J_RMODE_LSB+:RMODE_W];
  wire job_all_nodes = job_is_tree && ((job_rmode != RMODE_NONE) || job_q[J_ALIBI_BIT]);

  key_t dim;
  key_t page_size;
  key_t rows;
  key_t row_bytes;
  key_t ps_bytes;
  key_t prefix;
  key_t tree_lo;
  key_t pass_lo;
  key_t pass_hi;
  key_t kvidx;
  key_t part;
  logic [NUM_ROWS-1:0] exp_rows;
  logic exp_last;

  always_comb begin
    dim = key_t'(64) << job_q[J_HD_LSB+:HD_W];
    page_size = key_t'(16) << job_q[J_PS_LSB+:PS_W];
    rows = key_t'(job_tokens) * key_t'(job_group);
    row_bytes = rows * 2 * dim;
    ps_bytes = 8 * (32 + 4 * dim);
    kvidx = key_t'(seq_rec[R_KVIDX_LSB+:KVH_W]);
    part = key_t'(seq_rec[R_PART_LSB+:PART_W]);
    for (int r = 0; r < NUM_ROWS; r++) exp_rows[r] = (key_t'(r) < rows);
    exp_last = (exp_kvidx_q == KVH_W'(job_kvheads - 1)) &&
        (!job_is_part || (exp_part_q == (PART_W + 1)'(job_part_first) + job_part_count - 1));

    // Tree pass bounds, clipped to the partition
    prefix = key_t'(job_len) - key_t'(job_tsize);
    tree_lo = ((job_window != '0) && (prefix + 1 > key_t'(job_window))) ?
        prefix + 1 - key_t'(job_window) : '0;
    pass_lo = tree_lo;
    pass_hi = key_t'(job_len) - 1;
    if (job_is_part) begin
      if (part * key_t'(job_q[J_PART_PAGES_LSB+:PART_W]) * page_size > pass_lo)
        pass_lo = part * key_t'(job_q[J_PART_PAGES_LSB+:PART_W]) * page_size;
      if ((part + 1) * key_t'(job_q[J_PART_PAGES_LSB+:PART_W]) * page_size - 1 < pass_hi)
        pass_hi = (part + 1) * key_t'(job_q[J_PART_PAGES_LSB+:PART_W]) * page_size - 1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_kvidx_q <= '0;
      exp_part_q  <= '0;
    end else if (job_take) begin
      exp_kvidx_q <= '0;
      exp_part_q  <= (PART_W + 1)'(cmd_job[J_PART_FIRST_LSB+:PART_W]);
    end else if (seq_pass_push) begin
      if (!job_is_part || (exp_part_q == (PART_W + 1)'(job_part_first) + job_part_count - 1)) begin
        exp_kvidx_q <= exp_kvidx_q + 1'b1;
        exp_part_q  <= (PART_W + 1)'(job_part_first);
      end else begin
        exp_part_q <= exp_part_q + 1'b1;
      end
    end
  end

  a_pass_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> (seq_rec[R_KVIDX_LSB+:KVH_W] == exp_kvidx_q[KVH_W-1:0]) &&
      (seq_rec[R_PART_LSB+:PART_W] == exp_part_q[PART_W-1:0]));

  a_pass_last :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> (seq_rec[R_LAST_BIT] == exp_last) || cmd_abort[seq_tag]);

  a_pass_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_ROWS_LSB+:NUM_ROWS] == exp_rows);

  a_pass_qaddr :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_QADDR_LSB+:ADDR_W] ==
      ADDR_W'(key_t'(job_q[J_Q_ADDR_LSB+:ADDR_W]) + kvidx * row_bytes));

  a_pass_oaddr :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_OADDR_LSB+:ADDR_W] == ADDR_W'(key_t'(job_q[J_OUT_ADDR_LSB+:ADDR_W]) +
      (job_is_part ? (part * key_t'(job_kvheads) + kvidx) * ps_bytes : kvidx * row_bytes)));

  a_pass_merge_aux :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_merge |-> seq_rec[R_AUX_LSB+:ADDR_W] ==
      ADDR_W'(key_t'(job_q[J_AUX_ADDR_LSB+:ADDR_W]) +
      (part * key_t'(job_kvheads) + kvidx) * ps_bytes));

  a_pass_pstride :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_PSTRIDE_LSB+:R_PSTRIDE_W] ==
      R_PSTRIDE_W'(key_t'(job_kvheads) * ps_bytes));

  // TREE PASSES
  logic tree_rows_equal;
  logic tree_rows_bounds;

  always_comb begin
    tree_rows_equal  = 1'b1;
    tree_rows_bounds = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (seq_rec[R_ROWS_LSB+r]) begin
        if ((seq_rec[R_LO_LSB+r*POS_W+:POS_W] != seq_rec[R_LO_LSB+:POS_W]) ||
            (seq_rec[R_HI_LSB+r*POS_W+:POS_W] != seq_rec[R_HI_LSB+:POS_W])) begin
          tree_rows_equal = 1'b0;
        end
        if ((pass_lo <= pass_hi) ?
            ((key_t'(seq_rec[R_LO_LSB+r*POS_W+:POS_W]) != pass_lo) ||
             (key_t'(seq_rec[R_HI_LSB+r*POS_W+:POS_W]) != pass_hi)) :
            (seq_rec[R_LO_LSB+r*POS_W+:POS_W] <= seq_rec[R_HI_LSB+r*POS_W+:POS_W])) begin
          tree_rows_bounds = 1'b0;
        end
      end
    end
  end

  a_tree_job_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_tree |->
      ((job_type == JOB_PREFILL) || job_is_part) && (job_tsize <= TSIZE_W'(TREE_MAX)) &&
      (job_q[J_MADDR_LSB+:MASK_REC_LOG2] == '0) && (key_t'(job_qpos) >= prefix) &&
      (key_t'(job_qpos) + key_t'(job_tokens) <= key_t'(job_len)) &&
      ((job_window == '0) || (job_window > POS_W'(TREE_MAX))));

  a_tree_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_tree |->
      seq_rec[R_TREE_BIT] && (seq_rec[R_TSIZE_LSB+:TSIZE_W] == job_tsize) &&
      (key_t'(seq_rec[R_PREFIX_LSB+:POS_W]) == prefix) &&
      (seq_rec[R_WINDOW_LSB+:POS_W] == job_window));

  // BITMAP BURST
  // A RoPE tree pass reads the words of all N nodes from the record's first, any
  // other tree pass the words of its T nodes from the first node's.
  key_t node;
  key_t mask_first;
  key_t mask_last;
  always_comb begin
    node = key_t'(job_qpos) - prefix;
    mask_first = job_all_nodes ? '0 : node;
    mask_last = job_all_nodes ? key_t'(job_tsize) - 1 : node + key_t'(job_tokens) - 1;
  end

  a_tree_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_tree |->
      (seq_rec[R_MADDR_LSB+:ADDR_W] == ADDR_W'(key_t'(job_q[J_MADDR_LSB+:ADDR_W]) +
      8 * mask_first)) &&
      (key_t'(seq_rec[R_MLEN_LSB+:R_MLEN_W]) == mask_last / 4 - mask_first / 4) &&
      (key_t'(seq_rec[R_MWORD_LSB+:R_MWORD_W]) == node - (mask_first / 4) * 4));

  // ROTATION FIELDS
  a_rope_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> (seq_rec[R_RMODE_LSB+:RMODE_W] == job_rmode) &&
      (seq_rec[R_RDIM_LSB+:RDIM_W] == job_q[J_RDIM_LSB+:RDIM_W]) &&
      (seq_rec[R_RADDR_LSB+:ADDR_W] == job_q[J_RADDR_LSB+:ADDR_W]));

  a_rope_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && (job_rmode != RMODE_NONE) |-> !job_is_merge &&
      (job_rmode != 2'd3) && (job_q[J_RDIM_LSB+:RDIM_W] != 2'd3) &&
      (job_q[J_RADDR_LSB+:10] == '0));

  // LOGIT FIELDS
  // Every pass carries the job's logit bits, record and query position. The
  // position is LENGTH - 1 for decode and plain partition passes and 0 for merges.
  wire job_logit = job_q[J_SOFTCAP_BIT] || job_q[J_ALIBI_BIT];
  wire [POS_W-1:0] job_last_pos = (job_len == '0) ? '0 : job_len - 1'b1;

  a_logit_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> (seq_rec[R_SOFTCAP_BIT] == job_q[J_SOFTCAP_BIT]) &&
      (seq_rec[R_ALIBI_BIT] == job_q[J_ALIBI_BIT]) &&
      (seq_rec[R_LADDR_LSB+:ADDR_W] == job_q[J_LADDR_LSB+:ADDR_W]) &&
      (seq_rec[R_QPOS_LSB+:POS_W] == job_qpos));

  a_logit_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_logit |-> !job_is_merge &&
      (job_q[J_LADDR_LSB+:LOGIT_REC_LOG2] == '0));

  a_plain_logit :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && !job_logit |-> seq_rec[R_LADDR_LSB+:ADDR_W] == '0);

  a_pass_qpos :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && !job_is_tree |->
      seq_rec[R_QPOS_LSB+:POS_W] == (job_is_merge ? '0 :
      (((job_type == JOB_DECODE) || job_is_part) ? job_last_pos : job_qpos)));

  // BLOCK FORMAT
  // Only an FP4 job carries a block format, and every pass of it takes the job's.
  wire [BFMT_W-1:0] job_bfmt = job_q[J_BFMT_LSB+:BFMT_W];
  wire job_fp4 = !job_is_merge && (job_q[J_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4);

  a_bfmt_field :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> (seq_rec[R_BFMT_LSB+:BFMT_W] == job_bfmt) &&
      (job_fp4 ? ((job_bfmt == BFMT_MX) || (job_bfmt == BFMT_NV)) : (job_bfmt == BFMT_MX)));

  a_tree_rows_equal :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && seq_rec[R_TREE_BIT] |-> tree_rows_equal);

  a_tree_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_tree |-> tree_rows_bounds &&
      (seq_rec[R_EMPTY_BIT] == (pass_lo > pass_hi)) &&
      (seq_rec[R_EMPTY_BIT] || ((key_t'(seq_rec[R_KFIRST_LSB+:POS_W]) == pass_lo) &&
      (key_t'(seq_rec[R_KLAST_LSB+:POS_W]) == pass_hi))));

  // Other tree fields of a plain pass are left as they fall, because every
  // consumer reads them only with the tree bit.
  a_plain_not_tree :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && !job_is_tree |-> !seq_rec[R_TREE_BIT] &&
      (seq_rec[R_TSIZE_LSB+:TSIZE_W] == '0));

  // ROW TOKENS
  logic tokens_ok;
  always_comb begin
    tokens_ok = (job_group != '0);
    for (int r = 0; r < NUM_ROWS; r++) begin
      key_t token;
      token = key_t'(seq_rec[R_TOKEN_LSB+r*R_TOKEN_W+:R_TOKEN_W]);
      if (exp_rows[r] && (job_group != '0) && (token != key_t'(r) / key_t'(job_group))) begin
        tokens_ok = 1'b0;
      end
    end
  end

  a_row_tokens :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pass_push |-> tokens_ok);

  // COVERAGE
  c_tree_pass_tokens :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && seq_rec[R_TREE_BIT] && (seq_rec[R_TOKENS_LSB+:TOKENS_W] > 4'd1));

  c_rope_tree_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_all_nodes && !seq_rec[R_EMPTY_BIT] && (job_tsize > 7'd8));

  c_fp4_nv_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_fp4 && (job_bfmt == BFMT_NV) && !seq_rec[R_EMPTY_BIT]);

  c_logit_tree_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_tree && job_q[J_ALIBI_BIT] && !seq_rec[R_EMPTY_BIT]);

  c_logit_part_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_part && job_logit && (seq_rec[R_PART_LSB+:PART_W] != job_part_first));

  c_merge_tokens :
  cover property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && job_is_merge && (job_tokens > 4'd1));

  c_pass_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    !seq_pass_push && !seq_rec_room ##1 seq_pass_push);

  c_abort_mid_job :
  cover property (@(posedge clk) disable iff (!rst_n) seq_pass_push && cmd_abort[seq_tag]);

endmodule

bind hh_seq hh_seq_chk #(.NUM_ROWS(NUM_ROWS)) u_chk (.*);
