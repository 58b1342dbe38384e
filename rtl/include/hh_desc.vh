// Descriptor and completion-entry fields, as bit positions with byte 0 in bits [7:0].

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// DESCRIPTOR
localparam DESC_W = 512;
localparam DESC_BYTES = 64;

localparam D_OPCODE_LSB = 0;  // job type
localparam D_OPCODE_W = 4;
localparam D_DTYPE_LSB = 4;
localparam D_SMODE_LSB = 6;
localparam D_HD_LSB = 8;
localparam D_PS_LSB = 10;
localparam D_FENCE_BIT = 12;
localparam D_BFMT_LSB = 13;  // word 0 [14:13], FP4 block format
localparam D_BFMT_W = 2;
localparam D_RSVD0_LSB = 15;  // word 0 [15]
localparam D_RSVD0_W = 1;
localparam D_GROUP_LSB = 16;
localparam D_TOKENS_LSB = 20;
localparam D_KVHEADS_LSB = 24;  // 1 to 64
localparam D_KVHEADS_W = 7;
localparam D_RSVD0B_BIT = 31;

localparam D_LEN_LSB = 32;  // word 1 [23:0]
localparam D_ROPE_MODE_LSB = 56;  // word 1 [25:24], key rotation, 0 is none
localparam D_ROPE_MODE_W = 2;
localparam D_ROPE_DIM_LSB = 58;  // word 1 [27:26], rotated width code
localparam D_ROPE_DIM_W = 2;
localparam D_RSVD1_LSB = 60;  // word 1 [31:28]
localparam D_RSVD1_W = 4;
localparam D_QPOS_LSB = 64;  // word 2 [23:0], prefill only
localparam D_ROPE_INDEX_LSB = 88;  // word 2 [31:24], frequency record
localparam D_ROPE_INDEX_W = 8;
localparam D_WINDOW_LSB = 96;  // word 3 [23:0], 0 means none
localparam D_LOGIT_INDEX_LSB = 120;  // word 3 [31:24], logit record
localparam D_LOGIT_INDEX_W = 8;
localparam D_PART_PAGES_LSB = 128;  // word 4 [15:0]
localparam D_PART_COUNT_LSB = 144;  // word 4 [31:16]
localparam D_PART_FIRST_LSB = 160;  // word 5 [15:0]
localparam D_USER_TAG_LSB = 176;  // word 5 [31:16]
localparam D_USER_TAG_W = 16;
localparam D_SMSCALE_LSB = 192;  // word 6, FP32
localparam D_KVFIRST_LSB = 224;  // word 7 [5:0]
localparam D_SOFTCAP_BIT = 230;  // word 7 [6], logit soft cap
localparam D_ALIBI_BIT = 231;  // word 7 [7], ALiBi bias
localparam D_TSIZE_LSB = 232;  // word 7 [14:8], tree size N, 0 is none
localparam D_TSIZE_W = 7;
localparam D_RSVD7B_BIT = 239;  // word 7 [15]
localparam D_TINDEX_LSB = 240;  // word 7 [31:16], tree-mask record
localparam D_TINDEX_W = 16;
localparam D_BT_ADDR_LSB = 256;  // words 8 and 9
localparam D_Q_ADDR_LSB = 320;  // words 10 and 11
localparam D_OUT_ADDR_LSB = 384;  // words 12 and 13
localparam D_AUX_ADDR_LSB = 448;  // words 14 and 15
localparam D_ADDR_FIELD_W = 64;

// FREQUENCY RECORDS
localparam ROPE_REC_LOG2 = 10;  // 1 KB records at ROPE_BASE

// LOGIT RECORDS
// CAP in bytes 0 to 3, the slope of query head q in bytes 32 + 4q.
localparam LOGIT_REC_LOG2 = 12;  // 4 KB records at LOGIT_BASE
localparam LOGIT_CAP_BEAT = 0;
localparam LOGIT_SLOPE_BEAT = 1;  // beat of query heads 0 to 7

// ALIGNMENT IN ADDRESS BITS
localparam ALIGN_BT = 5;  // 32 bytes
localparam ALIGN_ROWS = 9;  // queries and outputs, 512 bytes
localparam ALIGN_AUX = 5;  // scale table and partial states

// COMPLETION ENTRY
localparam CMPL_W = 256;
localparam CMPL_BYTES = 32;
localparam C_USER_TAG_LSB = 0;
localparam C_ERROR_BIT = 16;
localparam C_NONFINITE_BIT = 17;
localparam C_CODE_LSB = 24;
localparam C_SUBCODE_LSB = 32;
localparam C_DINDEX_LSB = 48;  // descriptor ring index
localparam C_DINDEX_W = 16;
/* verilator lint_on UNUSEDPARAM */
