// Two-stage descriptor check and decode.
module hh_cmd_parse #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,

    regs_page_stride,
    regs_scale_stride,
    regs_mask_base,
    regs_rope_base,
    regs_logit_base,

    fetch_valid,
    parse_ready,
    fetch_desc,
    fetch_rderr,
    fetch_index,

    parse_valid,
    jobs_ready,
    parse_job,
    parse_fence,
    parse_code,
    parse_subcode,
    parse_user_tag,
    parse_index,
    parse_busy
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"
  `include "hh_stream.vh"

  localparam OPCODE_W = D_OPCODE_W;
  localparam KVSUM_W = 8;
  localparam SHIFT_W = 4;
  localparam [KVSUM_W-1:0] MAX_KV_HEADS = 64;
  localparam [GROUP_W-1:0] MAX_GROUP = 8;
  localparam [D_KVHEADS_W-1:0] MAX_JOB_HEADS = 64;
  localparam [1:0] CODE_UNUSED = 2'd3;  // the free value of every 2-bit code
  localparam [SHIFT_W-1:0] PS_LOG2_MIN = 4;  // 16 tokens
  localparam [SHIFT_W-1:0] D_LOG2_MIN = 6;  // 64 elements
  localparam [SHIFT_W-1:0] SCALE_LOG2 = 2;  // one FP32 scale
  localparam [SHIFT_W-1:0] MX_BLOCK_LOG2 = 5;  // 32 elements per block-scale byte
  localparam [D_TSIZE_W-1:0] MAX_TREE = TREE_MAX;
  localparam [POS_W-1:0] TREE_WINDOW_MAX = TREE_MAX;  // windows 1 to 64 could cut a tree key
  localparam integer NUM_CHECKS = {{(32 - SUBCODE_W) {1'b0}}, MAL_LOGIT_RANGE};

  input clk;
  input rst_n;

  input [31:0] regs_page_stride;
  input [31:0] regs_scale_stride;
  input [ADDR_W-1:0] regs_mask_base;
  input [ADDR_W-1:0] regs_rope_base;
  input [ADDR_W-1:0] regs_logit_base;

  input fetch_valid;
  output parse_ready;
  input [DESC_W-1:0] fetch_desc;
  input fetch_rderr;
  input [RING_IDX_W-1:0] fetch_index;

  output parse_valid;
  input jobs_ready;
  output [JOB_W-1:0] parse_job;
  output parse_fence;
  output [CODE_W-1:0] parse_code;
  output [SUBCODE_W-1:0] parse_subcode;
  output [D_USER_TAG_W-1:0] parse_user_tag;
  output [RING_IDX_W-1:0] parse_index;
  output parse_busy;

  // FIELDS
  wire [DESC_W-1:0] d = fetch_desc;

  wire [OPCODE_W-1:0] opcode = d[D_OPCODE_LSB+:OPCODE_W];
  wire [DTYPE_W-1:0] dtype = d[D_DTYPE_LSB+:DTYPE_W];
  wire [SMODE_W-1:0] smode = d[D_SMODE_LSB+:SMODE_W];
  wire [HD_W-1:0] head_dim = d[D_HD_LSB+:HD_W];
  wire [PS_W-1:0] page_size = d[D_PS_LSB+:PS_W];
  wire fence = d[D_FENCE_BIT];
  wire [BFMT_W-1:0] block_fmt = d[D_BFMT_LSB+:D_BFMT_W];
  wire [GROUP_W-1:0] group = d[D_GROUP_LSB+:GROUP_W];
  wire [TOKENS_W-1:0] tokens = d[D_TOKENS_LSB+:TOKENS_W];
  wire [D_KVHEADS_W-1:0] kv_heads = d[D_KVHEADS_LSB+:D_KVHEADS_W];
  wire [POS_W-1:0] length = d[D_LEN_LSB+:POS_W];
  wire [POS_W-1:0] qpos = d[D_QPOS_LSB+:POS_W];
  wire [POS_W-1:0] window = d[D_WINDOW_LSB+:POS_W];
  wire [PART_W-1:0] part_pages = d[D_PART_PAGES_LSB+:PART_W];
  wire [PART_W-1:0] part_count = d[D_PART_COUNT_LSB+:PART_W];
  wire [PART_W-1:0] part_first = d[D_PART_FIRST_LSB+:PART_W];
  wire [D_USER_TAG_W-1:0] user_tag = d[D_USER_TAG_LSB+:D_USER_TAG_W];
  wire [FP32_W-1:0] sm_scale = d[D_SMSCALE_LSB+:FP32_W];
  wire [KVH_W-1:0] kv_first = d[D_KVFIRST_LSB+:KVH_W];
  wire [D_TSIZE_W-1:0] tree_size = d[D_TSIZE_LSB+:D_TSIZE_W];
  wire [D_TINDEX_W-1:0] tree_index = d[D_TINDEX_LSB+:D_TINDEX_W];
  wire [RMODE_W-1:0] rope_mode = d[D_ROPE_MODE_LSB+:D_ROPE_MODE_W];
  wire [RDIM_W-1:0] rope_dim = d[D_ROPE_DIM_LSB+:D_ROPE_DIM_W];
  wire [D_ROPE_INDEX_W-1:0] rope_index = d[D_ROPE_INDEX_LSB+:D_ROPE_INDEX_W];
  wire softcap = d[D_SOFTCAP_BIT];
  wire alibi = d[D_ALIBI_BIT];
  wire [D_LOGIT_INDEX_W-1:0] logit_index = d[D_LOGIT_INDEX_LSB+:D_LOGIT_INDEX_W];
  wire [D_ADDR_FIELD_W-1:0] bt_addr = d[D_BT_ADDR_LSB+:D_ADDR_FIELD_W];
  wire [D_ADDR_FIELD_W-1:0] q_addr = d[D_Q_ADDR_LSB+:D_ADDR_FIELD_W];
  wire [D_ADDR_FIELD_W-1:0] out_addr = d[D_OUT_ADDR_LSB+:D_ADDR_FIELD_W];
  wire [D_ADDR_FIELD_W-1:0] aux_addr = d[D_AUX_ADDR_LSB+:D_ADDR_FIELD_W];

  wire is_decode = (opcode == {1'b0, JOB_DECODE});
  wire is_prefill = (opcode == {1'b0, JOB_PREFILL});
  wire is_partition = (opcode == {1'b0, JOB_PARTITION});
  wire is_merge = (opcode == {1'b0, JOB_MERGE});
  wire tree_set = (tree_size != {D_TSIZE_W{1'b0}});
  wire is_tree = (is_prefill || is_partition) && tree_set;
  wire rope_set = (rope_mode != RMODE_NONE);
  wire is_rope = (is_decode || is_prefill || is_partition) && rope_set;
  wire logit_set = softcap || alibi;
  wire is_logit = (is_decode || is_prefill || is_partition) && logit_set;
  wire is_fp4 = !is_merge && (dtype == DTYPE_FP4);
  wire is_nv = (block_fmt == BFMT_NV);
  wire bfmt_known = (block_fmt == BFMT_MX) || is_nv;

  // STAGE 1 CHECKS
  reg [TOKENS_W-1:0] max_tokens;
  always @(*) begin
    case (group)
      4'd1:    max_tokens = 4'd8;
      4'd2:    max_tokens = 4'd4;
      4'd3:    max_tokens = 4'd2;
      4'd4:    max_tokens = 4'd2;
      default: max_tokens = 4'd1;
    endcase
  end

  wire [KVSUM_W-1:0] kv_sum = {1'b0, kv_heads} + {2'b00, kv_first};
  wire [PART_W:0] part_end = {1'b0, part_first} + {1'b0, part_count};

  wire bad_opcode = !(is_decode || is_prefill || is_partition || is_merge);
  wire bad_dtype = is_fp4 && !bfmt_known;
  wire bad_smode = !is_merge && ((smode == CODE_UNUSED) ||
      ((dtype == DTYPE_BF16) ? (smode != SMODE_NONE) :
      ((dtype == DTYPE_FP4) ? (smode == SMODE_TOKEN) : (smode == SMODE_NONE))));
  wire bad_head_dim = (head_dim == CODE_UNUSED);
  wire bad_page_size = !is_merge && (page_size == CODE_UNUSED);
  wire bad_group = (group == {GROUP_W{1'b0}}) || (group > MAX_GROUP);
  wire bad_tokens = (tokens == {TOKENS_W{1'b0}}) || (tokens > max_tokens) ||
      ((is_decode || (is_partition && !tree_set)) && (tokens != 4'd1));
  wire bad_kv_heads = (kv_heads == {D_KVHEADS_W{1'b0}}) || (kv_heads > MAX_JOB_HEADS) ||
      (!is_merge && (kv_sum > MAX_KV_HEADS));
  wire bad_length = is_prefill && (length == {POS_W{1'b0}});
  wire qpos_set = (qpos != {POS_W{1'b0}});
  wire part_any = (part_pages != {PART_W{1'b0}}) || (part_count != {PART_W{1'b0}}) ||
      (part_first != {PART_W{1'b0}});
  wire part_over = part_end[PART_W] && (part_end[PART_W-1:0] != {PART_W{1'b0}});
  wire bad_partition = (is_decode || is_prefill) ? part_any :
      ((!is_merge && (part_pages == {PART_W{1'b0}})) || (part_count == {PART_W{1'b0}}) ||
      part_over);

  wire aux_used = is_merge || (smode == SMODE_HEAD);
  wire bad_align = (!is_merge && (bt_addr[ALIGN_BT-1:0] != {ALIGN_BT{1'b0}})) ||
      (aux_used && (aux_addr[ALIGN_AUX-1:0] != {ALIGN_AUX{1'b0}})) ||
      (!is_merge && (q_addr[ALIGN_ROWS-1:0] != {ALIGN_ROWS{1'b0}})) ||
      (is_partition ? (out_addr[ALIGN_AUX-1:0] != {ALIGN_AUX{1'b0}}) :
      (out_addr[ALIGN_ROWS-1:0] != {ALIGN_ROWS{1'b0}}));
  wire bad_range = (!is_merge && ((bt_addr[D_ADDR_FIELD_W-1:ADDR_W] != 16'd0) ||
      (q_addr[D_ADDR_FIELD_W-1:ADDR_W] != 16'd0))) ||
      (out_addr[D_ADDR_FIELD_W-1:ADDR_W] != 16'd0) ||
      (aux_used && (aux_addr[D_ADDR_FIELD_W-1:ADDR_W] != 16'd0));
  wire bad_reserved = (d[D_RSVD0_LSB+:D_RSVD0_W] != {D_RSVD0_W{1'b0}}) || d[D_RSVD0B_BIT] ||
      (d[D_RSVD1_LSB+:D_RSVD1_W] != {D_RSVD1_W{1'b0}}) || d[D_RSVD7B_BIT];

  // TREE CHECKS
  // The record address carries into bit 48 exactly when the record ends past
  // 2^48, because records are 512-byte aligned.
  wire [ADDR_W:0] tree_rec = {1'b0, regs_mask_base} +
      {{(ADDR_W + 1 - D_TINDEX_W - MASK_REC_LOG2) {1'b0}}, tree_index, {MASK_REC_LOG2{1'b0}}};
  wire [POS_W:0] tree_end = {1'b0, qpos} + {{(POS_W + 1 - D_TSIZE_W) {1'b0}}, tree_size};
  wire bad_tree_size = (tree_size > MAX_TREE);
  wire bad_tree_job = tree_set && (is_decode || is_merge);
  wire bad_tree_length = is_tree && ({{(POS_W - D_TSIZE_W) {1'b0}}, tree_size} > length);
  wire bad_tree_window = is_tree && (window != {POS_W{1'b0}}) && (window <= TREE_WINDOW_MAX);
  wire bad_tree_range = is_tree && tree_rec[ADDR_W];

  // ROPE CHECKS
  // As for tree records, the 1 KB record ends past 2^48 exactly when its
  // address carries into bit 48.
  wire [ADDR_W:0] rope_rec = {1'b0, regs_rope_base} + {
    {(ADDR_W + 1 - D_ROPE_INDEX_W - ROPE_REC_LOG2) {1'b0}}, rope_index, {ROPE_REC_LOG2{1'b0}}
  };
  wire bad_rope_mode = (rope_mode == CODE_UNUSED);
  wire bad_rope_dim = is_rope && (rope_dim == CODE_UNUSED);
  wire bad_rope_job = is_merge && rope_set;
  wire bad_rope_range = is_rope && rope_rec[ADDR_W];

  // LOGIT CHECKS
  // The 4 KB record ends past 2^48 exactly when its address carries into bit 48.
  wire [ADDR_W:0] logit_rec = {1'b0, regs_logit_base} + {
    {(ADDR_W + 1 - D_LOGIT_INDEX_W - LOGIT_REC_LOG2) {1'b0}}, logit_index, {LOGIT_REC_LOG2{1'b0}}
  };
  wire bad_logit_job = is_merge && logit_set;
  wire bad_logit_range = is_logit && logit_rec[ADDR_W];

  // Slice bytes are (first + heads) << (log2 PS + log2 d + log2 element bytes), and
  // scale bytes (first + heads) << (log2 PS + log2 scale bytes per token).
  wire [SHIFT_W-1:0] ps_log2 = {2'b00, page_size} + PS_LOG2_MIN;
  wire [SHIFT_W-1:0] d_log2 = {2'b00, head_dim} + D_LOG2_MIN;
  wire [SHIFT_W-1:0] slice_shift = ps_log2 + d_log2 + {3'b000, dtype == DTYPE_BF16} -
      {3'b000, is_fp4};
  wire [SHIFT_W-1:0] block_log2 = d_log2 - MX_BLOCK_LOG2 + {3'b000, is_nv};
  wire [SHIFT_W-1:0] scale_shift = ps_log2 + (is_fp4 ? block_log2 : SCALE_LOG2);

  wire [POS_W:0] qpos_end = {1'b0, qpos} + {{(POS_W - TOKENS_W + 1) {1'b0}}, tokens};
  wire [POS_W-1:0] last_pos = (length == {POS_W{1'b0}}) ? {POS_W{1'b0}} : length - 1'b1;
  wire [POS_W-1:0] job_qpos = (is_prefill || is_tree) ? qpos :
      (is_merge ? {POS_W{1'b0}} : last_pos);

  // REGION ENDS
  // Every region must end below 2^48. Stage 1 forms the room above each base and
  // stage 2 the lengths.
  wire [ADDR_W:0] room_bt = {1'b1, {ADDR_W{1'b0}}} - {1'b0, bt_addr[ADDR_W-1:0]};
  wire [ADDR_W:0] room_q = {1'b1, {ADDR_W{1'b0}}} - {1'b0, q_addr[ADDR_W-1:0]};
  wire [ADDR_W:0] room_out = {1'b1, {ADDR_W{1'b0}}} - {1'b0, out_addr[ADDR_W-1:0]};
  wire [ADDR_W:0] room_aux = {1'b1, {ADDR_W{1'b0}}} - {1'b0, aux_addr[ADDR_W-1:0]};
  wire [POS_W:0] length_up = {1'b0, length} + ({{POS_W{1'b0}}, 1'b1} << ps_log2) - 1'b1;
  wire [POS_W:0] bt_entries = length_up >> ps_log2;
  wire [7:0] rows_per_head = tokens * group;
  wire [14:0] rows_all = rows_per_head * kv_heads;
  // Both products feed one carry-save tree, which is faster than adding them first.
  wire [23:0] ps_records = part_first * kv_heads + part_count * kv_heads;  // of 8 rows each

  // STAGE 1 REGISTERS
  reg valid_s1;
  reg rderr_s1;
  reg [RING_IDX_W-1:0] index_s1;
  reg [D_USER_TAG_W-1:0] user_tag_s1;
  reg fence_s1;
  reg pos_end_s1;  // QPOS + TOKENS checked against LENGTH
  reg is_merge_s1;
  reg scale_run_s1;  // per-token or block scales
  reg [POS_W-1:0] length_s1;
  reg [POS_W:0] qpos_end_s1;
  reg qpos_set_s1;
  reg [KVSUM_W-1:0] kv_sum_s1;
  reg [SHIFT_W-1:0] slice_shift_s1;
  reg [SHIFT_W-1:0] scale_shift_s1;
  reg [8:0] early_s1;  // checks OPCODE to LENGTH in order
  reg bad_partition_s1;
  reg bad_align_s1;
  reg bad_range_s1;
  reg bad_reserved_s1;
  reg is_tree_s1;
  reg [POS_W:0] tree_end_s1;
  reg [4:0] tree_s1;  // checks TREE_SIZE to TREE_RANGE, position left out
  reg [3:0] rope_s1;  // checks ROPE_MODE to ROPE_RANGE in order
  reg [1:0] logit_s1;  // checks LOGIT_JOB and LOGIT_RANGE
  reg [JOB_W-1:0] job_s1;
  reg is_partition_s1;
  reg aux_used_s1;
  reg [ADDR_W:0] room_bt_s1;
  reg [ADDR_W:0] room_q_s1;
  reg [ADDR_W:0] room_out_s1;
  reg [ADDR_W:0] room_aux_s1;
  reg [POS_W:0] bt_entries_s1;
  reg [14:0] rows_all_s1;
  reg [23:0] ps_records_s1;
  reg [SHIFT_W-1:0] d_log2_s1;

  wire advance = !parse_valid || jobs_ready;
  assign parse_ready = advance;

  // Job record without the tag
  wire [JOB_W-1:0] job_fields;
  assign job_fields[J_TAG_LSB+:TAG_W] = {TAG_W{1'b0}};
  assign job_fields[J_REJECT_BIT] = 1'b0;
  assign job_fields[J_TYPE_LSB+:JOB_TYPE_W] = opcode[JOB_TYPE_W-1:0];
  assign job_fields[J_DTYPE_LSB+:DTYPE_W] = dtype;
  assign job_fields[J_SMODE_LSB+:SMODE_W] = smode;
  assign job_fields[J_HD_LSB+:HD_W] = head_dim;
  assign job_fields[J_PS_LSB+:PS_W] = page_size;
  assign job_fields[J_GROUP_LSB+:GROUP_W] = group;
  assign job_fields[J_TOKENS_LSB+:TOKENS_W] = tokens;
  assign job_fields[J_KVHEADS_LSB+:J_KVHEADS_W] = kv_heads;
  assign job_fields[J_KVFIRST_LSB+:KVH_W] = kv_first;
  assign job_fields[J_LEN_LSB+:POS_W] = length;
  assign job_fields[J_QPOS_LSB+:POS_W] = job_qpos;
  assign job_fields[J_WINDOW_LSB+:POS_W] = window;
  assign job_fields[J_PART_PAGES_LSB+:PART_W] = part_pages;
  assign job_fields[J_PART_COUNT_LSB+:PART_W] = part_count;
  assign job_fields[J_PART_FIRST_LSB+:PART_W] = part_first;
  assign job_fields[J_SMSCALE_LSB+:FP32_W] = sm_scale;
  assign job_fields[J_BT_ADDR_LSB+:ADDR_W] = bt_addr[ADDR_W-1:0];
  assign job_fields[J_Q_ADDR_LSB+:ADDR_W] = q_addr[ADDR_W-1:0];
  assign job_fields[J_OUT_ADDR_LSB+:ADDR_W] = out_addr[ADDR_W-1:0];
  assign job_fields[J_AUX_ADDR_LSB+:ADDR_W] = aux_addr[ADDR_W-1:0];
  assign job_fields[J_TSIZE_LSB+:TSIZE_W] = is_tree ? tree_size : {TSIZE_W{1'b0}};
  assign job_fields[J_MADDR_LSB+:ADDR_W] = is_tree ? tree_rec[ADDR_W-1:0] : {ADDR_W{1'b0}};
  assign job_fields[J_RMODE_LSB+:RMODE_W] = is_rope ? rope_mode : RMODE_NONE;
  assign job_fields[J_RDIM_LSB+:RDIM_W] = is_rope ? rope_dim : RDIM_FULL;
  assign job_fields[J_RADDR_LSB+:ADDR_W] = is_rope ? rope_rec[ADDR_W-1:0] : {ADDR_W{1'b0}};
  assign job_fields[J_BFMT_LSB+:BFMT_W] = is_fp4 ? block_fmt : BFMT_MX;
  assign job_fields[J_SOFTCAP_BIT] = is_logit && softcap;
  assign job_fields[J_ALIBI_BIT] = is_logit && alibi;
  assign job_fields[J_LADDR_LSB+:ADDR_W] = is_logit ? logit_rec[ADDR_W-1:0] : {ADDR_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= fetch_valid;
    end
  end

  always @(posedge clk) begin
    if (advance && fetch_valid) begin
      rderr_s1 <= fetch_rderr;
      index_s1 <= fetch_index;
      user_tag_s1 <= user_tag;
      fence_s1 <= fence || is_merge;
      pos_end_s1 <= is_prefill || is_tree;
      is_merge_s1 <= is_merge;
      scale_run_s1 <= (smode == SMODE_TOKEN) || is_fp4;
      length_s1 <= length;
      qpos_end_s1 <= qpos_end;
      qpos_set_s1 <= qpos_set && !is_merge;
      kv_sum_s1 <= kv_sum;
      slice_shift_s1 <= slice_shift;
      scale_shift_s1 <= scale_shift;
      early_s1 <= {
        bad_length,
        bad_kv_heads,
        bad_tokens,
        bad_group,
        bad_page_size,
        bad_head_dim,
        bad_smode,
        bad_dtype,
        bad_opcode
      };
      bad_partition_s1 <= bad_partition;
      bad_align_s1 <= bad_align;
      bad_range_s1 <= bad_range;
      is_partition_s1 <= is_partition;
      aux_used_s1 <= aux_used;
      room_bt_s1 <= room_bt;
      room_q_s1 <= room_q;
      room_out_s1 <= room_out;
      room_aux_s1 <= room_aux;
      bt_entries_s1 <= bt_entries;
      rows_all_s1 <= rows_all;
      ps_records_s1 <= ps_records;
      d_log2_s1 <= d_log2;
      bad_reserved_s1 <= bad_reserved;
      is_tree_s1 <= is_tree;
      tree_end_s1 <= tree_end;
      tree_s1 <= {bad_tree_range, bad_tree_window, bad_tree_length, bad_tree_job, bad_tree_size};
      rope_s1 <= {bad_rope_range, bad_rope_job, bad_rope_dim, bad_rope_mode};
      logit_s1 <= {bad_logit_range, bad_logit_job};
      job_s1 <= job_fields;
    end
  end

  // STAGE 2 CHECKS
  // Eight partial-state records take 2^8 + 2^(5 + log2 d) bytes, and a row of data 2 d bytes.
  localparam [SHIFT_W-1:0] REC_LOG2 = 5;
  localparam [ADDR_W:0] AUX_TABLE_BYTES = 512;  // 64 heads of K and V scales

  wire [ADDR_W:0] bt_span = {{(ADDR_W - POS_W - 2) {1'b0}}, bt_entries_s1, 2'b00};
  wire [ADDR_W:0] rows_span = {{(ADDR_W - 14) {1'b0}}, rows_all_s1} << (d_log2_s1 + 1'b1);
  wire [ADDR_W:0] ps_records_ext = {{(ADDR_W - 23) {1'b0}}, ps_records_s1};
  wire [ADDR_W:0] ps_span = (ps_records_ext << 8) + (ps_records_ext << (REC_LOG2 + d_log2_s1));
  wire [ADDR_W:0] out_span = is_partition_s1 ? ps_span : rows_span;
  wire [ADDR_W:0] aux_span = is_merge_s1 ? ps_span : AUX_TABLE_BYTES;
  wire bad_end = (!is_merge_s1 && ((bt_span > room_bt_s1) || (rows_span > room_q_s1))) ||
      (out_span > room_out_s1) || (aux_used_s1 && (aux_span > room_aux_s1));

  wire [31:0] slice_bytes = {24'd0, kv_sum_s1} << slice_shift_s1;
  wire [31:0] scale_bytes = {24'd0, kv_sum_s1} << scale_shift_s1;
  wire bad_position = pos_end_s1 ? (qpos_end_s1 > {1'b0, length_s1}) : qpos_set_s1;
  wire bad_tree_position = is_tree_s1 && (tree_end_s1 < {1'b0, length_s1});
  wire bad_slice = !is_merge_s1 && (slice_bytes > regs_page_stride);
  wire bad_scale = !is_merge_s1 && scale_run_s1 && (scale_bytes > regs_scale_stride);

  wire [NUM_CHECKS-1:0] failed = {
    logit_s1,
    rope_s1,
    tree_s1[4:3],
    bad_tree_position,
    tree_s1[2:0],
    bad_reserved_s1,
    bad_scale,
    bad_slice,
    bad_range_s1 || bad_end,
    bad_align_s1,
    bad_partition_s1,
    bad_position,
    early_s1
  };

  // First failing check
  reg [SUBCODE_W-1:0] first_failed;
  integer i;
  always @(*) begin
    first_failed = MAL_NONE;
    for (i = NUM_CHECKS - 1; i >= 0; i = i - 1) begin
      if (failed[i]) begin
        first_failed = i[SUBCODE_W-1:0] + 1'b1;
      end
    end
  end

  wire reject = rderr_s1 || (first_failed != MAL_NONE);
  wire [JOB_W-1:0] reject_mask = {{(JOB_W - 1) {1'b0}}, reject} << J_REJECT_BIT;

  // STAGE 2 REGISTERS
  reg valid_s2;
  reg fence_s2;
  reg [CODE_W-1:0] code_s2;
  reg [SUBCODE_W-1:0] subcode_s2;
  reg [D_USER_TAG_W-1:0] user_tag_s2;
  reg [RING_IDX_W-1:0] index_s2;
  reg [JOB_W-1:0] job_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    if (advance && valid_s1) begin
      fence_s2    <= fence_s1 && !reject;
      code_s2     <= rderr_s1 ? ERR_DESC_READ : (reject ? ERR_DESC_MALFORMED : ERR_NONE);
      subcode_s2  <= rderr_s1 ? MAL_NONE : first_failed;
      user_tag_s2 <= rderr_s1 ? {D_USER_TAG_W{1'b0}} : user_tag_s1;
      index_s2    <= index_s1;
      job_s2      <= job_s1 | reject_mask;
    end
  end

  assign parse_valid    = valid_s2;
  assign parse_job      = job_s2;
  assign parse_fence    = fence_s2;
  assign parse_code     = code_s2;
  assign parse_subcode  = subcode_s2;
  assign parse_user_tag = user_tag_s2;
  assign parse_index    = index_s2;
  assign parse_busy     = valid_s1 || valid_s2;

endmodule
