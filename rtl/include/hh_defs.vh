// Engine-wide sizes, codes and port widths.

// Include inside a module body and without a guard, because a guard macro would
// hide the localparams from the next module.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// SIZES
localparam TAG_W = 2;  // job tag
localparam NUM_TAGS = 4;
localparam ADDR_W = 48;
localparam POS_W = 24;  // token position and sequence length
localparam PAGE_W = 32;  // block-table entry
localparam PIDX_W = 20;  // page index within a sequence
localparam KVH_W = 6;  // KV head index, 64 heads per job at most
localparam PART_W = 16;  // partition index and count
localparam FP32_W = 32;
localparam BF16_W = 16;
localparam CODE_W = 8;  // error code
localparam SUBCODE_W = 8;  // malformed-descriptor check
localparam TSIZE_W = 7;  // tree size, 0 to 64
localparam TREE_MAX = 64;  // draft tokens of a tree
localparam MASK_REC_LOG2 = 9;  // 512-byte tree-mask records
localparam MASK_WORD_W = 64;  // one node's bitmap
localparam ROPE_FBEAT_W = 5;  // frequency beat within a record, R / 8 at most 32
localparam ROPE_MBEAT_W = 4;  // bitmap beat within a tree-mask record, at most 16
localparam LOGIT_BEAT_W = 7;  // beat within a logit record, 0 to 64

// PORTS
localparam KV_DATA_W = 1024;
localparam KV_BEAT_BYTES = 128;
localparam KV_BEAT_LOG2 = 7;
localparam KV_ID_W = 5;
localparam KV_IDS = 32;
localparam M_DATA_W = 256;
localparam M_BEAT_BYTES = 32;
localparam M_BEAT_LOG2 = 5;
localparam M_STRB_W = 32;
localparam M_ID_W = 3;
localparam AXL_ADDR_W = 12;
localparam AXL_DATA_W = 32;
localparam AXI_LEN_W = 8;

// AXI CODES
localparam [1:0] AXI_RESP_OKAY = 2'd0;
localparam [1:0] AXI_RESP_EXOKAY = 2'd1;
localparam [1:0] AXI_RESP_SLVERR = 2'd2;
localparam [1:0] AXI_RESP_DECERR = 2'd3;
localparam [1:0] AXI_BURST_INCR = 2'd1;
localparam [2:0] KV_ARSIZE = 3'd7;  // 128 bytes
localparam [2:0] M_AXSIZE = 3'd5;  // 32 bytes

// M PORT CLIENT IDS
localparam [M_ID_W-1:0] M_ID_CMD = 3'd0;
localparam [M_ID_W-1:0] M_ID_BT = 3'd1;
localparam [M_ID_W-1:0] M_ID_DEQ = 3'd2;
localparam [M_ID_W-1:0] M_ID_MRG = 3'd3;
localparam [M_ID_W-1:0] M_ID_KVF = 3'd4;

// FRONT END
localparam PREFETCH_DEPTH = 64;  // checked pages between hh_bt and hh_kvf
localparam ROB_BEATS = 512;  // reorder-buffer beats per K/V port
localparam KV_BURST_LOG2 = 4;  // a K/V burst holds at most 16 beats (2 KB)
localparam SRING_BEATS = 256;  // scale beats per ring, 32 / B tokens of FP4 block scales
localparam SRING_ADDR_W = 8;
localparam SRUN_N_W = 5;  // scale beats of a run minus one, up to 32 beats
localparam REC_FIFO_DEPTH = 4;  // row-group records per consumer
localparam QUIET_CYCLES = 4096;  // post-reset interval with every response dropped

// JOB TYPES
localparam JOB_TYPE_W = 3;
localparam [JOB_TYPE_W-1:0] JOB_DECODE = 3'd1;
localparam [JOB_TYPE_W-1:0] JOB_PREFILL = 3'd2;
localparam [JOB_TYPE_W-1:0] JOB_PARTITION = 3'd3;
localparam [JOB_TYPE_W-1:0] JOB_MERGE = 3'd4;

// CACHE ELEMENT TYPES
localparam DTYPE_W = 2;
localparam [DTYPE_W-1:0] DTYPE_BF16 = 2'd0;
localparam [DTYPE_W-1:0] DTYPE_FP8 = 2'd1;  // E4M3, no infinity
localparam [DTYPE_W-1:0] DTYPE_INT8 = 2'd2;
localparam [DTYPE_W-1:0] DTYPE_FP4 = 2'd3;  // E2M1, two to a byte, with block scales

// FP4 BLOCK FORMATS
localparam BFMT_W = 2;
localparam [BFMT_W-1:0] BFMT_MX = 2'd0;  // 32 elements, E8M0 scale
localparam [BFMT_W-1:0] BFMT_NV = 2'd1;  // 16 elements, E4M3 scale
localparam BSCALE_W = 64;  // block scales of one chunk, MX 4 bytes, NV 8 bytes

// SCALE MODES
localparam SMODE_W = 2;
localparam [SMODE_W-1:0] SMODE_NONE = 2'd0;  // BF16 cache only
localparam [SMODE_W-1:0] SMODE_HEAD = 2'd1;
localparam [SMODE_W-1:0] SMODE_TOKEN = 2'd2;

// HEAD DIMENSION AND PAGE CODES
localparam HD_W = 2;
localparam [HD_W-1:0] HD_64 = 2'd0;
localparam [HD_W-1:0] HD_128 = 2'd1;
localparam [HD_W-1:0] HD_256 = 2'd2;
localparam PS_W = 2;
localparam [PS_W-1:0] PS_16 = 2'd0;
localparam [PS_W-1:0] PS_32 = 2'd1;
localparam [PS_W-1:0] PS_64 = 2'd2;

// GROUP FOLDING
localparam GROUP_W = 4;  // 1 to 8
localparam TOKENS_W = 4;  // 1 to 8

// KEY ROTATION CODES
localparam RMODE_W = 2;
localparam [RMODE_W-1:0] RMODE_NONE = 2'd0;
localparam [RMODE_W-1:0] RMODE_INTERLEAVED = 2'd1;  // pairs (2i, 2i + 1)
localparam [RMODE_W-1:0] RMODE_HALF = 2'd2;  // pairs (i, i + R/2)
localparam RDIM_W = 2;
localparam [RDIM_W-1:0] RDIM_FULL = 2'd0;  // R = d
localparam [RDIM_W-1:0] RDIM_HALF = 2'd1;  // R = d/2
localparam [RDIM_W-1:0] RDIM_QUARTER = 2'd2;  // R = d/4

// ERROR CODES
localparam [CODE_W-1:0] ERR_NONE = 8'h00;
localparam [CODE_W-1:0] ERR_DESC_MALFORMED = 8'h01;
localparam [CODE_W-1:0] ERR_DESC_READ = 8'h02;
localparam [CODE_W-1:0] ERR_BT_OUT_OF_POOL = 8'h03;
localparam [CODE_W-1:0] ERR_BT_READ = 8'h04;
localparam [CODE_W-1:0] ERR_K_READ = 8'h05;
localparam [CODE_W-1:0] ERR_V_READ = 8'h06;
localparam [CODE_W-1:0] ERR_Q_READ = 8'h07;  // queries or scale tables
localparam [CODE_W-1:0] ERR_PS_READ = 8'h08;  // partial states of a merge
localparam [CODE_W-1:0] ERR_OUT_WRITE = 8'h09;
localparam [CODE_W-1:0] ERR_WATCHDOG = 8'h0A;
localparam [CODE_W-1:0] ERR_MASK_READ = 8'h0B;  // tree-mask record
localparam [CODE_W-1:0] ERR_ROPE_READ = 8'h0C;  // frequency record
localparam [CODE_W-1:0] ERR_LOGIT_READ = 8'h0D;  // logit record

// MALFORMED-DESCRIPTOR CHECKS
localparam [SUBCODE_W-1:0] MAL_NONE = 8'd0;
localparam [SUBCODE_W-1:0] MAL_OPCODE = 8'd1;
localparam [SUBCODE_W-1:0] MAL_DTYPE = 8'd2;
localparam [SUBCODE_W-1:0] MAL_SCALE_MODE = 8'd3;
localparam [SUBCODE_W-1:0] MAL_HEAD_DIM = 8'd4;
localparam [SUBCODE_W-1:0] MAL_PAGE_SIZE = 8'd5;
localparam [SUBCODE_W-1:0] MAL_GROUP = 8'd6;
localparam [SUBCODE_W-1:0] MAL_TOKENS = 8'd7;
localparam [SUBCODE_W-1:0] MAL_KV_HEADS = 8'd8;
localparam [SUBCODE_W-1:0] MAL_LENGTH = 8'd9;
localparam [SUBCODE_W-1:0] MAL_POSITION = 8'd10;
localparam [SUBCODE_W-1:0] MAL_PARTITION = 8'd11;
localparam [SUBCODE_W-1:0] MAL_ALIGN = 8'd12;
localparam [SUBCODE_W-1:0] MAL_ADDR_RANGE = 8'd13;
localparam [SUBCODE_W-1:0] MAL_SLICE_STRIDE = 8'd14;
localparam [SUBCODE_W-1:0] MAL_SCALE_STRIDE = 8'd15;
localparam [SUBCODE_W-1:0] MAL_RESERVED = 8'd16;
localparam [SUBCODE_W-1:0] MAL_TREE_SIZE = 8'd17;
localparam [SUBCODE_W-1:0] MAL_TREE_JOB = 8'd18;
localparam [SUBCODE_W-1:0] MAL_TREE_LENGTH = 8'd19;
localparam [SUBCODE_W-1:0] MAL_TREE_POSITION = 8'd20;
localparam [SUBCODE_W-1:0] MAL_TREE_WINDOW = 8'd21;
localparam [SUBCODE_W-1:0] MAL_TREE_RANGE = 8'd22;
localparam [SUBCODE_W-1:0] MAL_ROPE_MODE = 8'd23;
localparam [SUBCODE_W-1:0] MAL_ROPE_DIM = 8'd24;
localparam [SUBCODE_W-1:0] MAL_ROPE_JOB = 8'd25;
localparam [SUBCODE_W-1:0] MAL_ROPE_RANGE = 8'd26;
localparam [SUBCODE_W-1:0] MAL_LOGIT_JOB = 8'd27;
localparam [SUBCODE_W-1:0] MAL_LOGIT_RANGE = 8'd28;

// STREAM ITEM KINDS
localparam KIND_W = 2;
localparam [KIND_W-1:0] KIND_DATA = 2'd0;  // page, key, score or weight
localparam [KIND_W-1:0] KIND_START = 2'd1;  // row-group pass start
localparam [KIND_W-1:0] KIND_END = 2'd2;  // row-group pass end
localparam [KIND_W-1:0] KIND_JOB_END = 2'd3;

// PORT GUARD MODES
localparam [1:0] PORT_OFF = 2'd0;  // reset: nothing accepted, nothing issued
localparam [1:0] PORT_QUIET = 2'd1;  // after reset: every response taken and dropped
localparam [1:0] PORT_LIVE = 2'd2;
/* verilator lint_on UNUSEDPARAM */
