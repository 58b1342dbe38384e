// Register offsets and fields of the AXI4-Lite port.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// OFFSETS
localparam [11:0] REG_ID = 12'h000;
localparam [11:0] REG_VERSION = 12'h004;
localparam [11:0] REG_CTRL = 12'h008;
localparam [11:0] REG_STATUS = 12'h00C;
localparam [11:0] REG_IRQ_STATUS = 12'h010;
localparam [11:0] REG_IRQ_ENABLE = 12'h014;
localparam [11:0] REG_DRING_BASE_LO = 12'h020;
localparam [11:0] REG_DRING_BASE_HI = 12'h024;
localparam [11:0] REG_DRING_SIZE = 12'h028;
localparam [11:0] REG_DRING_HEAD = 12'h02C;
localparam [11:0] REG_DRING_TAIL = 12'h030;
localparam [11:0] REG_CRING_BASE_LO = 12'h040;
localparam [11:0] REG_CRING_BASE_HI = 12'h044;
localparam [11:0] REG_CRING_SIZE = 12'h048;
localparam [11:0] REG_CRING_PROD = 12'h04C;
localparam [11:0] REG_CRING_CONS = 12'h050;
localparam [11:0] REG_KPOOL_BASE_LO = 12'h060;
localparam [11:0] REG_KPOOL_BASE_HI = 12'h064;
localparam [11:0] REG_VPOOL_BASE_LO = 12'h068;
localparam [11:0] REG_VPOOL_BASE_HI = 12'h06C;
localparam [11:0] REG_POOL_PAGES = 12'h070;
localparam [11:0] REG_PAGE_STRIDE = 12'h074;
localparam [11:0] REG_KSCALE_BASE_LO = 12'h078;
localparam [11:0] REG_KSCALE_BASE_HI = 12'h07C;
localparam [11:0] REG_VSCALE_BASE_LO = 12'h080;
localparam [11:0] REG_VSCALE_BASE_HI = 12'h084;
localparam [11:0] REG_SCALE_STRIDE = 12'h088;
localparam [11:0] REG_WDOG_LIMIT = 12'h090;
localparam [11:0] REG_MASK_BASE_LO = 12'h098;
localparam [11:0] REG_MASK_BASE_HI = 12'h09C;
localparam [11:0] REG_OUTST_K = 12'h0A0;
localparam [11:0] REG_OUTST_V = 12'h0A4;
localparam [11:0] REG_OUTST_M = 12'h0A8;
localparam [11:0] REG_CWERR_INDEX = 12'h0B0;
localparam [11:0] REG_CWERR_WORD0 = 12'h0B4;
localparam [11:0] REG_CWERR_WORD1 = 12'h0B8;
localparam [11:0] REG_CWERR_COUNT = 12'h0BC;
localparam [11:0] REG_JOBS_DONE = 12'h0C0;
localparam [11:0] REG_JOBS_FAILED = 12'h0C4;
localparam [11:0] REG_ROPE_BASE_LO = 12'h0C8;
localparam [11:0] REG_ROPE_BASE_HI = 12'h0CC;
localparam [11:0] REG_LOGIT_BASE_LO = 12'h0D0;
localparam [11:0] REG_LOGIT_BASE_HI = 12'h0D4;

localparam [31:0] HH_ID_VALUE = 32'h4848_4154;  // "HHAT"
localparam [31:0] HH_VERSION_VALUE = 32'h0001_0004;

// CTRL
localparam CTRL_ENABLE_BIT = 0;
localparam CTRL_QUIESCE_BIT = 1;

// STATUS
localparam STATUS_IDLE_BIT = 0;  // no job in flight, nothing outstanding
localparam STATUS_DRAINING_BIT = 1;  // an aborted job waits for its responses
localparam STATUS_QUIET_BIT = 2;  // post-reset quiet interval
localparam STATUS_QUIESCED_BIT = 3;  // quiesce requested and idle reached
localparam STATUS_JOBS_LSB = 8;  // jobs in flight, 3 bits

// IRQ_STATUS and IRQ_ENABLE
localparam IRQ_CMPL_BIT = 0;  // a completion entry was written
localparam IRQ_JOB_ERR_BIT = 1;  // an entry with its error bit was written
localparam IRQ_CWERR_BIT = 2;  // a completion write was answered with an error
localparam IRQ_IDLE_BIT = 3;  // quiesce reached idle
localparam IRQ_BITS = 4;

// RING SIZES
localparam RING_LOG2_MIN = 1;
localparam RING_LOG2_MAX = 15;
localparam RING_IDX_W = 16;  // free-running, slot is index mod ring size
/* verilator lint_on UNUSEDPARAM */
