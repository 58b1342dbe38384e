// Sequencer that splits jobs into passes.
module hh_seq #(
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
    seq_kvf_rec,
    seq_deq_rec_valid,
    deq_rec_pop,
    seq_deq_rec,
    seq_score_rec_valid,
    score_rec_pop,
    seq_score_rec,
    seq_wgt_rec_valid,
    wgt_rec_pop,
    seq_wgt_rec,
    seq_out_rec_valid,
    out_rec_pop,
    seq_out_rec,
    seq_mrg_rec_valid,
    mrg_rec_pop,
    seq_mrg_rec
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input cmd_job_valid;
  output seq_job_ready;
  input [JOB_W-1:0] cmd_job;
  output seq_walk_valid;
  input bt_walk_ready;
  output [WALK_W-1:0] seq_walk;
  output seq_kvf_rec_valid;
  input kvf_rec_pop;
  output [REC_W-1:0] seq_kvf_rec;
  output seq_deq_rec_valid;
  input deq_rec_pop;
  output [REC_W-1:0] seq_deq_rec;
  output seq_score_rec_valid;
  input score_rec_pop;
  output [REC_W-1:0] seq_score_rec;
  output seq_wgt_rec_valid;
  input wgt_rec_pop;
  output [REC_W-1:0] seq_wgt_rec;
  output seq_out_rec_valid;
  input out_rec_pop;
  output [REC_W-1:0] seq_out_rec;
  output seq_mrg_rec_valid;
  input mrg_rec_pop;
  output [REC_W-1:0] seq_mrg_rec;

  // LOCAL SIZES
  localparam KEY_W = 40;  // key position with partition offsets, never wraps
  localparam TREE_ROWS = 8;  // bound reduction is padded to eight rows
  localparam NUM_CONSUMERS = 6;
  localparam WAIT_W = 4;
  localparam [WAIT_W-1:0] SETUP_LAT = 4'd8;  // job_q to the s8 bounds
  localparam [WAIT_W-1:0] PASS_LAT = 4'd3;  // pass counters to s11
  localparam [WAIT_W-1:0] WAIT_NONE = 4'd0;
  localparam [KEY_W-1:0] KEY_MAX = {KEY_W{1'b1}};
  localparam [POS_W-1:0] POS_ONE = 24'd1;
  localparam [POS_W-1:0] POS_ZERO = 24'd0;
  localparam MASK_WORD_LOG2 = $clog2(MASK_WORD_W / 8);  // bytes of one node's bitmap
  localparam NODE_W = MASK_REC_LOG2 - MASK_WORD_LOG2;  // node within a record

  // STATES
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_PASS = 2'd1;
  localparam [ST_W-1:0] ST_JOB_END = 2'd2;

  integer i;

  reg [ST_W-1:0] seq_state_q;
  reg seq_live_q;  // out of reset, so no job is taken while reset is asserted
  reg [WAIT_W-1:0] seq_wait_q;
  reg [JOB_W-1:0] seq_job_q;

  // JOB FIELDS
  wire [TAG_W-1:0] seq_tag = seq_job_q[J_TAG_LSB+:TAG_W];
  wire [JOB_TYPE_W-1:0] seq_type = seq_job_q[J_TYPE_LSB+:JOB_TYPE_W];
  wire [DTYPE_W-1:0] seq_dtype = seq_job_q[J_DTYPE_LSB+:DTYPE_W];
  wire [SMODE_W-1:0] seq_smode = seq_job_q[J_SMODE_LSB+:SMODE_W];
  wire [HD_W-1:0] seq_hd = seq_job_q[J_HD_LSB+:HD_W];
  wire [PS_W-1:0] seq_ps = seq_job_q[J_PS_LSB+:PS_W];
  wire [GROUP_W-1:0] seq_group = seq_job_q[J_GROUP_LSB+:GROUP_W];
  wire [TOKENS_W-1:0] seq_tokens = seq_job_q[J_TOKENS_LSB+:TOKENS_W];
  wire [J_KVHEADS_W-1:0] seq_kvheads = seq_job_q[J_KVHEADS_LSB+:J_KVHEADS_W];
  wire [KVH_W-1:0] seq_kvfirst = seq_job_q[J_KVFIRST_LSB+:KVH_W];
  wire [POS_W-1:0] seq_len = seq_job_q[J_LEN_LSB+:POS_W];
  wire [POS_W-1:0] seq_qpos = seq_job_q[J_QPOS_LSB+:POS_W];
  wire [POS_W-1:0] seq_window = seq_job_q[J_WINDOW_LSB+:POS_W];
  wire [PART_W-1:0] seq_part_pages = seq_job_q[J_PART_PAGES_LSB+:PART_W];
  wire [PART_W-1:0] seq_part_count = seq_job_q[J_PART_COUNT_LSB+:PART_W];
  wire [PART_W-1:0] seq_part_first = seq_job_q[J_PART_FIRST_LSB+:PART_W];
  wire [FP32_W-1:0] seq_smscale = seq_job_q[J_SMSCALE_LSB+:FP32_W];
  wire [ADDR_W-1:0] seq_bt_addr = seq_job_q[J_BT_ADDR_LSB+:ADDR_W];
  wire [ADDR_W-1:0] seq_q_addr = seq_job_q[J_Q_ADDR_LSB+:ADDR_W];
  wire [ADDR_W-1:0] seq_out_addr = seq_job_q[J_OUT_ADDR_LSB+:ADDR_W];
  wire [ADDR_W-1:0] seq_aux_addr = seq_job_q[J_AUX_ADDR_LSB+:ADDR_W];
  wire [TSIZE_W-1:0] seq_tsize = seq_job_q[J_TSIZE_LSB+:TSIZE_W];
  wire [ADDR_W-1:MASK_REC_LOG2] seq_mrec =
      seq_job_q[J_MADDR_LSB+MASK_REC_LOG2+:ADDR_W-MASK_REC_LOG2];
  wire [RMODE_W-1:0] seq_rmode = seq_job_q[J_RMODE_LSB+:RMODE_W];
  wire [RDIM_W-1:0] seq_rdim = seq_job_q[J_RDIM_LSB+:RDIM_W];
  wire [ADDR_W-1:0] seq_raddr = seq_job_q[J_RADDR_LSB+:ADDR_W];
  wire seq_softcap = seq_job_q[J_SOFTCAP_BIT];
  wire seq_alibi = seq_job_q[J_ALIBI_BIT];
  wire [ADDR_W-1:0] seq_laddr = seq_job_q[J_LADDR_LSB+:ADDR_W];

  wire seq_is_part = (seq_type == JOB_PARTITION);
  wire seq_is_merge = (seq_type == JOB_MERGE);
  wire seq_is_tree = (seq_tsize != {TSIZE_W{1'b0}});
  wire seq_all_nodes = seq_is_tree && ((seq_rmode != RMODE_NONE) || seq_alibi);

  // Page shift is 4 to 6 and the head-dimension shift 6 to 8.
  wire [2:0] seq_page_shift = 3'd4 + {1'b0, seq_ps};
  wire [3:0] seq_dim_shift = 4'd6 + {2'b00, seq_hd};

  // ROW FOLDING
  // Row r is token r / G and member r mod G, counted without a divider.
  reg [NUM_ROWS*TOKENS_W-1:0] seq_row_token;
  reg [NUM_ROWS-1:0] seq_row_active;
  reg [TOKENS_W-1:0] seq_fold_token;
  reg [GROUP_W-1:0] seq_fold_member;

  always @* begin
    seq_fold_token  = {TOKENS_W{1'b0}};
    seq_fold_member = {GROUP_W{1'b0}};
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_row_token[i*TOKENS_W+:TOKENS_W] = seq_fold_token;
      seq_row_active[i] = (seq_fold_token < seq_tokens);
      if (seq_fold_member + 1'b1 == seq_group) begin
        seq_fold_member = {GROUP_W{1'b0}};
        seq_fold_token  = seq_fold_token + 1'b1;
      end else begin
        seq_fold_member = seq_fold_member + 1'b1;
      end
    end
  end

  // JOB SETUP S1
  reg [NUM_ROWS*TOKENS_W-1:0] seq_token_s1;
  reg [NUM_ROWS-1:0] seq_active_s1;
  reg [POS_W-1:0] seq_wm1_s1;
  reg seq_win_on_s1;
  reg [POS_W-1:0] seq_lenm1_s1;
  reg seq_len_zero_s1;
  reg [2*PART_W-1:0] seq_pbase_s1;  // first page of the first partition
  reg [PART_W+J_KVHEADS_W-1:0] seq_xbase_s1;  // part_first * kvheads
  reg [2*TOKENS_W-1:0] seq_rows_s1;  // T * G
  reg [J_KVHEADS_W-1:0] seq_kvm1_s1;
  reg [PART_W-1:0] seq_pcm1_s1;
  reg [POS_W-1:0] seq_prefix_s1;  // first tree key, LENGTH - N

  always @(posedge clk) begin
    seq_token_s1 <= seq_row_token;
    seq_active_s1 <= seq_row_active;
    seq_wm1_s1 <= seq_window - POS_ONE;
    seq_win_on_s1 <= (seq_window != POS_ZERO);
    seq_lenm1_s1 <= seq_len - POS_ONE;
    seq_len_zero_s1 <= (seq_len == POS_ZERO);
    seq_pbase_s1 <= seq_part_first * seq_part_pages;
    seq_xbase_s1 <= seq_part_first * seq_kvheads;
    seq_rows_s1 <= seq_tokens * seq_group;
    seq_kvm1_s1 <= seq_kvheads - 1'b1;
    seq_pcm1_s1 <= seq_part_count - 1'b1;
    seq_prefix_s1 <= seq_len - {{(POS_W - TSIZE_W) {1'b0}}, seq_tsize};
  end

  // JOB SETUP S2
  reg [NUM_ROWS*POS_W-1:0] seq_pos_s2;
  reg [NUM_ROWS-1:0] seq_active_s2;
  reg [POS_W-1:0] seq_wm1_s2;
  reg seq_win_on_s2;
  reg [POS_W-1:0] seq_lenm1_s2;
  reg seq_len_zero_s2;
  reg [KEY_W-1:0] seq_klo0_s2;
  reg [KEY_W-1:0] seq_step_s2;  // keys per partition
  reg [19:0] seq_rowstride_s2;  // bytes of one row group of queries
  reg [R_PSTRIDE_W-1:0] seq_pstride_s2;
  reg [ADDR_W-1:0] seq_tree_maddr_s2;
  reg [R_MWORD_W-1:0] seq_tree_mword_s2;
  reg [R_MLEN_W-1:0] seq_tree_mlen_s2;

  // A tree job's first node is QPOS - PREFIX, below 64, and its record is 512-byte
  // aligned, so the node's bitmap address needs no adder. A RoPE tree pass and a
  // tree pass with ALiBi read the words of all N nodes, which give the positions of
  // its tree keys.
  wire [NODE_W-1:0] seq_node = seq_qpos[NODE_W-1:0] - seq_prefix_s1[NODE_W-1:0];
  /* verilator lint_off UNUSEDSIGNAL */  // lanes of the last words
  wire [NODE_W-1:0] seq_last_word = {{(NODE_W - 2) {1'b0}}, seq_node[1:0]}
      + {{(NODE_W - TOKENS_W) {1'b0}}, seq_tokens} - 1'b1;
  wire [NODE_W-1:0] seq_last_node = seq_tsize[NODE_W-1:0] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Every row of a tree job takes its lower bound from PREFIX.
  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_pos_s2[i*POS_W+:POS_W] <= seq_is_tree ? seq_prefix_s1
          : seq_qpos + {{(POS_W - TOKENS_W) {1'b0}}, seq_token_s1[i*TOKENS_W+:TOKENS_W]};
    end
    if (seq_all_nodes) begin
      seq_tree_maddr_s2 <= {seq_mrec, {NODE_W{1'b0}}, {MASK_WORD_LOG2{1'b0}}};
      seq_tree_mword_s2 <= seq_node;
      seq_tree_mlen_s2  <= seq_last_node[NODE_W-1:2];
    end else begin
      seq_tree_maddr_s2 <= {seq_mrec, seq_node, {MASK_WORD_LOG2{1'b0}}};
      seq_tree_mword_s2 <= {{(R_MWORD_W - 2) {1'b0}}, seq_node[1:0]};
      seq_tree_mlen_s2  <= seq_last_word[NODE_W-1:2];
    end
    seq_active_s2 <= seq_active_s1;
    seq_wm1_s2 <= seq_wm1_s1;
    seq_win_on_s2 <= seq_win_on_s1;
    seq_lenm1_s2 <= seq_lenm1_s1;
    seq_len_zero_s2 <= seq_len_zero_s1;
    seq_klo0_s2 <= seq_is_part ? ({{(KEY_W - 2 * PART_W) {1'b0}}, seq_pbase_s1} << seq_page_shift)
                               : {KEY_W{1'b0}};
    seq_step_s2 <= {{(KEY_W - PART_W) {1'b0}}, seq_part_pages} << seq_page_shift;
    seq_rowstride_s2 <= {{(20 - 2 * TOKENS_W) {1'b0}}, seq_rows_s1} << (seq_dim_shift + 1'b1);
    seq_pstride_s2 <= ({{(R_PSTRIDE_W - J_KVHEADS_W) {1'b0}}, seq_kvheads} << 8)
                    + ({{(R_PSTRIDE_W - J_KVHEADS_W) {1'b0}}, seq_kvheads} << (seq_dim_shift + 3'd5));
  end

  // JOB SETUP S3
  // lo = p - (W - 1), negative when the window reaches past key 0.
  reg [NUM_ROWS*(POS_W+1)-1:0] seq_lo_raw_s3;
  reg [NUM_ROWS*POS_W-1:0] seq_hi_s3;
  reg [NUM_ROWS-1:0] seq_active_s3;
  reg seq_len_zero_s3;
  reg [KEY_W-1:0] seq_klo0_s3;
  reg [KEY_W-1:0] seq_khi0_s3;

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_lo_raw_s3[i*(POS_W+1)+:POS_W+1] <= seq_win_on_s2
          ? ({1'b0, seq_pos_s2[i*POS_W+:POS_W]} - {1'b0, seq_wm1_s2})
          : {(POS_W + 1) {1'b0}};
      seq_hi_s3[i*POS_W+:POS_W] <=
          (!seq_is_tree && (seq_pos_s2[i*POS_W+:POS_W] < seq_lenm1_s2))
          ? seq_pos_s2[i*POS_W+:POS_W] : seq_lenm1_s2;
    end
    seq_active_s3 <= seq_active_s2;
    seq_len_zero_s3 <= seq_len_zero_s2;
    seq_klo0_s3 <= seq_klo0_s2;
    seq_khi0_s3 <= seq_is_part ? (seq_klo0_s2 + seq_step_s2 - 1'b1) : KEY_MAX;
  end

  // JOB SETUP S4
  reg [NUM_ROWS*POS_W-1:0] seq_lo_s4;
  reg [NUM_ROWS*POS_W-1:0] seq_hi_s4;
  reg [NUM_ROWS-1:0] seq_attend_s4;

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_lo_s4[i*POS_W+:POS_W] <= seq_lo_raw_s3[i*(POS_W+1)+POS_W]
          ? POS_ZERO : seq_lo_raw_s3[i*(POS_W+1)+:POS_W];
      seq_attend_s4[i] <= seq_active_s3[i] && !seq_len_zero_s3 && !seq_is_merge;
    end
    seq_hi_s4 <= seq_hi_s3;
  end

  // JOB SETUP S5
  reg [NUM_ROWS*POS_W-1:0] seq_lo_s5;
  reg [NUM_ROWS*POS_W-1:0] seq_hi_s5;
  reg [NUM_ROWS-1:0] seq_ok_s5;  // row active with at least one key

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_ok_s5[i] <= seq_attend_s4[i] && (seq_lo_s4[i*POS_W+:POS_W] <= seq_hi_s4[i*POS_W+:POS_W]);
    end
    seq_lo_s5 <= seq_lo_s4;
    seq_hi_s5 <= seq_hi_s4;
  end

  // JOB BOUNDS S6 TO S8
  reg [TREE_ROWS-1:0] seq_tree_ok;
  reg [TREE_ROWS*POS_W-1:0] seq_tree_lo;
  reg [TREE_ROWS*POS_W-1:0] seq_tree_hi;
  reg [3:0] seq_ok_s6;
  reg [4*POS_W-1:0] seq_lo_s6;
  reg [4*POS_W-1:0] seq_hi_s6;
  reg [1:0] seq_ok_s7;
  reg [2*POS_W-1:0] seq_lo_s7;
  reg [2*POS_W-1:0] seq_hi_s7;
  reg seq_job_ok_s8;
  reg [POS_W-1:0] seq_job_lo_s8;
  reg [POS_W-1:0] seq_job_hi_s8;

  always @* begin
    seq_tree_ok = {TREE_ROWS{1'b0}};
    seq_tree_lo = {(TREE_ROWS * POS_W) {1'b0}};
    seq_tree_hi = {(TREE_ROWS * POS_W) {1'b0}};
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_tree_ok[i] = seq_ok_s5[i];
      seq_tree_lo[i*POS_W+:POS_W] = seq_lo_s5[i*POS_W+:POS_W];
      seq_tree_hi[i*POS_W+:POS_W] = seq_hi_s5[i*POS_W+:POS_W];
    end
  end

  function [2*POS_W:0] bound_join;
    input ok_a;
    input [POS_W-1:0] lo_a;
    input [POS_W-1:0] hi_a;
    input ok_b;
    input [POS_W-1:0] lo_b;
    input [POS_W-1:0] hi_b;
    reg [POS_W-1:0] lo;
    reg [POS_W-1:0] hi;
    begin
      if (ok_a && ok_b) begin
        lo = (lo_a < lo_b) ? lo_a : lo_b;
        hi = (hi_a > hi_b) ? hi_a : hi_b;
      end else if (ok_a) begin
        lo = lo_a;
        hi = hi_a;
      end else begin
        lo = lo_b;
        hi = hi_b;
      end
      bound_join = {ok_a | ok_b, hi, lo};
    end
  endfunction

  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      {seq_ok_s6[i], seq_hi_s6[i*POS_W+:POS_W], seq_lo_s6[i*POS_W+:POS_W]} <= bound_join(
          seq_tree_ok[2*i],
          seq_tree_lo[2*i*POS_W+:POS_W],
          seq_tree_hi[2*i*POS_W+:POS_W],
          seq_tree_ok[2*i+1],
          seq_tree_lo[(2*i+1)*POS_W+:POS_W],
          seq_tree_hi[(2*i+1)*POS_W+:POS_W]
      );
    end
    for (i = 0; i < 2; i = i + 1) begin
      {seq_ok_s7[i], seq_hi_s7[i*POS_W+:POS_W], seq_lo_s7[i*POS_W+:POS_W]} <= bound_join(
          seq_ok_s6[2*i],
          seq_lo_s6[2*i*POS_W+:POS_W],
          seq_hi_s6[2*i*POS_W+:POS_W],
          seq_ok_s6[2*i+1],
          seq_lo_s6[(2*i+1)*POS_W+:POS_W],
          seq_hi_s6[(2*i+1)*POS_W+:POS_W]
      );
    end
    {seq_job_ok_s8, seq_job_hi_s8, seq_job_lo_s8} <= bound_join(
        seq_ok_s7[0],
        seq_lo_s7[0+:POS_W],
        seq_hi_s7[0+:POS_W],
        seq_ok_s7[1],
        seq_lo_s7[POS_W+:POS_W],
        seq_hi_s7[POS_W+:POS_W]
    );
  end

  // PASS COUNTERS
  reg [J_KVHEADS_W-1:0] seq_kvidx_q;
  reg [PART_W-1:0] seq_prel_q;  // partition within the job
  reg [PART_W-1:0] seq_part_q;  // absolute partition
  reg [KEY_W-1:0] seq_part_off_q;  // first key of the partition past the first one
  reg [23:0] seq_idx_off_q;  // partial-state record index past part_first * kvheads
  reg [19:0] seq_qoff_q;  // row-group offset of queries and outputs
  reg seq_started_q;  // a pass of the job is out
  wire [KVH_W-1:0] seq_kvh = seq_kvfirst + seq_kvidx_q[KVH_W-1:0];

  // PASS S9
  reg [KEY_W-1:0] seq_part_klo_s9;
  reg [KEY_W-1:0] seq_part_khi_s9;
  reg [23:0] seq_idx_s9;
  reg [ADDR_W-1:0] seq_qaddr_s9;
  reg [ADDR_W-1:0] seq_orow_s9;
  reg [ADDR_W-1:0] seq_auxh_s9;
  reg seq_last_s9;

  always @(posedge clk) begin
    seq_part_klo_s9 <= seq_klo0_s3 + seq_part_off_q;
    seq_part_khi_s9 <= seq_khi0_s3 + seq_part_off_q;
    seq_idx_s9 <= {1'b0, seq_xbase_s1} + seq_idx_off_q;
    seq_qaddr_s9 <= seq_q_addr + {{(ADDR_W - 20) {1'b0}}, seq_qoff_q};
    seq_orow_s9 <= seq_out_addr + {{(ADDR_W - 20) {1'b0}}, seq_qoff_q};
    seq_auxh_s9 <= seq_aux_addr + {{(ADDR_W - KVH_W - 3) {1'b0}}, seq_kvh, 3'b000};
    seq_last_s9 <= (seq_kvidx_q == seq_kvm1_s1) && (!seq_is_part || (seq_prel_q == seq_pcm1_s1));
  end

  // PASS S10
  reg [NUM_ROWS-1:0] seq_rok_s10;
  reg [NUM_ROWS*POS_W-1:0] seq_rlo_s10;
  reg [NUM_ROWS*POS_W-1:0] seq_rhi_s10;
  reg seq_pass_ok_s10;
  reg [POS_W-1:0] seq_pass_lo_s10;
  reg [POS_W-1:0] seq_pass_hi_s10;
  reg [ADDR_W-1:0] seq_psoff_s10;
  reg [ADDR_W-1:0] seq_qaddr_s10;
  reg [ADDR_W-1:0] seq_orow_s10;
  reg [ADDR_W-1:0] seq_auxh_s10;
  reg seq_last_s10;
  wire [NUM_ROWS*KEY_W-1:0] seq_row_lo_wide;
  wire [NUM_ROWS*KEY_W-1:0] seq_row_hi_wide;
  wire [KEY_W-1:0] seq_job_lo_wide = {{(KEY_W - POS_W) {1'b0}}, seq_job_lo_s8};
  wire [KEY_W-1:0] seq_job_hi_wide = {{(KEY_W - POS_W) {1'b0}}, seq_job_hi_s8};

  genvar g;
  generate
    for (g = 0; g < NUM_ROWS; g = g + 1) begin : g_row_wide
      assign seq_row_lo_wide[g*KEY_W+:KEY_W] = {
        {(KEY_W - POS_W) {1'b0}}, seq_lo_s5[g*POS_W+:POS_W]
      };
      assign seq_row_hi_wide[g*KEY_W+:KEY_W] = {
        {(KEY_W - POS_W) {1'b0}}, seq_hi_s5[g*POS_W+:POS_W]
      };
    end
  endgenerate

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_rok_s10[i] <= seq_ok_s5[i] && (seq_part_klo_s9 <= seq_row_hi_wide[i*KEY_W+:KEY_W])
          && (seq_part_khi_s9 >= seq_row_lo_wide[i*KEY_W+:KEY_W]);
      seq_rlo_s10[i*POS_W+:POS_W] <= (seq_part_klo_s9 > seq_row_lo_wide[i*KEY_W+:KEY_W])
          ? seq_part_klo_s9[POS_W-1:0] : seq_lo_s5[i*POS_W+:POS_W];
      seq_rhi_s10[i*POS_W+:POS_W] <= (seq_part_khi_s9 < seq_row_hi_wide[i*KEY_W+:KEY_W])
          ? seq_part_khi_s9[POS_W-1:0] : seq_hi_s5[i*POS_W+:POS_W];
    end
    seq_pass_ok_s10 <= seq_job_ok_s8 && (seq_part_klo_s9 <= seq_job_hi_wide)
        && (seq_part_khi_s9 >= seq_job_lo_wide);
    seq_pass_lo_s10 <= (seq_part_klo_s9 > seq_job_lo_wide) ? seq_part_klo_s9[POS_W-1:0]
                                                           : seq_job_lo_s8;
    seq_pass_hi_s10 <= (seq_part_khi_s9 < seq_job_hi_wide) ? seq_part_khi_s9[POS_W-1:0]
                                                           : seq_job_hi_s8;
    // Eight records of 32 + 4d bytes give idx * 256 + idx * 32d.
    seq_psoff_s10 <= ({{(ADDR_W - 24) {1'b0}}, seq_idx_s9} << 8)
                   + ({{(ADDR_W - 24) {1'b0}}, seq_idx_s9} << (seq_dim_shift + 3'd5));
    seq_qaddr_s10 <= seq_qaddr_s9;
    seq_orow_s10 <= seq_orow_s9;
    seq_auxh_s10 <= seq_auxh_s9;
    seq_last_s10 <= seq_last_s9;
  end

  // PASS S11
  reg [NUM_ROWS*POS_W-1:0] seq_rlo_s11;
  reg [NUM_ROWS*POS_W-1:0] seq_rhi_s11;
  reg seq_pass_ok_s11;
  reg [POS_W-1:0] seq_kfirst_s11;
  reg [POS_W-1:0] seq_klast_s11;
  reg [PIDX_W-1:0] seq_pfirst_s11;
  reg [PIDX_W-1:0] seq_plast_s11;
  reg [ADDR_W-1:0] seq_qaddr_s11;
  reg [ADDR_W-1:0] seq_oaddr_s11;
  reg [ADDR_W-1:0] seq_aux_s11;
  reg seq_last_s11;
  reg [PIDX_W-1:0] seq_pass_lo_page;
  reg [PIDX_W-1:0] seq_pass_hi_page;

  always @* begin
    case (seq_ps)
      PS_16: begin
        seq_pass_lo_page = seq_pass_lo_s10[POS_W-1:4];
        seq_pass_hi_page = seq_pass_hi_s10[POS_W-1:4];
      end
      PS_32: begin
        seq_pass_lo_page = {1'b0, seq_pass_lo_s10[POS_W-1:5]};
        seq_pass_hi_page = {1'b0, seq_pass_hi_s10[POS_W-1:5]};
      end
      default: begin
        seq_pass_lo_page = {2'b00, seq_pass_lo_s10[POS_W-1:6]};
        seq_pass_hi_page = {2'b00, seq_pass_hi_s10[POS_W-1:6]};
      end
    endcase
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_rlo_s11[i*POS_W+:POS_W] <= seq_rok_s10[i] ? seq_rlo_s10[i*POS_W+:POS_W] : POS_ONE;
      seq_rhi_s11[i*POS_W+:POS_W] <= seq_rok_s10[i] ? seq_rhi_s10[i*POS_W+:POS_W] : POS_ZERO;
    end
    seq_pass_ok_s11 <= seq_pass_ok_s10;
    seq_kfirst_s11 <= seq_pass_ok_s10 ? seq_pass_lo_s10 : POS_ZERO;
    seq_klast_s11 <= seq_pass_ok_s10 ? seq_pass_hi_s10 : POS_ZERO;
    seq_pfirst_s11 <= seq_pass_ok_s10 ? seq_pass_lo_page : {PIDX_W{1'b0}};
    seq_plast_s11 <= seq_pass_ok_s10 ? seq_pass_hi_page : {PIDX_W{1'b0}};
    seq_qaddr_s11 <= seq_qaddr_s10;
    seq_oaddr_s11 <= seq_is_part ? (seq_out_addr + seq_psoff_s10) : seq_orow_s10;
    seq_aux_s11 <= seq_is_merge ? (seq_aux_addr + seq_psoff_s10) : seq_auxh_s10;
    seq_last_s11 <= seq_last_s10;
  end

  // PUSH CONTROL
  // A pass enters every record queue and the walk FIFO in the same cycle, or waits.
  wire seq_rec_room;
  wire seq_walk_room;
  wire seq_job_aborted = cmd_abort[seq_tag];
  wire seq_pass_due = (seq_state_q == ST_PASS) && (seq_wait_q == WAIT_NONE);
  wire seq_pass_drop = seq_pass_due && seq_job_aborted && !seq_started_q;
  wire seq_pass_push = seq_pass_due && !seq_pass_drop && seq_rec_room && seq_walk_room;
  wire seq_pass_last = seq_last_s11 || seq_job_aborted;
  wire seq_job_end_push = (seq_state_q == ST_JOB_END) && seq_walk_room;
  wire seq_walk_push = seq_pass_push || seq_job_end_push;
  wire seq_job_take = cmd_job_valid && seq_job_ready;
  wire seq_next_kv = !seq_is_part || (seq_prel_q == seq_pcm1_s1);

  assign seq_job_ready = seq_live_q && (seq_state_q == ST_IDLE);

  // SEQUENCER STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state_q   <= ST_IDLE;
      seq_wait_q    <= WAIT_NONE;
      seq_started_q <= 1'b0;
      seq_live_q    <= 1'b0;
    end else begin
      seq_live_q <= 1'b1;
      if (seq_wait_q != WAIT_NONE) begin
        seq_wait_q <= seq_wait_q - 1'b1;
      end
      case (seq_state_q)
        ST_IDLE: begin
          if (seq_job_take) begin
            seq_started_q <= 1'b0;
            seq_wait_q <= SETUP_LAT + PASS_LAT;
            seq_state_q <= cmd_job[J_REJECT_BIT] ? ST_JOB_END : ST_PASS;
          end
        end
        ST_PASS: begin
          if (seq_pass_drop) begin
            seq_state_q <= ST_JOB_END;
          end else if (seq_pass_push) begin
            seq_started_q <= 1'b1;
            seq_wait_q <= PASS_LAT;
            if (seq_pass_last) begin
              seq_state_q <= ST_JOB_END;
            end
          end
        end
        ST_JOB_END: begin
          if (seq_job_end_push) begin
            seq_state_q <= ST_IDLE;
          end
        end
        default: seq_state_q <= ST_IDLE;
      endcase
    end
  end

  // Job fields are held for the whole job and qualified by the state.
  always @(posedge clk) begin
    if (seq_job_take) begin
      seq_job_q <= cmd_job;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_kvidx_q    <= {J_KVHEADS_W{1'b0}};
      seq_prel_q     <= {PART_W{1'b0}};
      seq_part_q     <= {PART_W{1'b0}};
      seq_part_off_q <= {KEY_W{1'b0}};
      seq_idx_off_q  <= 24'd0;
      seq_qoff_q     <= 20'd0;
    end else if (seq_job_take) begin
      seq_kvidx_q    <= {J_KVHEADS_W{1'b0}};
      seq_prel_q     <= {PART_W{1'b0}};
      seq_part_q     <= cmd_job[J_PART_FIRST_LSB+:PART_W];
      seq_part_off_q <= {KEY_W{1'b0}};
      seq_idx_off_q  <= 24'd0;
      seq_qoff_q     <= 20'd0;
    end else if (seq_pass_push) begin
      if (seq_next_kv) begin
        seq_kvidx_q    <= seq_kvidx_q + 1'b1;
        seq_prel_q     <= {PART_W{1'b0}};
        seq_part_q     <= seq_part_first;
        seq_part_off_q <= {KEY_W{1'b0}};
        seq_idx_off_q  <= {{(24 - J_KVHEADS_W) {1'b0}}, seq_kvidx_q} + 1'b1;
        seq_qoff_q     <= seq_qoff_q + seq_rowstride_s2;
      end else begin
        seq_prel_q     <= seq_prel_q + 1'b1;
        seq_part_q     <= seq_part_q + 1'b1;
        seq_part_off_q <= seq_part_off_q + seq_step_s2;
        seq_idx_off_q  <= seq_idx_off_q + {{(24 - J_KVHEADS_W) {1'b0}}, seq_kvheads};
      end
    end
  end

  // PASS RECORD
  reg [REC_W-1:0] seq_rec;

  always @* begin
    seq_rec = {REC_W{1'b0}};
    seq_rec[R_TAG_LSB+:TAG_W] = seq_tag;
    seq_rec[R_TYPE_LSB+:JOB_TYPE_W] = seq_type;
    seq_rec[R_DTYPE_LSB+:DTYPE_W] = seq_dtype;
    seq_rec[R_SMODE_LSB+:SMODE_W] = seq_smode;
    seq_rec[R_HD_LSB+:HD_W] = seq_hd;
    seq_rec[R_PS_LSB+:PS_W] = seq_ps;
    seq_rec[R_GROUP_LSB+:GROUP_W] = seq_group;
    seq_rec[R_TOKENS_LSB+:TOKENS_W] = seq_tokens;
    seq_rec[R_KVH_LSB+:KVH_W] = seq_kvh;
    seq_rec[R_KVIDX_LSB+:KVH_W] = seq_kvidx_q[KVH_W-1:0];
    seq_rec[R_EMPTY_BIT] = !seq_pass_ok_s11;
    seq_rec[R_LAST_BIT] = seq_pass_last;
    seq_rec[R_ROWS_LSB+:NUM_ROWS] = seq_active_s1;
    seq_rec[R_LO_LSB+:NUM_ROWS*POS_W] = seq_rlo_s11;
    seq_rec[R_HI_LSB+:NUM_ROWS*POS_W] = seq_rhi_s11;
    seq_rec[R_KFIRST_LSB+:POS_W] = seq_kfirst_s11;
    seq_rec[R_KLAST_LSB+:POS_W] = seq_klast_s11;
    seq_rec[R_PART_LSB+:PART_W] = seq_part_q;
    seq_rec[R_NPART_LSB+:PART_W] = seq_part_count;
    seq_rec[R_SMSCALE_LSB+:FP32_W] = seq_smscale;
    seq_rec[R_QADDR_LSB+:ADDR_W] = seq_qaddr_s11;
    seq_rec[R_OADDR_LSB+:ADDR_W] = seq_oaddr_s11;
    seq_rec[R_AUX_LSB+:ADDR_W] = seq_aux_s11;
    seq_rec[R_PSTRIDE_LSB+:R_PSTRIDE_W] = seq_pstride_s2;
    seq_rec[R_TREE_BIT] = seq_is_tree;
    seq_rec[R_TSIZE_LSB+:TSIZE_W] = seq_tsize;
    seq_rec[R_PREFIX_LSB+:POS_W] = seq_prefix_s1;
    seq_rec[R_WINDOW_LSB+:POS_W] = seq_window;
    seq_rec[R_MADDR_LSB+:ADDR_W] = seq_tree_maddr_s2;
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      seq_rec[R_TOKEN_LSB+i*R_TOKEN_W+:R_TOKEN_W] = seq_token_s1[i*TOKENS_W+:R_TOKEN_W];
    end
    seq_rec[R_MWORD_LSB+:R_MWORD_W] = seq_tree_mword_s2;
    seq_rec[R_MLEN_LSB+:R_MLEN_W] = seq_tree_mlen_s2;
    seq_rec[R_RMODE_LSB+:RMODE_W] = seq_rmode;
    seq_rec[R_RDIM_LSB+:RDIM_W] = seq_rdim;
    seq_rec[R_RADDR_LSB+:ADDR_W] = seq_raddr;
    seq_rec[R_BFMT_LSB+:BFMT_W] = seq_job_q[J_BFMT_LSB+:BFMT_W];
    seq_rec[R_SOFTCAP_BIT] = seq_softcap;
    seq_rec[R_ALIBI_BIT] = seq_alibi;
    seq_rec[R_LADDR_LSB+:ADDR_W] = seq_laddr;
    seq_rec[R_QPOS_LSB+:POS_W] = seq_qpos;
  end

  // WALK REQUEST
  reg [WALK_W-1:0] seq_walk_in;

  always @* begin
    seq_walk_in = {WALK_W{1'b0}};
    seq_walk_in[W_TAG_LSB+:TAG_W] = seq_tag;
    if (seq_state_q == ST_JOB_END) begin
      seq_walk_in[W_KIND_LSB+:KIND_W] = KIND_JOB_END;
    end else begin
      seq_walk_in[W_KIND_LSB+:KIND_W] = KIND_DATA;
      seq_walk_in[W_EMPTY_BIT] = !seq_pass_ok_s11;
      seq_walk_in[W_PS_LSB+:PS_W] = seq_ps;
      seq_walk_in[W_BT_ADDR_LSB+:ADDR_W] = seq_bt_addr;
      seq_walk_in[W_PFIRST_LSB+:PIDX_W] = seq_pfirst_s11;
      seq_walk_in[W_PLAST_LSB+:PIDX_W] = seq_plast_s11;
      seq_walk_in[W_KFIRST_LSB+:POS_W] = seq_kfirst_s11;
      seq_walk_in[W_KLAST_LSB+:POS_W] = seq_klast_s11;
    end
  end

  // RECORD QUEUES
  wire [NUM_CONSUMERS-1:0] seq_rec_valid;
  wire [NUM_CONSUMERS-1:0] seq_rec_pop;
  wire [NUM_CONSUMERS*REC_W-1:0] seq_rec_out;

  assign seq_rec_pop = {
    mrg_rec_pop, out_rec_pop, wgt_rec_pop, score_rec_pop, deq_rec_pop, kvf_rec_pop
  };
  assign {seq_mrg_rec_valid, seq_out_rec_valid, seq_wgt_rec_valid, seq_score_rec_valid,
          seq_deq_rec_valid, seq_kvf_rec_valid} = seq_rec_valid;
  assign seq_kvf_rec = seq_rec_out[0*REC_W+:REC_W];
  assign seq_deq_rec = seq_rec_out[1*REC_W+:REC_W];
  assign seq_score_rec = seq_rec_out[2*REC_W+:REC_W];
  assign seq_wgt_rec = seq_rec_out[3*REC_W+:REC_W];
  assign seq_out_rec = seq_rec_out[4*REC_W+:REC_W];
  assign seq_mrg_rec = seq_rec_out[5*REC_W+:REC_W];

  hh_seq_recq #(
      .WIDTH  (REC_W),
      .DEPTH  (REC_FIFO_DEPTH),
      .READERS(NUM_CONSUMERS)
  ) u_rec_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_pass_push),
      .in_ready (seq_rec_room),
      .in_data  (seq_rec),
      .out_valid(seq_rec_valid),
      .out_ready(seq_rec_pop),
      .out_data (seq_rec_out)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // Fill level unused
  hh_fifo #(
      .WIDTH(WALK_W),
      .DEPTH(2)
  ) u_walk_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (seq_walk_push),
      .in_ready (seq_walk_room),
      .in_data  (seq_walk_in),
      .out_valid(seq_walk_valid),
      .out_ready(bt_walk_ready),
      .out_data (seq_walk),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

endmodule
