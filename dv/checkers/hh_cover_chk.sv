// Cover points of the test plan: job shapes, arithmetic corners, faults and ring states.
module hh_cover_chk #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    cmd_job_valid,
    seq_job_ready,
    cmd_job,
    seq_wgt_rec_valid,
    wgt_rec_pop,
    seq_wgt_rec,
    score_valid,
    score_kind,
    score_attend,
    score_knonfinite,
    bt_fault_valid,
    bt_fault_code,
    kvf_outst_k,
    kvf_outst_v,
    cmd_m_wvalid,
    mp_cmd_wready,
    cmd_m_wdata,
    cmpl_ring_on,
    cmpl_issue_ready,
    cmpl_issue_room,
    row_key,
    row_merge,
    row_empty,
    row_hold,
    row_attend,
    row_diff,
    row_above,
    row_tail,
    row_drop,
    score_tree,
    score_rows,
    tree_base_attend,
    tree_valid_s1,
    tree_pass_s1,
    tree_prefix_s1,
    tree_bit,
    score_start,
    score_key_data,
    score_key_pos,
    score_rec_lo,
    score_lo,
    score_hi,
    score_prefix,
    score_bitmap,
    tree_beat_valid,
    tree_beat_keep,
    tree_beat_hit,
    tree_beat_lane,
    tree_beat_below,
    rope_cfg_we,
    rope_cfg_bank,
    rope_cfg_mode,
    rope_cfg_dim,
    rope_cfg_hd,
    rope_cfg_kfirst,
    rope_cfg_tree,
    rope_cfg_prefix,
    rope_f_we,
    rope_f_bank,
    rope_f_data,
    rope_in_valid,
    rope_in_kind,
    rope_in_pos,
    rope_in_chunk,
    rope_in_elem,
    rope_in_nonfinite,
    rope_bank_long,
    rope_start,
    rope_take,
    rope_bank,
    rope_next,
    rope_step,
    rope_delta,
    rope_acc,
    rope_acc_next,
    gate_start,
    gate_key,
    gate_layout,
    gate_token,
    k_chunk_valid_s1,
    k_chunk_kind_s1,
    k_chunk_valid_s2,
    k_chunk_kind_s2,
    v_chunk_valid_s1,
    v_chunk_valid_s2,
    k_fp4_s1,
    k_bfmt_s1,
    k_narrow_s1,
    k_bscale_s1,
    k_group_nan,
    k_fp4_s2,
    k_fold_over,
    v_fp4_s1,
    v_bfmt_s1,
    v_narrow_s1,
    v_bscale_s1,
    v_group_nan,
    v_fp4_s2,
    v_fold_over,
    sreq_pop,
    sreq,
    sburst_done,
    sburst_split,
    sburst_addr,
    sburst_tag,
    ring_read_beside,
    ring_read_held,
    logit_cfg_we,
    logit_cfg_bank,
    logit_cfg_softcap,
    logit_cfg_alibi,
    logit_cap_we,
    logit_cap,
    logit_slope_we,
    logit_slope,
    logit_qpos_we,
    logit_qpos_bank,
    logit_qpos,
    score_position,
    logit_valid,
    logit_kind,
    logit_s,
    logit_attend,
    logit_qnonfinite,
    logit_knonfinite
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_desc.vh"
  `include "hh_stream.vh"

  localparam [X_W-1:0] X_SAT_HIGH = 34'h0_8000_0000;
  localparam [X_W-1:0] X_SAT_LOW = 34'h3_8000_0000;
  localparam ROPE_PHASE_W = 48;
  localparam ROPE_WORDS = M_DATA_W / 64;
  // Decoded values that only a non-finite element takes: the BF16 exponent
  // field 255, and the FP8 E4M3 code S.1111.111
  localparam [DEC_EXP_W-1:0] DEC_EXP_BF16_SPECIAL = 9'd121;
  localparam [DEC_EXP_W-1:0] DEC_EXP_FP8_TOP = 9'd5;
  localparam [DEC_MAG_W-1:0] DEC_MAG_FP8_NAN = 8'd15;
  // FP4 key layouts of hh_kvf_gate
  localparam [2:0] LAYOUT_FP4_QUARTER = 3'd5;
  localparam [2:0] LAYOUT_FP4_HALF = 3'd6;
  localparam [2:0] LAYOUT_FP4_SPLIT = 3'd7;
  localparam GROUPS = DOT_WIDTH / 16;  // 16-element groups of a chunk, one NV block each
  localparam SREQ_W = TAG_W + SRUN_N_W + SRING_ADDR_W + ADDR_W;

  input logic clk;
  input logic rst_n;
  input logic cmd_job_valid;
  input logic seq_job_ready;
  input logic [JOB_W-1:0] cmd_job;
  input logic seq_wgt_rec_valid;
  input logic wgt_rec_pop;
  input logic [REC_W-1:0] seq_wgt_rec;
  input logic score_valid;
  input logic [KIND_W-1:0] score_kind;
  input logic [NUM_ROWS-1:0] score_attend;
  input logic score_knonfinite;
  input logic bt_fault_valid;
  input logic [CODE_W-1:0] bt_fault_code;
  input logic [5:0] kvf_outst_k;
  input logic [5:0] kvf_outst_v;
  input logic cmd_m_wvalid;
  input logic mp_cmd_wready;
  input logic [M_DATA_W-1:0] cmd_m_wdata;
  input logic cmpl_ring_on;
  input logic cmpl_issue_ready;
  input logic cmpl_issue_room;
  input logic row_key;  // row 0 of the weight unit, key stage
  input logic row_merge;
  input logic row_empty;
  input logic row_hold;
  input logic row_attend;
  input logic [X_W-1:0] row_diff;
  input logic row_above;
  input logic row_tail;
  input logic row_drop;
  input logic score_tree;  // pass in hh_score
  input logic [NUM_ROWS-1:0] score_rows;
  input logic [NUM_ROWS-1:0] tree_base_attend;  // bounds alone, in step with the tree rule
  input logic tree_valid_s1;  // hh_score_tree stage 1
  input logic tree_pass_s1;
  input logic tree_prefix_s1;
  input logic [NUM_ROWS-1:0] tree_bit;
  input logic score_start;  // hh_score key entry
  input logic score_key_data;
  input logic [POS_W-1:0] score_key_pos;
  input logic [NUM_ROWS*POS_W-1:0] score_rec_lo;
  input logic [NUM_ROWS*POS_W-1:0] score_lo;
  input logic [NUM_ROWS*POS_W-1:0] score_hi;
  input logic [POS_W-1:0] score_prefix;
  input logic [NUM_ROWS*MASK_WORD_W-1:0] score_bitmap;
  input logic tree_beat_valid;  // hh_deq_tree bitmap beats
  input logic tree_beat_keep;
  input logic [NUM_ROWS-1:0] tree_beat_hit;
  input logic [NUM_ROWS*MASK_WORD_W-1:0] tree_beat_lane;
  input logic [MASK_WORD_W-1:0] tree_beat_below;
  input logic rope_cfg_we;  // hh_rope pass settings
  input logic rope_cfg_bank;
  input logic [RMODE_W-1:0] rope_cfg_mode;
  input logic [RDIM_W-1:0] rope_cfg_dim;
  input logic [HD_W-1:0] rope_cfg_hd;
  input logic [POS_W-1:0] rope_cfg_kfirst;
  input logic rope_cfg_tree;
  input logic [POS_W-1:0] rope_cfg_prefix;
  input logic rope_f_we;  // hh_rope frequency beats
  input logic rope_f_bank;
  input logic [M_DATA_W-1:0] rope_f_data;
  input logic rope_in_valid;  // hh_rope decoded keys
  input logic [KIND_W-1:0] rope_in_kind;
  input logic [POS_W-1:0] rope_in_pos;
  input logic rope_in_chunk;
  input logic [DOT_WIDTH*DEC_W-1:0] rope_in_elem;
  input logic rope_in_nonfinite;
  input logic [1:0] rope_bank_long;  // hh_rope_path
  input logic rope_start;
  input logic rope_take;
  input logic rope_bank;
  input logic rope_next;
  input logic rope_step;  // hh_rope_phase of pair 0
  input logic [6:0] rope_delta;
  input logic [ROPE_PHASE_W-1:0] rope_acc;
  input logic [ROPE_PHASE_W-1:0] rope_acc_next;
  input logic gate_start;  // hh_kvf_gate
  input logic gate_key;
  input logic [2:0] gate_layout;
  input logic [TOFF_W-1:0] gate_token;
  input logic k_chunk_valid_s1;  // hh_deq stages of the chunk decode
  input logic [KIND_W-1:0] k_chunk_kind_s1;
  input logic k_chunk_valid_s2;
  input logic [KIND_W-1:0] k_chunk_kind_s2;
  input logic v_chunk_valid_s1;
  input logic v_chunk_valid_s2;
  input logic k_fp4_s1;  // hh_deq_chunk of K
  input logic [BFMT_W-1:0] k_bfmt_s1;
  input logic k_narrow_s1;
  input logic [BSCALE_W-1:0] k_bscale_s1;
  input logic [DOT_WIDTH/16-1:0] k_group_nan;
  input logic k_fp4_s2;
  input logic [DOT_WIDTH-1:0] k_fold_over;
  input logic v_fp4_s1;  // hh_deq_chunk of V
  input logic [BFMT_W-1:0] v_bfmt_s1;
  input logic v_narrow_s1;
  input logic [BSCALE_W-1:0] v_bscale_s1;
  input logic [DOT_WIDTH/16-1:0] v_group_nan;
  input logic v_fp4_s2;
  input logic [DOT_WIDTH-1:0] v_fold_over;
  input logic sreq_pop;  // hh_kvf_scale
  input logic [SREQ_W-1:0] sreq;
  input logic sburst_done;
  input logic sburst_split;
  input logic [ADDR_W-1:0] sburst_addr;
  input logic [TAG_W-1:0] sburst_tag;
  input logic [1:0] ring_read_beside;  // scale rings, from hh_kvf_scale_chk
  input logic [1:0] ring_read_held;
  input logic logit_cfg_we;  // hh_deq writes of the logit banks
  input logic logit_cfg_bank;
  input logic logit_cfg_softcap;
  input logic logit_cfg_alibi;
  input logic logit_cap_we;
  input logic [FP32_W-1:0] logit_cap;
  input logic [NUM_ROWS-1:0] logit_slope_we;
  input logic [NUM_ROWS*FP32_W-1:0] logit_slope;
  input logic [NUM_ROWS-1:0] logit_qpos_we;
  input logic logit_qpos_bank;
  input logic [NUM_ROWS*POS_W-1:0] logit_qpos;
  input logic [POS_W-1:0] score_position;  // hh_logit's input
  input logic logit_valid;  // hh_logit's output
  input logic [KIND_W-1:0] logit_kind;
  input logic [NUM_ROWS*FP32_W-1:0] logit_s;
  input logic [NUM_ROWS-1:0] logit_attend;
  input logic [NUM_ROWS-1:0] logit_qnonfinite;
  input logic logit_knonfinite;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ACCEPTED JOBS
  wire job_take = cmd_job_valid && seq_job_ready && !cmd_job[J_REJECT_BIT];
  wire [TAG_W-1:0] job_tag = cmd_job[J_TAG_LSB+:TAG_W];
  wire [JOB_TYPE_W-1:0] job_type = cmd_job[J_TYPE_LSB+:JOB_TYPE_W];
  wire [DTYPE_W-1:0] job_dtype = cmd_job[J_DTYPE_LSB+:DTYPE_W];
  wire [SMODE_W-1:0] job_smode = cmd_job[J_SMODE_LSB+:SMODE_W];
  wire [HD_W-1:0] job_hd = cmd_job[J_HD_LSB+:HD_W];
  wire [PS_W-1:0] job_ps = cmd_job[J_PS_LSB+:PS_W];
  wire [POS_W-1:0] job_len = cmd_job[J_LEN_LSB+:POS_W];
  wire [POS_W-1:0] job_window = cmd_job[J_WINDOW_LSB+:POS_W];
  wire job_keys = job_take && (job_type != JOB_MERGE);
  wire job_two_subs = (job_hd == HD_256);

  c_job_decode :
  cover property (job_take && job_type == JOB_DECODE);
  c_job_prefill :
  cover property (job_take && job_type == JOB_PREFILL);
  c_job_partition :
  cover property (job_take && job_type == JOB_PARTITION);
  c_job_merge :
  cover property (job_take && job_type == JOB_MERGE);
  c_job_tree :
  cover property (job_take && cmd_job[J_TSIZE_LSB+:TSIZE_W] != '0);

  c_head_dim_64 :
  cover property (job_take && job_hd == HD_64);
  c_head_dim_128 :
  cover property (job_take && job_hd == HD_128);
  c_head_dim_256 :
  cover property (job_take && job_hd == HD_256);

  c_dtype_bf16 :
  cover property (job_keys && job_dtype == DTYPE_BF16);
  c_dtype_fp8 :
  cover property (job_keys && job_dtype == DTYPE_FP8);
  c_dtype_int8 :
  cover property (job_keys && job_dtype == DTYPE_INT8);

  c_page_16 :
  cover property (job_keys && job_ps == PS_16);
  c_page_32 :
  cover property (job_keys && job_ps == PS_32);
  c_page_64 :
  cover property (job_keys && job_ps == PS_64);

  c_scale_none :
  cover property (job_keys && job_smode == SMODE_NONE);
  c_scale_head :
  cover property (job_keys && job_smode == SMODE_HEAD);
  c_scale_token :
  cover property (job_keys && job_smode == SMODE_TOKEN);

  // LENGTHS AGAINST SUBSTREAM COUNT
  // Four substreams below d = 256, two at d = 256.
  c_length_1_four_subs :
  cover property (job_keys && job_len == 24'd1 && !job_two_subs);
  c_length_1_two_subs :
  cover property (job_keys && job_len == 24'd1 && job_two_subs);
  c_length_3_four_subs :
  cover property (job_keys && job_len == 24'd3 && !job_two_subs);
  c_length_3_two_subs :
  cover property (job_keys && job_len == 24'd3 && job_two_subs);
  c_length_17_four_subs :
  cover property (job_keys && job_len == 24'd17 && !job_two_subs);
  c_length_17_two_subs :
  cover property (job_keys && job_len == 24'd17 && job_two_subs);
  c_length_17_page_16 :
  cover property (job_keys && job_len == 24'd17 && job_ps == PS_16);

  // SLIDING WINDOW
  // Window and length are kept per tag, because passes arrive long after the job.
  logic [NUM_TAGS-1:0] windowed_q;
  logic [NUM_TAGS-1:0] has_keys_q;
  logic [PS_W-1:0] page_size_q[NUM_TAGS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      windowed_q <= '0;
      has_keys_q <= '0;
      for (int t = 0; t < NUM_TAGS; t++) page_size_q[t] <= PS_16;
    end else if (job_take) begin
      windowed_q[job_tag]  <= (job_window != '0) && (job_type != JOB_MERGE);
      has_keys_q[job_tag]  <= (job_len != '0);
      page_size_q[job_tag] <= job_ps;
    end
  end

  wire rec_take = seq_wgt_rec_valid && wgt_rec_pop;
  wire [TAG_W-1:0] rec_tag = seq_wgt_rec[R_TAG_LSB+:TAG_W];
  wire [POS_W-1:0] rec_kfirst = seq_wgt_rec[R_KFIRST_LSB+:POS_W];
  wire rec_windowed = rec_take && windowed_q[rec_tag] && has_keys_q[rec_tag];
  wire [POS_W-1:0] rec_page_keys = POS_W'(16) << page_size_q[rec_tag];

  c_window_masks_rows :
  cover property (rec_windowed && seq_wgt_rec[R_EMPTY_BIT]);
  c_window_skips_page :
  cover property (rec_windowed && !seq_wgt_rec[R_EMPTY_BIT] && rec_kfirst >= rec_page_keys);

  // TREE PASSES
  wire rec_tree = rec_take && seq_wgt_rec[R_TREE_BIT] && !seq_wgt_rec[R_EMPTY_BIT];

  c_tree_pass :
  cover property (rec_tree);
  c_tree_head_dim_256 :
  cover property (rec_tree && seq_wgt_rec[R_HD_LSB+:HD_W] == HD_256);
  c_tree_dtype_bf16 :
  cover property (rec_tree && seq_wgt_rec[R_DTYPE_LSB+:DTYPE_W] == DTYPE_BF16);

  // Keys that only the bitmap drops, in step with the attend bits of
  // hh_score_tree's second stage, whose bounds already hold each row's own
  logic [NUM_ROWS-1:0] tree_cut_bitmap;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_cut_bitmap <= '0;
    end else if (tree_valid_s1) begin
      tree_cut_bitmap <= {NUM_ROWS{tree_pass_s1 && !tree_prefix_s1}} & ~tree_bit;
    end else begin
      tree_cut_bitmap <= '0;
    end
  end

  // Keys inside the record's bounds that only the row's own bound drops, at the
  // key's entry to hh_score
  logic [NUM_ROWS*POS_W-1:0] tree_rec_lo;
  logic [NUM_ROWS-1:0] tree_cut_lo;
  always_ff @(posedge clk) begin
    if (score_start) tree_rec_lo <= score_rec_lo;
  end
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      logic [POS_W-1:0] offset;
      logic [POS_W-1:0] pos;
      pos = score_key_pos;
      offset = pos - score_prefix;
      tree_cut_lo[r] = score_key_data && score_tree && score_rows[r] &&
          (pos >= tree_rec_lo[r*POS_W+:POS_W]) && (pos <= score_hi[r*POS_W+:POS_W]) &&
          (pos < score_lo[r*POS_W+:POS_W]) &&
          ((pos < score_prefix) || score_bitmap[r*MASK_WORD_W+offset[5:0]]);
    end
  end

  // A kept bitmap word with bits at or above the tree size
  logic [NUM_ROWS-1:0] tree_high;
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      tree_high[r] = tree_beat_hit[r] &&
          |(tree_beat_lane[r*MASK_WORD_W+:MASK_WORD_W] & ~tree_beat_below);
    end
  end

  c_tree_bitmap_above_size :
  cover property (tree_beat_valid && tree_beat_keep && (tree_high != '0));
  c_tree_key_masked_by_bitmap :
  cover property ((tree_base_attend & tree_cut_bitmap) != '0);
  c_tree_key_cut_by_row_bound :
  cover property (tree_cut_lo != '0);

  // A row of a tree pass that attends nothing while another row attends a key
  logic [NUM_ROWS-1:0] tree_attended_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) tree_attended_q <= '0;
    else if (score_valid && score_kind == KIND_START) tree_attended_q <= '0;
    else if (score_valid && score_kind == KIND_DATA)
      tree_attended_q <= tree_attended_q | score_attend;
  end

  c_tree_row_without_key :
  cover property (score_valid && score_kind == KIND_END && score_tree && (tree_attended_q != '0) &&
                  ((score_rows & ~tree_attended_q) != '0));

  // ROPE JOBS
  wire [RMODE_W-1:0] job_rmode = cmd_job[J_RMODE_LSB+:RMODE_W];
  wire job_rope = job_take && (job_rmode != RMODE_NONE);

  c_rope_job_decode :
  cover property (job_rope && job_type == JOB_DECODE);
  c_rope_job_prefill :
  cover property (job_rope && job_type == JOB_PREFILL);
  c_rope_job_partition :
  cover property (job_rope && job_type == JOB_PARTITION);
  c_rope_job_tree :
  cover property (job_rope && cmd_job[J_TSIZE_LSB+:TSIZE_W] != '0);

  // A reset while a RoPE job is in flight. The flag has no reset of its own, so that
  // it still holds when the reset comes, and it starts clear at power-up.
  logic rope_job_open_q = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) rope_job_open_q <= 1'b0;
    else if (job_rope) rope_job_open_q <= 1'b1;
    else if (cmd_m_wvalid && mp_cmd_wready) rope_job_open_q <= 1'b0;
  end

  c_rope_reset_in_job :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && rope_job_open_q);

  // ROPE PASS SETTINGS AT HH_ROPE
  wire rope_cfg_on = rope_cfg_we && (rope_cfg_mode != RMODE_NONE);
  wire rope_cfg_inter = rope_cfg_we && (rope_cfg_mode == RMODE_INTERLEAVED);
  wire rope_cfg_half = rope_cfg_we && (rope_cfg_mode == RMODE_HALF);

  c_rope_interleaved_full :
  cover property (rope_cfg_inter && rope_cfg_dim == RDIM_FULL);
  c_rope_interleaved_half :
  cover property (rope_cfg_inter && rope_cfg_dim == RDIM_HALF);
  c_rope_interleaved_quarter :
  cover property (rope_cfg_inter && rope_cfg_dim == RDIM_QUARTER);
  c_rope_half_pairs_full :
  cover property (rope_cfg_half && rope_cfg_dim == RDIM_FULL);
  c_rope_half_pairs_half :
  cover property (rope_cfg_half && rope_cfg_dim == RDIM_HALF);
  c_rope_half_pairs_quarter :
  cover property (rope_cfg_half && rope_cfg_dim == RDIM_QUARTER);

  c_rope_head_dim_64 :
  cover property (rope_cfg_on && rope_cfg_hd == HD_64);
  c_rope_head_dim_128 :
  cover property (rope_cfg_on && rope_cfg_hd == HD_128);
  c_rope_head_dim_256 :
  cover property (rope_cfg_on && rope_cfg_hd == HD_256);

  // Settings of both banks, as hh_rope holds them
  logic [RMODE_W-1:0] bank_mode_q[2];
  logic [RDIM_W-1:0] bank_dim_q[2];
  logic [HD_W-1:0] bank_hd_q[2];
  logic [POS_W-1:0] bank_kfirst_q[2];
  logic bank_tree_q[2];
  logic [POS_W-1:0] bank_prefix_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        bank_mode_q[b]   <= RMODE_NONE;
        bank_dim_q[b]    <= RDIM_FULL;
        bank_hd_q[b]     <= HD_64;
        bank_kfirst_q[b] <= '0;
        bank_tree_q[b]   <= 1'b0;
        bank_prefix_q[b] <= '0;
      end
    end else if (rope_cfg_we) begin
      bank_mode_q[rope_cfg_bank]   <= rope_cfg_mode;
      bank_dim_q[rope_cfg_bank]    <= rope_cfg_dim;
      bank_hd_q[rope_cfg_bank]     <= rope_cfg_hd;
      bank_kfirst_q[rope_cfg_bank] <= rope_cfg_kfirst;
      bank_tree_q[rope_cfg_bank]   <= rope_cfg_tree;
      bank_prefix_q[rope_cfg_bank] <= rope_cfg_prefix;
    end
  end

  // ROPE KEYS AT HH_ROPE
  // A key of a RoPE pass takes the long path, and its pass settings sit in the
  // bank that hh_rope_path names from the cycle after START.
  wire rope_key = rope_take && rope_in_valid && (rope_in_kind == KIND_DATA);
  wire [RMODE_W-1:0] key_mode = bank_mode_q[rope_bank];
  wire [RDIM_W-1:0] key_dim = bank_dim_q[rope_bank];
  wire [HD_W-1:0] key_hd = bank_hd_q[rope_bank];
  wire key_cross = (key_mode == RMODE_HALF) && (key_hd == HD_256) && (key_dim == RDIM_FULL);
  wire [8:0] key_rotated = (9'd64 << key_hd) >> key_dim;  // R

  c_rope_bank_0 :
  cover property (rope_key && !rope_bank);
  c_rope_bank_1 :
  cover property (rope_key && rope_bank);

  // Half pairs across both chunks at d = 256: chunk 1 arrives while chunk 0 is held
  c_rope_cross_chunks :
  cover property (rope_key && key_cross && rope_in_chunk);

  // Tree keys at their depth positions
  c_rope_tree_key :
  cover property (rope_key && bank_tree_q[rope_bank] && rope_in_pos >= bank_prefix_q[rope_bank]);
  c_rope_tree_key_moved :
  cover property (rope_step && rope_delta != '0);

  // A non-finite element below R, so inside a rotated pair of either style
  logic rope_nonfinite_rotated;
  always_comb begin
    rope_nonfinite_rotated = 1'b0;
    for (int e = 0; e < DOT_WIDTH; e++) begin
      logic [DEC_W-1:0] element;
      logic [DEC_EXP_W-1:0] exponent;
      logic special;
      logic [8:0] index;
      element = rope_in_elem[e*DEC_W+:DEC_W];
      exponent = element[DEC_EXP_LSB+:DEC_EXP_W];
      special = (exponent == DEC_EXP_BF16_SPECIAL) ||
          ((exponent == DEC_EXP_FP8_TOP) && (element[DEC_MAG_LSB+:DEC_MAG_W] == DEC_MAG_FP8_NAN));
      index = 9'(e) + (rope_in_chunk ? 9'(DOT_WIDTH) : 9'd0);
      if (special && (index < key_rotated)) rope_nonfinite_rotated = 1'b1;
    end
  end

  c_rope_nonfinite_rotated :
  cover property (rope_key && rope_in_nonfinite && rope_nonfinite_rotated);

  // PATH SWITCH BETWEEN CONSECUTIVE PASSES (RP-1)
  wire  start_long = rope_bank_long[rope_next];
  logic last_long_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) last_long_q <= 1'b0;
    else if (rope_start) last_long_q <= start_long;
  end

  c_rope_pass_then_plain :
  cover property (rope_start && last_long_q && !start_long);
  c_plain_then_rope_pass :
  cover property (rope_start && !last_long_q && start_long);

  // PHASE WRAPS
  // The accumulator of pair 0 passes a whole turn, and a pass that starts past
  // its first key has a base product KFIRST x F of a turn or more.
  logic rope_base_wraps;
  always_comb begin
    rope_base_wraps = 1'b0;
    for (int w = 0; w < ROPE_WORDS; w++) begin
      logic [POS_W+ROPE_PHASE_W-1:0] product;
      product = (POS_W + ROPE_PHASE_W)'(bank_kfirst_q[rope_f_bank]) *
          (POS_W + ROPE_PHASE_W)'(rope_f_data[w*64+:ROPE_PHASE_W]);
      if (product[POS_W+ROPE_PHASE_W-1:ROPE_PHASE_W] != '0) rope_base_wraps = 1'b1;
    end
  end

  c_rope_phase_wraps :
  cover property (rope_step && rope_acc_next < rope_acc);
  c_rope_base_wraps :
  cover property (rope_f_we && rope_base_wraps);

  // FP4 JOBS
  wire job_fp4 = job_keys && (job_dtype == DTYPE_FP4);
  wire [BFMT_W-1:0] job_bfmt = cmd_job[J_BFMT_LSB+:BFMT_W];

  c_fp4_mx :
  cover property (job_fp4 && job_bfmt == BFMT_MX);
  c_fp4_nv :
  cover property (job_fp4 && job_bfmt == BFMT_NV);
  c_fp4_scale_none :
  cover property (job_fp4 && job_smode == SMODE_NONE);
  c_fp4_scale_head :
  cover property (job_fp4 && job_smode == SMODE_HEAD);

  // FP4 KEY LAYOUTS AT THE GATE
  // The first key of a pass may sit at any quarter of a beat at d = 64 and at
  // either half at d = 128.
  logic pass_first_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_first_q <= 1'b0;
    else if (gate_start) pass_first_q <= 1'b1;
    else if (gate_key) pass_first_q <= 1'b0;
  end

  wire gate_quarter = gate_key && (gate_layout == LAYOUT_FP4_QUARTER);
  wire gate_half = gate_key && (gate_layout == LAYOUT_FP4_HALF);

  c_fp4_four_keys_a_beat :
  cover property (gate_quarter);
  c_fp4_two_keys_a_beat :
  cover property (gate_half);
  c_fp4_one_key_a_beat :
  cover property (gate_key && gate_layout == LAYOUT_FP4_SPLIT);
  c_fp4_start_quarter_0 :
  cover property (gate_quarter && pass_first_q && gate_token[1:0] == 2'd0);
  c_fp4_start_quarter_1 :
  cover property (gate_quarter && pass_first_q && gate_token[1:0] == 2'd1);
  c_fp4_start_quarter_2 :
  cover property (gate_quarter && pass_first_q && gate_token[1:0] == 2'd2);
  c_fp4_start_quarter_3 :
  cover property (gate_quarter && pass_first_q && gate_token[1:0] == 2'd3);
  c_fp4_start_half_1 :
  cover property (gate_half && pass_first_q && gate_token[0]);

  // FP4 BLOCK SCALES AT HH_DEQ
  // Chunk data items only, in the used groups of the chunk
  wire  k_data_s1 = k_chunk_valid_s1 && (k_chunk_kind_s1 == KIND_DATA) && k_fp4_s1;
  wire  v_data_s1 = v_chunk_valid_s1 && v_fp4_s1;
  wire  k_data_s2 = k_chunk_valid_s2 && (k_chunk_kind_s2 == KIND_DATA) && k_fp4_s2;
  wire  v_data_s2 = v_chunk_valid_s2 && v_fp4_s2;
  wire  k_nv = (k_bfmt_s1 == BFMT_NV);
  wire  v_nv = (v_bfmt_s1 == BFMT_NV);

  logic k_zero_scale;
  logic v_zero_scale;
  logic k_negative_scale;
  logic v_negative_scale;
  always_comb begin
    k_zero_scale = 1'b0;
    v_zero_scale = 1'b0;
    k_negative_scale = 1'b0;
    v_negative_scale = 1'b0;
    for (int g = 0; g < GROUPS; g++) begin
      logic [7:0] k_code;
      logic [7:0] v_code;
      k_code = k_bscale_s1[g*8+:8];
      v_code = v_bscale_s1[g*8+:8];
      if (!k_narrow_s1 || g < GROUPS / 2) begin
        if (k_code[6:0] == 7'h00) k_zero_scale = 1'b1;
        if (k_code[7] && k_code[6:0] != 7'h00 && k_code[6:0] != 7'h7F) k_negative_scale = 1'b1;
      end
      if (!v_narrow_s1 || g < GROUPS / 2) begin
        if (v_code[6:0] == 7'h00) v_zero_scale = 1'b1;
        if (v_code[7] && v_code[6:0] != 7'h00 && v_code[6:0] != 7'h7F) v_negative_scale = 1'b1;
      end
    end
  end

  c_fp4_k_mx_scale_255 :
  cover property (k_data_s1 && !k_nv && k_group_nan != '0);
  c_fp4_v_mx_scale_255 :
  cover property (v_data_s1 && !v_nv && v_group_nan != '0);
  c_fp4_k_nv_scale_nan :
  cover property (k_data_s1 && k_nv && k_group_nan != '0);
  c_fp4_v_nv_scale_nan :
  cover property (v_data_s1 && v_nv && v_group_nan != '0);
  c_fp4_k_fold_over :
  cover property (k_data_s2 && k_fold_over != '0);
  c_fp4_v_fold_over :
  cover property (v_data_s2 && v_fold_over != '0);
  c_fp4_nv_zero_scale :
  cover property ((k_data_s1 && k_nv && k_zero_scale) || (v_data_s1 && v_nv && v_zero_scale));
  c_fp4_nv_negative_scale :
  cover property ((k_data_s1 && k_nv && k_negative_scale) ||
                  (v_data_s1 && v_nv && v_negative_scale));

  // FP4 SCALE RUNS AT HH_KVF_SCALE
  // A run of n + 1 beats from ring beat r wraps the 256-beat ring past r + n = 255.
  logic [NUM_TAGS-1:0] fp4_tag_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) fp4_tag_q <= '0;
    else if (job_take) fp4_tag_q[job_tag] <= (job_dtype == DTYPE_FP4) && (job_type != JOB_MERGE);
  end

  wire [TAG_W-1:0] sreq_tag = sreq[0+:TAG_W];
  wire [SRUN_N_W-1:0] sreq_n = sreq[TAG_W+:SRUN_N_W];
  wire [SRING_ADDR_W-1:0] sreq_ring = sreq[TAG_W+SRUN_N_W+:SRING_ADDR_W];
  wire fp4_run = sreq_pop && fp4_tag_q[sreq_tag];
  wire [5:0] fp4_run_beats = {1'b0, sreq_n} + 6'd1;

  c_fp4_run_1_beats :
  cover property (fp4_run && fp4_run_beats == 6'd1);
  c_fp4_run_2_beats :
  cover property (fp4_run && fp4_run_beats == 6'd2);
  c_fp4_run_3_beats :
  cover property (fp4_run && fp4_run_beats == 6'd3);
  c_fp4_run_4_beats :
  cover property (fp4_run && fp4_run_beats == 6'd4);
  c_fp4_run_5_beats :
  cover property (fp4_run && fp4_run_beats == 6'd5);
  c_fp4_run_6_beats :
  cover property (fp4_run && fp4_run_beats == 6'd6);
  c_fp4_run_7_beats :
  cover property (fp4_run && fp4_run_beats == 6'd7);
  c_fp4_run_8_beats :
  cover property (fp4_run && fp4_run_beats == 6'd8);
  c_fp4_run_9_beats :
  cover property (fp4_run && fp4_run_beats == 6'd9);
  c_fp4_run_10_beats :
  cover property (fp4_run && fp4_run_beats == 6'd10);
  c_fp4_run_11_beats :
  cover property (fp4_run && fp4_run_beats == 6'd11);
  c_fp4_run_12_beats :
  cover property (fp4_run && fp4_run_beats == 6'd12);
  c_fp4_run_13_beats :
  cover property (fp4_run && fp4_run_beats == 6'd13);
  c_fp4_run_14_beats :
  cover property (fp4_run && fp4_run_beats == 6'd14);
  c_fp4_run_15_beats :
  cover property (fp4_run && fp4_run_beats == 6'd15);
  c_fp4_run_16_beats :
  cover property (fp4_run && fp4_run_beats == 6'd16);
  c_fp4_run_17_beats :
  cover property (fp4_run && fp4_run_beats == 6'd17);
  c_fp4_run_18_beats :
  cover property (fp4_run && fp4_run_beats == 6'd18);
  c_fp4_run_19_beats :
  cover property (fp4_run && fp4_run_beats == 6'd19);
  c_fp4_run_20_beats :
  cover property (fp4_run && fp4_run_beats == 6'd20);
  c_fp4_run_21_beats :
  cover property (fp4_run && fp4_run_beats == 6'd21);
  c_fp4_run_22_beats :
  cover property (fp4_run && fp4_run_beats == 6'd22);
  c_fp4_run_23_beats :
  cover property (fp4_run && fp4_run_beats == 6'd23);
  c_fp4_run_24_beats :
  cover property (fp4_run && fp4_run_beats == 6'd24);
  c_fp4_run_25_beats :
  cover property (fp4_run && fp4_run_beats == 6'd25);
  c_fp4_run_26_beats :
  cover property (fp4_run && fp4_run_beats == 6'd26);
  c_fp4_run_27_beats :
  cover property (fp4_run && fp4_run_beats == 6'd27);
  c_fp4_run_28_beats :
  cover property (fp4_run && fp4_run_beats == 6'd28);
  c_fp4_run_29_beats :
  cover property (fp4_run && fp4_run_beats == 6'd29);
  c_fp4_run_30_beats :
  cover property (fp4_run && fp4_run_beats == 6'd30);
  c_fp4_run_31_beats :
  cover property (fp4_run && fp4_run_beats == 6'd31);
  c_fp4_run_32_beats :
  cover property (fp4_run && fp4_run_beats == 6'd32);

  c_fp4_run_wraps_ring :
  cover property (fp4_run && ({1'b0, sreq_ring} + {4'd0, sreq_n}) >= 9'd256);
  // A burst cut at a 4 KB boundary with more of its run left
  c_fp4_run_split_4k :
  cover property (sburst_done && fp4_tag_q[sburst_tag] && sburst_split &&
                  sburst_addr[11:8] == 4'hF);

  // A prefetch read of a scale ring beside a return to another bank, and one held
  // back by a return to its own bank while the prefetch has room
  c_ring_read_beside_return :
  cover property (ring_read_beside != 2'b00);
  c_ring_read_held_by_return :
  cover property (ring_read_held != 2'b00);

  // LOGIT JOBS
  wire job_softcap = cmd_job[J_SOFTCAP_BIT];
  wire job_alibi = cmd_job[J_ALIBI_BIT];
  wire job_logit = job_take && (job_softcap || job_alibi);
  wire job_tree = cmd_job[J_TSIZE_LSB+:TSIZE_W] != '0;

  c_logit_softcap :
  cover property (job_logit && !job_alibi);
  c_logit_alibi :
  cover property (job_logit && !job_softcap);
  c_logit_both :
  cover property (job_logit && job_softcap && job_alibi);
  c_logit_decode :
  cover property (job_logit && job_type == JOB_DECODE);
  c_logit_prefill :
  cover property (job_logit && job_type == JOB_PREFILL && !job_tree);
  c_logit_partition :
  cover property (job_logit && job_type == JOB_PARTITION);
  c_logit_tree_alibi :
  cover property (job_logit && job_tree && job_alibi && job_rmode == RMODE_NONE);
  c_logit_tree_alibi_rope :
  cover property (job_logit && job_tree && job_alibi && job_rmode != RMODE_NONE);
  c_logit_rope :
  cover property (job_logit && job_rmode != RMODE_NONE);
  c_logit_fp4 :
  cover property (job_logit && job_dtype == DTYPE_FP4);

  // A reset while a logit job is in flight, kept as for RoPE jobs
  logic logit_job_open_q = 1'b0;
  always_ff @(posedge clk) begin
    if (!rst_n) logit_job_open_q <= 1'b0;
    else if (job_logit) logit_job_open_q <= 1'b1;
    else if (cmd_m_wvalid && mp_cmd_wready) logit_job_open_q <= 1'b0;
  end

  c_logit_reset_in_job :
  cover property (@(posedge clk) disable iff (1'b0) !rst_n && logit_job_open_q);

  // CAP AND SLOPES AS HH_DEQ WRITES THEM
  localparam FP32_EXP_LSB = 23;
  localparam FP32_EXP_W = 8;
  localparam [FP32_EXP_W-1:0] FP32_EXP_SPECIAL = 8'hFF;
  wire [FP32_EXP_W-1:0] cap_exp = logit_cap[FP32_EXP_LSB+:FP32_EXP_W];
  wire cap_fraction = logit_cap[FP32_EXP_LSB-1:0] != '0;

  c_logit_cap_zero :
  cover property (logit_cap_we && cap_exp == '0 && !cap_fraction);
  c_logit_cap_subnormal :
  cover property (logit_cap_we && cap_exp == '0 && cap_fraction);
  c_logit_cap_negative :
  cover property (logit_cap_we && logit_cap[FP32_W-1] && cap_exp != '0 &&
                  cap_exp != FP32_EXP_SPECIAL);
  c_logit_cap_nan :
  cover property (logit_cap_we && cap_exp == FP32_EXP_SPECIAL && cap_fraction);
  c_logit_cap_infinite :
  cover property (logit_cap_we && cap_exp == FP32_EXP_SPECIAL && !cap_fraction);

  logic slope_nonfinite;
  logic slope_zero;
  logic slope_subnormal;
  logic slope_largest;
  always_comb begin
    slope_nonfinite = 1'b0;
    slope_zero = 1'b0;
    slope_subnormal = 1'b0;
    slope_largest = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      logic [FP32_W-1:0] slope;
      slope = logit_slope[r*FP32_W+:FP32_W];
      if (logit_slope_we[r]) begin
        if (slope[FP32_EXP_LSB+:FP32_EXP_W] == FP32_EXP_SPECIAL) slope_nonfinite = 1'b1;
        if (slope[FP32_W-2:0] == '0) slope_zero = 1'b1;
        if (slope[FP32_EXP_LSB+:FP32_EXP_W] == '0 && slope[FP32_EXP_LSB-1:0] != '0)
          slope_subnormal = 1'b1;
        if (slope[FP32_W-2:0] == 31'h7F7F_FFFF) slope_largest = 1'b1;
      end
    end
  end

  c_logit_slope_nonfinite :
  cover property (slope_nonfinite);
  c_logit_slope_zero :
  cover property (slope_zero);
  c_logit_slope_subnormal :
  cover property (slope_subnormal);
  c_logit_slope_largest :
  cover property (slope_largest);
  // Slopes of a row group that come from two beats of the record
  c_logit_slopes_all_rows :
  cover property (logit_slope_we == '1);

  // QUERY POSITIONS NEAR BOTH ENDS
  localparam [POS_W-1:0] POS_TOP = {POS_W{1'b1}} - POS_W'(1024);
  logic qpos_top;
  logic qpos_zero;
  always_comb begin
    qpos_top  = 1'b0;
    qpos_zero = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (logit_qpos_we[r] && logit_qpos[r*POS_W+:POS_W] >= POS_TOP) qpos_top = 1'b1;
      if (logit_qpos_we[r] && logit_qpos[r*POS_W+:POS_W] == '0) qpos_zero = 1'b1;
    end
  end

  c_logit_qpos_top :
  cover property (qpos_top);
  c_logit_qpos_zero :
  cover property (qpos_zero);

  // BANKS OF HH_LOGIT
  // The settings and query positions of both banks as hh_deq writes them, and the
  // bank of the pass at hh_logit's input, counted from every START as hh_logit does.
  logic bank_logit_q[2];
  logic bank_alibi_q[2];
  logic [NUM_ROWS*POS_W-1:0] bank_qpos_q[2];
  logic logit_next_q;
  logic logit_bank_q;
  logic pass_logit_q;
  logic pass_alibi_q;
  logic last_logit_q;
  wire in_start = score_valid && score_kind == KIND_START;
  wire start_logit = bank_logit_q[logit_next_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_logit_q[0] <= 1'b0;
      bank_logit_q[1] <= 1'b0;
      bank_alibi_q[0] <= 1'b0;
      bank_alibi_q[1] <= 1'b0;
      logit_next_q <= 1'b0;
      logit_bank_q <= 1'b0;
      pass_logit_q <= 1'b0;
      pass_alibi_q <= 1'b0;
      last_logit_q <= 1'b0;
    end else begin
      if (logit_cfg_we) begin
        bank_logit_q[logit_cfg_bank] <= logit_cfg_softcap || logit_cfg_alibi;
        bank_alibi_q[logit_cfg_bank] <= logit_cfg_alibi;
      end
      if (in_start) begin
        logit_next_q <= !logit_next_q;
        logit_bank_q <= logit_next_q;
        pass_logit_q <= start_logit;
        pass_alibi_q <= bank_alibi_q[logit_next_q];
        last_logit_q <= pass_logit_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (logit_qpos_we[r])
        bank_qpos_q[logit_qpos_bank][r*POS_W+:POS_W] <= logit_qpos[r*POS_W+:POS_W];
    end
  end

  c_logit_pass_after_plain :
  cover property (in_start && start_logit && !pass_logit_q);
  c_plain_pass_after_logit :
  cover property (in_start && !start_logit && pass_logit_q);
  c_logit_pass_after_logit :
  cover property (in_start && start_logit && pass_logit_q);
  c_logit_bank_0 :
  cover property (in_start && start_logit && !logit_next_q);
  c_logit_bank_1 :
  cover property (in_start && start_logit && logit_next_q);
  // Three passes in a row that change kind twice, so both banks switch path
  c_logit_plain_logit :
  cover property (in_start && !start_logit && pass_logit_q && !last_logit_q);

  // KEY POSITIONS AND DISTANCES AT HH_LOGIT'S INPUT
  // A key whose position lies past its row's query position is attended only by a
  // tree row whose bitmap names a deeper node.
  wire  in_key = score_valid && score_kind == KIND_DATA && pass_logit_q;
  logic distance_far;
  logic distance_positive;
  always_comb begin
    distance_far = 1'b0;
    distance_positive = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      logic [POS_W:0] distance;
      distance = {1'b0, score_position} - {1'b0, bank_qpos_q[logit_bank_q][r*POS_W+:POS_W]};
      if (score_attend[r] && distance[POS_W] && distance[POS_W-1:0] <= POS_W'(1 << (POS_W - 1)))
        distance_far = 1'b1;
      if (score_attend[r] && !distance[POS_W] && distance[POS_W-1:0] != '0)
        distance_positive = 1'b1;
    end
  end

  c_logit_key_top :
  cover property (in_key && score_position >= POS_TOP);
  c_logit_key_zero :
  cover property (in_key && score_position == '0 && score_attend != '0);
  // Query positions are written for ALiBi passes alone
  c_logit_distance_far :
  cover property (in_key && pass_alibi_q && distance_far);
  c_logit_distance_positive :
  cover property (in_key && pass_alibi_q && distance_positive);

  // SCORES LEAVING HH_LOGIT
  logic out_saturated;
  always_comb begin
    out_saturated = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (logit_attend[r] && logit_s[r*FP32_W+:FP32_W-1] == 31'h7F7F_FFFF) out_saturated = 1'b1;
    end
  end

  // The pass at hh_logit's output, its bank counted from every START that leaves
  logic out_next_q;
  logic out_logit_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_next_q  <= 1'b0;
      out_logit_q <= 1'b0;
    end else if (logit_valid && logit_kind == KIND_START) begin
      out_next_q  <= !out_next_q;
      out_logit_q <= bank_logit_q[out_next_q];
    end
  end

  c_logit_score_saturated :
  cover property (logit_valid && logit_kind == KIND_DATA && out_logit_q && out_saturated);
  c_logit_row_flagged :
  cover property (logit_valid && logit_kind == KIND_DATA && (logit_qnonfinite & logit_attend) != '0
                  && (logit_attend & ~logit_qnonfinite) != '0);
  c_logit_flags_beside_key :
  cover property (logit_valid && logit_kind == KIND_DATA && logit_knonfinite &&
                  (logit_qnonfinite & logit_attend) != '0);

  // NON-FINITE KEY OVER A QUERY GROUP
  c_nonfinite_key_group :
  cover property (score_valid && score_kind == KIND_DATA && score_knonfinite && (&score_attend));

  // KEY OPERATIONS OF THE WEIGHT UNIT
  wire key_live = row_key && !row_merge && !row_hold && !row_empty;

  c_op_take :
  cover property (key_live && row_above);
  c_op_tail :
  cover property (key_live && row_tail && !row_drop);
  c_op_drop :
  cover property (key_live && row_drop);
  c_op_masked :
  cover property (row_key && !row_merge && !row_attend);

  // SCORE STEPS PAST BOTH LIMITS
  // The previous key's clipped difference is kept to pair consecutive keys.
  logic prev_high_q;
  logic prev_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_high_q <= 1'b0;
      prev_low_q  <= 1'b0;
    end else if (row_key && !row_merge) begin
      prev_high_q <= key_live && (row_diff == X_SAT_HIGH);
      prev_low_q  <= key_live && (row_diff == X_SAT_LOW);
    end
  end

  c_score_step_high_low :
  cover property (key_live && prev_high_q && row_diff == X_SAT_LOW);
  c_score_step_low_high :
  cover property (key_live && prev_low_q && row_diff == X_SAT_HIGH);

  // OUT OF POOL WITH THE K OR V PORT FULL
  c_out_of_pool_32_outstanding :
  cover property (bt_fault_valid && bt_fault_code == ERR_BT_OUT_OF_POOL &&
                  (kvf_outst_k == 6'd32 || kvf_outst_v == 6'd32));

  // COMPLETION RING FULL
  c_completion_ring_full :
  cover property (cmpl_ring_on && cmpl_issue_ready && !cmpl_issue_room);

  // COMPLETION CODES
  wire cmpl_write = cmd_m_wvalid && mp_cmd_wready;
  wire [CODE_W-1:0] cmpl_code = cmd_m_wdata[C_CODE_LSB+:CODE_W];
  wire [SUBCODE_W-1:0] cmpl_subcode = cmd_m_wdata[C_SUBCODE_LSB+:SUBCODE_W];
  wire cmpl_malformed = cmpl_write && (cmpl_code == ERR_DESC_MALFORMED);

  c_code_none :
  cover property (cmpl_write && cmpl_code == ERR_NONE);
  c_code_desc_malformed :
  cover property (cmpl_write && cmpl_code == ERR_DESC_MALFORMED);
  c_code_desc_read :
  cover property (cmpl_write && cmpl_code == ERR_DESC_READ);
  c_code_bt_out_of_pool :
  cover property (cmpl_write && cmpl_code == ERR_BT_OUT_OF_POOL);
  c_code_bt_read :
  cover property (cmpl_write && cmpl_code == ERR_BT_READ);
  c_code_k_read :
  cover property (cmpl_write && cmpl_code == ERR_K_READ);
  c_code_v_read :
  cover property (cmpl_write && cmpl_code == ERR_V_READ);
  c_code_q_read :
  cover property (cmpl_write && cmpl_code == ERR_Q_READ);
  c_code_ps_read :
  cover property (cmpl_write && cmpl_code == ERR_PS_READ);
  c_code_out_write :
  cover property (cmpl_write && cmpl_code == ERR_OUT_WRITE);
  c_code_watchdog :
  cover property (cmpl_write && cmpl_code == ERR_WATCHDOG);
  c_code_mask_read :
  cover property (cmpl_write && cmpl_code == ERR_MASK_READ);
  c_code_rope_read :
  cover property (cmpl_write && cmpl_code == ERR_ROPE_READ);
  c_code_logit_read :
  cover property (cmpl_write && cmpl_code == ERR_LOGIT_READ);

  // MALFORMED-DESCRIPTOR SUB-CODES
  c_subcode_opcode :
  cover property (cmpl_malformed && cmpl_subcode == MAL_OPCODE);
  c_subcode_dtype :
  cover property (cmpl_malformed && cmpl_subcode == MAL_DTYPE);
  c_subcode_scale_mode :
  cover property (cmpl_malformed && cmpl_subcode == MAL_SCALE_MODE);
  c_subcode_head_dim :
  cover property (cmpl_malformed && cmpl_subcode == MAL_HEAD_DIM);
  c_subcode_page_size :
  cover property (cmpl_malformed && cmpl_subcode == MAL_PAGE_SIZE);
  c_subcode_group :
  cover property (cmpl_malformed && cmpl_subcode == MAL_GROUP);
  c_subcode_tokens :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TOKENS);
  c_subcode_kv_heads :
  cover property (cmpl_malformed && cmpl_subcode == MAL_KV_HEADS);
  c_subcode_length :
  cover property (cmpl_malformed && cmpl_subcode == MAL_LENGTH);
  c_subcode_position :
  cover property (cmpl_malformed && cmpl_subcode == MAL_POSITION);
  c_subcode_partition :
  cover property (cmpl_malformed && cmpl_subcode == MAL_PARTITION);
  c_subcode_align :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ALIGN);
  c_subcode_addr_range :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ADDR_RANGE);
  c_subcode_slice_stride :
  cover property (cmpl_malformed && cmpl_subcode == MAL_SLICE_STRIDE);
  c_subcode_scale_stride :
  cover property (cmpl_malformed && cmpl_subcode == MAL_SCALE_STRIDE);
  c_subcode_reserved :
  cover property (cmpl_malformed && cmpl_subcode == MAL_RESERVED);
  c_subcode_tree_size :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_SIZE);
  c_subcode_tree_job :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_JOB);
  c_subcode_tree_length :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_LENGTH);
  c_subcode_tree_position :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_POSITION);
  c_subcode_tree_window :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_WINDOW);
  c_subcode_tree_range :
  cover property (cmpl_malformed && cmpl_subcode == MAL_TREE_RANGE);
  c_subcode_rope_mode :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ROPE_MODE);
  c_subcode_rope_dim :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ROPE_DIM);
  c_subcode_rope_job :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ROPE_JOB);
  c_subcode_rope_range :
  cover property (cmpl_malformed && cmpl_subcode == MAL_ROPE_RANGE);
  c_subcode_logit_job :
  cover property (cmpl_malformed && cmpl_subcode == MAL_LOGIT_JOB);
  c_subcode_logit_range :
  cover property (cmpl_malformed && cmpl_subcode == MAL_LOGIT_RANGE);

endmodule

bind hh_top hh_cover_chk #(
    .NUM_ROWS (NUM_ROWS),
    .DOT_WIDTH(DOT_WIDTH)
) u_cover_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cmd_job_valid(cmd_job_valid),
    .seq_job_ready(seq_job_ready),
    .cmd_job(cmd_job),
    .seq_wgt_rec_valid(seq_wgt_rec_valid),
    .wgt_rec_pop(wgt_rec_pop),
    .seq_wgt_rec(seq_wgt_rec),
    .score_valid(score_valid),
    .score_kind(score_kind),
    .score_attend(score_attend),
    .score_knonfinite(score_knonfinite),
    .bt_fault_valid(bt_fault_valid),
    .bt_fault_code(bt_fault_code),
    .kvf_outst_k(kvf_outst_k),
    .kvf_outst_v(kvf_outst_v),
    .cmd_m_wvalid(cmd_m_wvalid),
    .mp_cmd_wready(mp_cmd_wready),
    .cmd_m_wdata(cmd_m_wdata),
    .cmpl_ring_on(u_cmd.u_cmpl.ring_on),
    .cmpl_issue_ready(u_cmd.u_cmpl.issue_ready),
    .cmpl_issue_room(u_cmd.u_cmpl.issue_room),
    .row_key(u_wgt.g_row[0].u_row.key_s4),
    .row_merge(u_wgt.g_row[0].u_row.merge_s4),
    .row_empty(u_wgt.g_row[0].u_row.a_empty_s4),
    .row_hold(u_wgt.g_row[0].u_row.hold_now),
    .row_attend(u_wgt.g_row[0].u_row.attend_s4),
    .row_diff(u_wgt.g_row[0].u_row.diff_fix_s4),
    .row_above(u_wgt.g_row[0].u_row.x_above),
    .row_tail(u_wgt.g_row[0].u_row.x_tail),
    .row_drop(u_wgt.g_row[0].u_row.x_drop),
    .score_tree(u_score.score_tree_q),
    .score_rows(u_score.score_rows_q),
    .tree_base_attend(u_score.score_base_attend),
    .tree_valid_s1(u_score.u_tree.tree_valid_s1),
    .tree_pass_s1(u_score.u_tree.tree_pass_s1),
    .tree_prefix_s1(u_score.u_tree.tree_prefix_s1),
    .tree_bit(u_score.u_tree.tree_bit),
    .score_start(u_score.score_in_start),
    .score_key_data(u_score.score_in_data),
    .score_key_pos(u_score.deq_k_pos),
    .score_rec_lo(u_score.seq_score_rec[R_LO_LSB+:NUM_ROWS*POS_W]),
    .score_lo(u_score.score_lo_q),
    .score_hi(u_score.score_hi_q),
    .score_prefix(u_score.score_prefix_q),
    .score_bitmap(u_score.score_row_bitmap),
    .tree_beat_valid(u_deq.u_tree.tree_beat_valid),
    .tree_beat_keep(u_deq.u_tree.tree_beat_keep),
    .tree_beat_hit(u_deq.u_tree.tree_hit),
    .tree_beat_lane(u_deq.u_tree.tree_lane),
    .tree_beat_below(u_deq.u_tree.tree_beat_below),
    .rope_cfg_we(deq_rope_cfg_we),
    .rope_cfg_bank(deq_rope_cfg_bank),
    .rope_cfg_mode(deq_rope_cfg_mode),
    .rope_cfg_dim(deq_rope_cfg_dim),
    .rope_cfg_hd(deq_rope_cfg_hd),
    .rope_cfg_kfirst(deq_rope_cfg_kfirst),
    .rope_cfg_tree(deq_rope_cfg_tree),
    .rope_cfg_prefix(deq_rope_cfg_prefix),
    .rope_f_we(deq_rope_f_we),
    .rope_f_bank(deq_rope_f_bank),
    .rope_f_data(deq_rope_f_data),
    .rope_in_valid(deq_k_valid),
    .rope_in_kind(deq_k_kind),
    .rope_in_pos(deq_k_pos),
    .rope_in_chunk(deq_k_chunk),
    .rope_in_elem(deq_k_elem),
    .rope_in_nonfinite(deq_k_nonfinite),
    .rope_bank_long(u_rope.u_path.bank_long),
    .rope_start(u_rope.u_path.path_start),
    .rope_take(u_rope.u_path.path_take),
    .rope_bank(u_rope.u_path.path_bank),
    .rope_next(u_rope.u_path.path_next),
    .rope_step(u_rope.g_lane[0].u_lane.u_phase.key_en),
    .rope_delta(u_rope.g_lane[0].u_lane.u_phase.key_delta),
    .rope_acc(u_rope.g_lane[0].u_lane.u_phase.u_step.a),
    .rope_acc_next(u_rope.g_lane[0].u_lane.u_phase.u_step.sum),
    .gate_start(u_kvf.u_gate.start_go),
    .gate_key(u_kvf.u_gate.key_go),
    .gate_layout(u_kvf.u_gate.layout_q),
    .gate_token(u_kvf.u_gate.token),
    .k_chunk_valid_s1(u_deq.deq_k_valid_s1),
    .k_chunk_kind_s1(u_deq.deq_k_kind_s1),
    .k_chunk_valid_s2(u_deq.deq_k_valid_s2),
    .k_chunk_kind_s2(u_deq.deq_k_kind_s2),
    .v_chunk_valid_s1(u_deq.deq_v_valid_s1),
    .v_chunk_valid_s2(u_deq.deq_v_valid_s2),
    .k_fp4_s1(u_deq.u_k_chunk.fp4_s1),
    .k_bfmt_s1(u_deq.u_k_chunk.bfmt_s1),
    .k_narrow_s1(u_deq.u_k_chunk.narrow_s1),
    .k_bscale_s1(u_deq.u_k_chunk.bscale_s1),
    .k_group_nan(u_deq.u_k_chunk.group_nan),
    .k_fp4_s2(u_deq.u_k_chunk.fp4_s2),
    .k_fold_over(u_deq.u_k_chunk.fold_over),
    .v_fp4_s1(u_deq.u_v_chunk.fp4_s1),
    .v_bfmt_s1(u_deq.u_v_chunk.bfmt_s1),
    .v_narrow_s1(u_deq.u_v_chunk.narrow_s1),
    .v_bscale_s1(u_deq.u_v_chunk.bscale_s1),
    .v_group_nan(u_deq.u_v_chunk.group_nan),
    .v_fp4_s2(u_deq.u_v_chunk.fp4_s2),
    .v_fold_over(u_deq.u_v_chunk.fold_over),
    .sreq_pop(u_kvf.u_scale.sreq_pop),
    .sreq(u_kvf.u_scale.sreq),
    .sburst_done(u_kvf.u_scale.ar_done),
    .sburst_split(u_kvf.u_scale.split),
    .sburst_addr(u_kvf.u_scale.addr_q),
    .sburst_tag(u_kvf.u_scale.tag_q),
    .ring_read_beside(u_kvf.u_scale_chk.read_beside),
    .ring_read_held(u_kvf.u_scale_chk.read_held),
    .logit_cfg_we(deq_logit_cfg_we),
    .logit_cfg_bank(deq_logit_cfg_bank),
    .logit_cfg_softcap(deq_logit_cfg_softcap),
    .logit_cfg_alibi(deq_logit_cfg_alibi),
    .logit_cap_we(deq_logit_cap_we),
    .logit_cap(deq_logit_cap),
    .logit_slope_we(deq_logit_slope_we),
    .logit_slope(deq_logit_slope),
    .logit_qpos_we(deq_logit_qpos_we),
    .logit_qpos_bank(deq_logit_qpos_bank),
    .logit_qpos(deq_logit_qpos),
    .score_position(score_position),
    .logit_valid(logit_valid),
    .logit_kind(logit_kind),
    .logit_s(logit_s),
    .logit_attend(logit_attend),
    .logit_qnonfinite(logit_qnonfinite),
    .logit_knonfinite(logit_knonfinite)
);
