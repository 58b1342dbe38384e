// Packed records passed between units.

// Include after hh_defs.vh in a module with a NUM_ROWS parameter.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// JOB (hh_cmd to hh_seq)
// Only the tag and reject bit of a rejected job are valid. Decode and partition
// jobs carry len - 1 in J_QPOS (0 when len is 0), merge jobs 0 and tree jobs their
// own QPOS. J_MADDR is the tree-mask record, MASK_BASE + 512 x TREE_INDEX, and
// J_TSIZE is 0 outside tree jobs. J_RADDR is the frequency record, ROPE_BASE +
// 1024 x ROPE_INDEX, and J_RMODE, J_RDIM and J_RADDR are 0 outside RoPE jobs.
// J_BFMT is the block format of an FP4 job and 0 for every other cache type.
// J_SOFTCAP and J_ALIBI are 0 outside logit jobs, and J_LADDR is the logit record,
// LOGIT_BASE + 4096 x LOGIT_INDEX, of a logit job and 0 otherwise.
localparam J_TAG_LSB = 0;
localparam J_REJECT_BIT = J_TAG_LSB + TAG_W;
localparam J_TYPE_LSB = J_REJECT_BIT + 1;
localparam J_DTYPE_LSB = J_TYPE_LSB + JOB_TYPE_W;
localparam J_SMODE_LSB = J_DTYPE_LSB + DTYPE_W;
localparam J_HD_LSB = J_SMODE_LSB + SMODE_W;
localparam J_PS_LSB = J_HD_LSB + HD_W;
localparam J_GROUP_LSB = J_PS_LSB + PS_W;
localparam J_TOKENS_LSB = J_GROUP_LSB + GROUP_W;
localparam J_KVHEADS_LSB = J_TOKENS_LSB + TOKENS_W;
localparam J_KVHEADS_W = 7;
localparam J_KVFIRST_LSB = J_KVHEADS_LSB + J_KVHEADS_W;
localparam J_LEN_LSB = J_KVFIRST_LSB + KVH_W;
localparam J_QPOS_LSB = J_LEN_LSB + POS_W;
localparam J_WINDOW_LSB = J_QPOS_LSB + POS_W;
localparam J_PART_PAGES_LSB = J_WINDOW_LSB + POS_W;
localparam J_PART_COUNT_LSB = J_PART_PAGES_LSB + PART_W;
localparam J_PART_FIRST_LSB = J_PART_COUNT_LSB + PART_W;
localparam J_SMSCALE_LSB = J_PART_FIRST_LSB + PART_W;
localparam J_BT_ADDR_LSB = J_SMSCALE_LSB + FP32_W;
localparam J_Q_ADDR_LSB = J_BT_ADDR_LSB + ADDR_W;
localparam J_OUT_ADDR_LSB = J_Q_ADDR_LSB + ADDR_W;
localparam J_AUX_ADDR_LSB = J_OUT_ADDR_LSB + ADDR_W;
localparam J_TSIZE_LSB = J_AUX_ADDR_LSB + ADDR_W;
localparam J_MADDR_LSB = J_TSIZE_LSB + TSIZE_W;
localparam J_RMODE_LSB = J_MADDR_LSB + ADDR_W;
localparam J_RDIM_LSB = J_RMODE_LSB + RMODE_W;
localparam J_RADDR_LSB = J_RDIM_LSB + RDIM_W;
localparam J_BFMT_LSB = J_RADDR_LSB + ADDR_W;
localparam J_SOFTCAP_BIT = J_BFMT_LSB + BFMT_W;
localparam J_ALIBI_BIT = J_SOFTCAP_BIT + 1;
localparam J_LADDR_LSB = J_ALIBI_BIT + 1;
localparam JOB_W = J_LADDR_LSB + ADDR_W;

// WALK REQUEST (hh_seq to hh_bt)
// W_EMPTY asks for START and END with no page between them. KIND_JOB_END waits
// until the tag has no read outstanding.
localparam W_KIND_LSB = 0;
localparam W_TAG_LSB = W_KIND_LSB + KIND_W;
localparam W_EMPTY_BIT = W_TAG_LSB + TAG_W;
localparam W_PS_LSB = W_EMPTY_BIT + 1;
localparam W_BT_ADDR_LSB = W_PS_LSB + PS_W;
localparam W_PFIRST_LSB = W_BT_ADDR_LSB + ADDR_W;
localparam W_PLAST_LSB = W_PFIRST_LSB + PIDX_W;
localparam W_KFIRST_LSB = W_PLAST_LSB + PIDX_W;
localparam W_KLAST_LSB = W_KFIRST_LSB + POS_W;
localparam WALK_W = W_KLAST_LSB + POS_W;

// CHECKED PAGE (hh_bt to hh_kvf)
// Markers carry only their kind and tag.
localparam TOFF_W = 6;  // token offset within a page
localparam PG_KIND_LSB = 0;
localparam PG_TAG_LSB = PG_KIND_LSB + KIND_W;
localparam PG_PAGE_LSB = PG_TAG_LSB + TAG_W;
localparam PG_TFIRST_LSB = PG_PAGE_LSB + PAGE_W;
localparam PG_TLAST_LSB = PG_TFIRST_LSB + TOFF_W;
localparam PG_KPOS_LSB = PG_TLAST_LSB + TOFF_W;
localparam PAGE_ENTRY_W = PG_KPOS_LSB + POS_W;

// ROW-GROUP PASS RECORD (hh_seq to consumers)
// Row r attends keys R_LO[r] to R_HI[r] inclusive, and none when lo > hi. R_AUX holds
// the partial-state base of a merge pass and the scale-table entry of a per-head-scale pass.
localparam R_TAG_LSB = 0;
localparam R_TYPE_LSB = R_TAG_LSB + TAG_W;
localparam R_DTYPE_LSB = R_TYPE_LSB + JOB_TYPE_W;
localparam R_SMODE_LSB = R_DTYPE_LSB + DTYPE_W;
localparam R_HD_LSB = R_SMODE_LSB + SMODE_W;
localparam R_PS_LSB = R_HD_LSB + HD_W;
localparam R_GROUP_LSB = R_PS_LSB + PS_W;
localparam R_TOKENS_LSB = R_GROUP_LSB + GROUP_W;
localparam R_KVH_LSB = R_TOKENS_LSB + TOKENS_W;  // absolute KV head
localparam R_KVIDX_LSB = R_KVH_LSB + KVH_W;  // KV head index within the job
localparam R_EMPTY_BIT = R_KVIDX_LSB + KVH_W;  // no key in the pass
localparam R_LAST_BIT = R_EMPTY_BIT + 1;  // last pass of the job
localparam R_ROWS_LSB = R_LAST_BIT + 1;  // active rows
localparam R_LO_LSB = R_ROWS_LSB + NUM_ROWS;
localparam R_HI_LSB = R_LO_LSB + NUM_ROWS * POS_W;
localparam R_KFIRST_LSB = R_HI_LSB + NUM_ROWS * POS_W;
localparam R_KLAST_LSB = R_KFIRST_LSB + POS_W;
localparam R_PART_LSB = R_KLAST_LSB + POS_W;  // absolute partition index
localparam R_NPART_LSB = R_PART_LSB + PART_W;  // partitions of a merge
localparam R_SMSCALE_LSB = R_NPART_LSB + PART_W;
localparam R_QADDR_LSB = R_SMSCALE_LSB + FP32_W;
localparam R_OADDR_LSB = R_QADDR_LSB + ADDR_W;
localparam R_AUX_LSB = R_OADDR_LSB + ADDR_W;
localparam R_PSTRIDE_LSB = R_AUX_LSB + ADDR_W;
localparam R_PSTRIDE_W = 32;
// Tree pass: R_LO and R_HI hold the pass bounds for every active row, R_MADDR,
// R_MWORD and R_MLEN the bitmap burst, and R_PREFIX and R_WINDOW give each row's
// own lower bound once its bitmap is known. These fields are valid only with
// R_TREE, and R_TOKEN holds the token of every row in every pass.
localparam R_TREE_BIT = R_PSTRIDE_LSB + R_PSTRIDE_W;
localparam R_TSIZE_LSB = R_TREE_BIT + 1;
localparam R_PREFIX_LSB = R_TSIZE_LSB + TSIZE_W;
localparam R_WINDOW_LSB = R_PREFIX_LSB + POS_W;
localparam R_MADDR_LSB = R_WINDOW_LSB + POS_W;
localparam R_TOKEN_LSB = R_MADDR_LSB + ADDR_W;
localparam R_TOKEN_W = TOKENS_W - 1;  // token of a row, 0 to 7
// The bitmap burst starts at R_MADDR, with R_MLEN beats minus one, and R_MWORD is
// the word of token 0 in it. A RoPE tree pass and a tree pass with ALiBi read every
// node's word from the record's first one, any other tree pass only the words of
// its rows.
localparam R_MWORD_LSB = R_TOKEN_LSB + NUM_ROWS * R_TOKEN_W;
localparam R_MWORD_W = 6;
localparam R_MLEN_LSB = R_MWORD_LSB + R_MWORD_W;
localparam R_MLEN_W = 4;
// RoPE pass: R_RMODE is 0 outside RoPE jobs, and R_RADDR is the frequency record.
localparam R_RMODE_LSB = R_MLEN_LSB + R_MLEN_W;
localparam R_RDIM_LSB = R_RMODE_LSB + RMODE_W;
localparam R_RADDR_LSB = R_RDIM_LSB + RDIM_W;
// FP4 pass: R_BFMT is the block format, 0 for every other cache type. An FP4 chunk
// reaches hh_deq with element i's code in bits [16i+3:16i] of the chunk, and byte b
// of its block-scale word scales elements b x 32 (MX) or b x 16 (NV) onward.
localparam R_BFMT_LSB = R_RADDR_LSB + ADDR_W;
// Logit pass: R_SOFTCAP and R_ALIBI are 0 outside logit jobs, R_LADDR is the logit
// record, and R_QPOS is J_QPOS of the job. The query position of row r is
// R_QPOS + R_TOKEN[r], or PREFIX + c - 1 for a tree row whose node has depth c.
localparam R_SOFTCAP_BIT = R_BFMT_LSB + BFMT_W;
localparam R_ALIBI_BIT = R_SOFTCAP_BIT + 1;
localparam R_LADDR_LSB = R_ALIBI_BIT + 1;
localparam R_QPOS_LSB = R_LADDR_LSB + ADDR_W;
localparam REC_W = R_QPOS_LSB + POS_W;

// PARTIAL-STATE RECORD
localparam PSH_S_LSB = 0;
localparam PSH_LNW_LSB = 32;
localparam PSH_EMPTY_BIT = 64;
localparam PSH_POISON_BIT = 65;

// WEIGHT ITEM OPERATIONS
localparam OP_W = 3;
localparam [OP_W-1:0] OP_HOLD = 3'd0;  // no change, no arithmetic on V
localparam [OP_W-1:0] OP_UPDATE = 3'd1;  // o[sub] = o[sub] * (1 - w) + v * (w * v_scale)
localparam [OP_W-1:0] OP_TAKE = 3'd2;  // o[sub] = v * v_scale
localparam [OP_W-1:0] OP_SCALE = 3'd3;  // o[sub_b] = o[sub_b] * w
localparam [OP_W-1:0] OP_MERGE = 3'd4;  // o[sub] = o[sub] * (1 - w) + o[sub_b]
localparam [OP_W-1:0] OP_COPY = 3'd5;  // o[sub] = o[sub_b]
// An END item carries the final flags of a row in its op field.
localparam FIN_EMPTY_BIT = 0;
localparam FIN_POISON_BIT = 1;

// STATE READ-OUT (hh_out to hh_mrg)
localparam RD_LANES = 32;  // FP32 words per read-out beat

// ROW AND SLICE INDICES
localparam ROW_W = (NUM_ROWS > 4) ? 3 : ((NUM_ROWS > 2) ? 2 : 1);
localparam SLICE_W = 3;  // read-out beat within a row, d / RD_LANES at most 8
localparam QBEAT_W = 4;  // query beat within a row, d * 2 / 32 at most 16
/* verilator lint_on UNUSEDPARAM */
