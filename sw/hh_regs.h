#ifndef HH_REGS_H
#define HH_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define HH_REG_ID             0x000u
#define HH_REG_VERSION        0x004u
#define HH_REG_CTRL           0x008u
#define HH_REG_STATUS         0x00Cu
#define HH_REG_IRQ_STATUS     0x010u
#define HH_REG_IRQ_ENABLE     0x014u
#define HH_REG_DRING_BASE_LO  0x020u
#define HH_REG_DRING_BASE_HI  0x024u
#define HH_REG_DRING_SIZE     0x028u
#define HH_REG_DRING_HEAD     0x02Cu
#define HH_REG_DRING_TAIL     0x030u
#define HH_REG_CRING_BASE_LO  0x040u
#define HH_REG_CRING_BASE_HI  0x044u
#define HH_REG_CRING_SIZE     0x048u
#define HH_REG_CRING_PROD     0x04Cu
#define HH_REG_CRING_CONS     0x050u
#define HH_REG_KPOOL_BASE_LO  0x060u
#define HH_REG_KPOOL_BASE_HI  0x064u
#define HH_REG_VPOOL_BASE_LO  0x068u
#define HH_REG_VPOOL_BASE_HI  0x06Cu
#define HH_REG_POOL_PAGES     0x070u
#define HH_REG_PAGE_STRIDE    0x074u
#define HH_REG_KSCALE_BASE_LO 0x078u
#define HH_REG_KSCALE_BASE_HI 0x07Cu
#define HH_REG_VSCALE_BASE_LO 0x080u
#define HH_REG_VSCALE_BASE_HI 0x084u
#define HH_REG_SCALE_STRIDE   0x088u
#define HH_REG_WDOG_LIMIT     0x090u
#define HH_REG_MASK_BASE_LO   0x098u
#define HH_REG_MASK_BASE_HI   0x09Cu
#define HH_REG_OUTST_K        0x0A0u
#define HH_REG_OUTST_V        0x0A4u
#define HH_REG_OUTST_M        0x0A8u
#define HH_REG_CWERR_INDEX    0x0B0u
#define HH_REG_CWERR_WORD0    0x0B4u
#define HH_REG_CWERR_WORD1    0x0B8u
#define HH_REG_CWERR_COUNT    0x0BCu
#define HH_REG_JOBS_DONE      0x0C0u
#define HH_REG_JOBS_FAILED    0x0C4u
#define HH_REG_ROPE_BASE_LO   0x0C8u
#define HH_REG_ROPE_BASE_HI   0x0CCu
#define HH_REG_LOGIT_BASE_LO  0x0D0u
#define HH_REG_LOGIT_BASE_HI  0x0D4u

/* RESET VALUES */
#define HH_ID_RESET             0x48484154u
#define HH_VERSION_RESET        0x00010004u
#define HH_CTRL_RESET           0x00000000u
#define HH_STATUS_RESET         0x00000005u /* IDLE and QUIET */
#define HH_IRQ_STATUS_RESET     0x00000000u
#define HH_IRQ_ENABLE_RESET     0x00000000u
#define HH_DRING_BASE_LO_RESET  0x00000000u
#define HH_DRING_BASE_HI_RESET  0x00000000u
#define HH_DRING_SIZE_RESET     0x00000000u
#define HH_DRING_HEAD_RESET     0x00000000u
#define HH_DRING_TAIL_RESET     0x00000000u
#define HH_CRING_BASE_LO_RESET  0x00000000u
#define HH_CRING_BASE_HI_RESET  0x00000000u
#define HH_CRING_SIZE_RESET     0x00000000u
#define HH_CRING_PROD_RESET     0x00000000u
#define HH_CRING_CONS_RESET     0x00000000u
#define HH_KPOOL_BASE_LO_RESET  0x00000000u
#define HH_KPOOL_BASE_HI_RESET  0x00000000u
#define HH_VPOOL_BASE_LO_RESET  0x00000000u
#define HH_VPOOL_BASE_HI_RESET  0x00000000u
#define HH_POOL_PAGES_RESET     0x00000000u
#define HH_PAGE_STRIDE_RESET    0x00000000u
#define HH_KSCALE_BASE_LO_RESET 0x00000000u
#define HH_KSCALE_BASE_HI_RESET 0x00000000u
#define HH_VSCALE_BASE_LO_RESET 0x00000000u
#define HH_VSCALE_BASE_HI_RESET 0x00000000u
#define HH_SCALE_STRIDE_RESET   0x00000000u
#define HH_WDOG_LIMIT_RESET     0x00000000u
#define HH_MASK_BASE_LO_RESET   0x00000000u
#define HH_MASK_BASE_HI_RESET   0x00000000u
#define HH_OUTST_K_RESET        0x00000000u
#define HH_OUTST_V_RESET        0x00000000u
#define HH_OUTST_M_RESET        0x00000000u
#define HH_CWERR_INDEX_RESET    0x00000000u
#define HH_CWERR_WORD0_RESET    0x00000000u
#define HH_CWERR_WORD1_RESET    0x00000000u
#define HH_CWERR_COUNT_RESET    0x00000000u
#define HH_JOBS_DONE_RESET      0x00000000u
#define HH_JOBS_FAILED_RESET    0x00000000u
#define HH_ROPE_BASE_LO_RESET   0x00000000u
#define HH_ROPE_BASE_HI_RESET   0x00000000u
#define HH_LOGIT_BASE_LO_RESET  0x00000000u
#define HH_LOGIT_BASE_HI_RESET  0x00000000u
#define HH_QUIET_CYCLES         4096u /* STATUS.QUIET after reset */

#define HH_ID_VALUE      0x48484154u /* "HHAT" */
#define HH_VERSION_VALUE 0x00010004u

/* CTRL */
#define HH_CTRL_ENABLE  (1u << 0)
#define HH_CTRL_QUIESCE (1u << 1)

/* STATUS */
#define HH_STATUS_IDLE       (1u << 0)
#define HH_STATUS_DRAINING   (1u << 1)
#define HH_STATUS_QUIET      (1u << 2)
#define HH_STATUS_QUIESCED   (1u << 3)
#define HH_STATUS_JOBS_SHIFT 8
#define HH_STATUS_JOBS_MASK  (0x7u << HH_STATUS_JOBS_SHIFT)

/* IRQ_STATUS AND IRQ_ENABLE */
#define HH_IRQ_CMPL    (1u << 0)
#define HH_IRQ_JOB_ERR (1u << 1)
#define HH_IRQ_CWERR   (1u << 2)
#define HH_IRQ_IDLE    (1u << 3)

/* OUTST_M */
#define HH_OUTST_M_RD_MASK  0x0000FFFFu
#define HH_OUTST_M_WR_SHIFT 16
#define HH_OUTST_M_WR_MASK  0xFFFF0000u

/* RINGS */
#define HH_RING_LOG2_MIN   1u
#define HH_RING_LOG2_MAX   15u
#define HH_RING_SIZE_MASK  0xFu /* DRING_SIZE and CRING_SIZE */
#define HH_RING_INDEX_MASK 0xFFFFu
#define HH_HI_MASK         0x0000FFFFu /* address bits 47:32 */

/* Alignment that software must keep in the base and stride registers. */
#define HH_DRING_ALIGN        64u
#define HH_CRING_ALIGN        32u
#define HH_POOL_ALIGN         4096u
#define HH_PAGE_STRIDE_ALIGN  4096u
#define HH_SCALE_STRIDE_ALIGN 256u
#define HH_MASK_ALIGN         4096u
#define HH_ROPE_ALIGN         4096u
#define HH_LOGIT_ALIGN        4096u

/* DESCRIPTOR */
#define HH_DESC_BYTES 64u
#define HH_DESC_WORDS 16u

/* word 0 */
#define HH_D0_OPCODE_SHIFT     0
#define HH_D0_OPCODE_MASK      (0xFu << HH_D0_OPCODE_SHIFT)
#define HH_D0_DTYPE_SHIFT      4
#define HH_D0_DTYPE_MASK       (0x3u << HH_D0_DTYPE_SHIFT)
#define HH_D0_SCALE_MODE_SHIFT 6
#define HH_D0_SCALE_MODE_MASK  (0x3u << HH_D0_SCALE_MODE_SHIFT)
#define HH_D0_HEAD_DIM_SHIFT   8
#define HH_D0_HEAD_DIM_MASK    (0x3u << HH_D0_HEAD_DIM_SHIFT)
#define HH_D0_PAGE_SIZE_SHIFT  10
#define HH_D0_PAGE_SIZE_MASK   (0x3u << HH_D0_PAGE_SIZE_SHIFT)
#define HH_D0_FENCE            (1u << 12)
#define HH_D0_BLOCK_FMT_SHIFT  13
#define HH_D0_BLOCK_FMT_MASK   (0x3u << HH_D0_BLOCK_FMT_SHIFT)
#define HH_D0_GROUP_SHIFT      16
#define HH_D0_GROUP_MASK       (0xFu << HH_D0_GROUP_SHIFT)
#define HH_D0_TOKENS_SHIFT     20
#define HH_D0_TOKENS_MASK      (0xFu << HH_D0_TOKENS_SHIFT)
#define HH_D0_KV_HEADS_SHIFT   24
#define HH_D0_KV_HEADS_MASK    (0x7Fu << HH_D0_KV_HEADS_SHIFT)
#define HH_D0_RESERVED_MASK    0x80008000u

/* words 1 to 3 */
#define HH_D1_LENGTH_MASK       0x00FFFFFFu
#define HH_D1_ROPE_MODE_SHIFT   24
#define HH_D1_ROPE_MODE_MASK    (0x3u << HH_D1_ROPE_MODE_SHIFT)
#define HH_D1_ROPE_DIM_SHIFT    26
#define HH_D1_ROPE_DIM_MASK     (0x3u << HH_D1_ROPE_DIM_SHIFT)
#define HH_D1_RESERVED_MASK     0xF0000000u
#define HH_D2_QPOS_MASK         0x00FFFFFFu
#define HH_D2_ROPE_INDEX_SHIFT  24
#define HH_D2_ROPE_INDEX_MASK   (0xFFu << HH_D2_ROPE_INDEX_SHIFT)
#define HH_D3_WINDOW_MASK       0x00FFFFFFu
#define HH_D3_LOGIT_INDEX_SHIFT 24
#define HH_D3_LOGIT_INDEX_MASK  (0xFFu << HH_D3_LOGIT_INDEX_SHIFT)

/* words 4 and 5 */
#define HH_D4_PART_PAGES_SHIFT 0
#define HH_D4_PART_PAGES_MASK  0x0000FFFFu
#define HH_D4_PART_COUNT_SHIFT 16
#define HH_D4_PART_COUNT_MASK  0xFFFF0000u
#define HH_D5_PART_FIRST_SHIFT 0
#define HH_D5_PART_FIRST_MASK  0x0000FFFFu
#define HH_D5_USER_TAG_SHIFT   16
#define HH_D5_USER_TAG_MASK    0xFFFF0000u

/* word 7 */
#define HH_D7_KV_FIRST_MASK    0x0000003Fu
#define HH_D7_SOFTCAP          (1u << 6)
#define HH_D7_ALIBI            (1u << 7)
#define HH_D7_TREE_SIZE_SHIFT  8
#define HH_D7_TREE_SIZE_MASK   (0x7Fu << HH_D7_TREE_SIZE_SHIFT)
#define HH_D7_TREE_INDEX_SHIFT 16
#define HH_D7_TREE_INDEX_MASK  (0xFFFFu << HH_D7_TREE_INDEX_SHIFT)
#define HH_D7_RESERVED_MASK    0x00008000u

/* Job types, element types, block formats, scale modes, head dimensions and page sizes. */
#define HH_OP_DECODE    1u
#define HH_OP_PREFILL   2u
#define HH_OP_PARTITION 3u
#define HH_OP_MERGE     4u

#define HH_DTYPE_BF16 0u
#define HH_DTYPE_FP8  1u
#define HH_DTYPE_INT8 2u
#define HH_DTYPE_FP4  3u /* E2M1, two elements per byte, with block scales */

#define HH_BLOCK_FMT_MX 0u /* 32 elements per E8M0 scale */
#define HH_BLOCK_FMT_NV 1u /* 16 elements per E4M3 scale */

#define HH_SCALE_NONE  0u
#define HH_SCALE_HEAD  1u
#define HH_SCALE_TOKEN 2u

#define HH_HEAD_DIM_64  0u
#define HH_HEAD_DIM_128 1u
#define HH_HEAD_DIM_256 2u

#define HH_PAGE_SIZE_16 0u
#define HH_PAGE_SIZE_32 1u
#define HH_PAGE_SIZE_64 2u

#define HH_ROPE_NONE        0u
#define HH_ROPE_INTERLEAVED 1u /* pairs (2i, 2i + 1) */
#define HH_ROPE_HALF        2u /* pairs (i, i + R/2) */

#define HH_ROPE_DIM_FULL    0u /* R = d */
#define HH_ROPE_DIM_HALF    1u /* R = d/2 */
#define HH_ROPE_DIM_QUARTER 2u /* R = d/4 */

/* Address alignment in the descriptor. */
#define HH_BT_ALIGN        32u
#define HH_AUX_ALIGN       32u
#define HH_ROWS_ALIGN      512u
#define HH_PSTATE_ALIGN    32u
#define HH_ADDR_LIMIT_BITS 48u

struct hh_desc {
  uint32_t word0;
  uint32_t length;    /* LENGTH [23:0], ROPE_MODE [25:24], ROPE_DIM [27:26] */
  uint32_t qpos;      /* QPOS [23:0], ROPE_INDEX [31:24] */
  uint32_t window;    /* WINDOW [23:0], LOGIT_INDEX [31:24] */
  uint32_t part;      /* PART_PAGES [15:0], PART_COUNT [31:16] */
  uint32_t part_tag;  /* PART_FIRST [15:0], USER_TAG [31:16] */
  uint32_t sm_scale;  /* FP32 bit pattern */
  uint32_t kv_first;  /* KV_FIRST [5:0], SOFTCAP [6], ALIBI [7], TREE_SIZE [14:8],
                         TREE_INDEX [31:16] */
  uint64_t bt_addr;
  uint64_t q_addr;
  uint64_t out_addr;
  uint64_t aux_addr;
};

/* COMPLETION ENTRY */
#define HH_CMPL_BYTES 32u

#define HH_C0_USER_TAG_MASK 0x0000FFFFu
#define HH_C0_ERROR         (1u << 16)
#define HH_C0_NONFINITE     (1u << 17)
#define HH_C0_CODE_SHIFT    24
#define HH_C0_CODE_MASK     (0xFFu << HH_C0_CODE_SHIFT)
#define HH_C1_SUBCODE_MASK  0x000000FFu
#define HH_C1_DINDEX_SHIFT  16
#define HH_C1_DINDEX_MASK   (0xFFFFu << HH_C1_DINDEX_SHIFT)

struct hh_cmpl {
  uint32_t word0;
  uint32_t word1;
  uint32_t reserved[6];
};

/* ERROR CODES */
#define HH_ERR_NONE           0x00u
#define HH_ERR_DESC_MALFORMED 0x01u
#define HH_ERR_DESC_READ      0x02u
#define HH_ERR_BT_OUT_OF_POOL 0x03u
#define HH_ERR_BT_READ        0x04u
#define HH_ERR_K_READ         0x05u
#define HH_ERR_V_READ         0x06u
#define HH_ERR_Q_READ         0x07u
#define HH_ERR_PS_READ        0x08u
#define HH_ERR_OUT_WRITE      0x09u
#define HH_ERR_WATCHDOG       0x0Au
#define HH_ERR_MASK_READ      0x0Bu
#define HH_ERR_ROPE_READ      0x0Cu
#define HH_ERR_LOGIT_READ     0x0Du

/* Parse checks, in the order they are applied. */
#define HH_MAL_NONE          0u
#define HH_MAL_OPCODE        1u
#define HH_MAL_DTYPE         2u
#define HH_MAL_SCALE_MODE    3u
#define HH_MAL_HEAD_DIM      4u
#define HH_MAL_PAGE_SIZE     5u
#define HH_MAL_GROUP         6u
#define HH_MAL_TOKENS        7u
#define HH_MAL_KV_HEADS      8u
#define HH_MAL_LENGTH        9u
#define HH_MAL_POSITION      10u
#define HH_MAL_PARTITION     11u
#define HH_MAL_ALIGN         12u
#define HH_MAL_ADDR_RANGE    13u
#define HH_MAL_SLICE_STRIDE  14u
#define HH_MAL_SCALE_STRIDE  15u
#define HH_MAL_RESERVED      16u
#define HH_MAL_TREE_SIZE     17u
#define HH_MAL_TREE_JOB      18u
#define HH_MAL_TREE_LENGTH   19u
#define HH_MAL_TREE_POSITION 20u
#define HH_MAL_TREE_WINDOW   21u
#define HH_MAL_TREE_RANGE    22u
#define HH_MAL_ROPE_MODE     23u
#define HH_MAL_ROPE_DIM      24u
#define HH_MAL_ROPE_JOB      25u
#define HH_MAL_ROPE_RANGE    26u
#define HH_MAL_LOGIT_JOB     27u
#define HH_MAL_LOGIT_RANGE   28u

/* PARTIAL-STATE RECORD */
#define HH_PSTATE_HEADER_BYTES 32u
#define HH_PSTATE_EMPTY        (1u << 0) /* header bit 64, word 2 */
#define HH_PSTATE_POISON       (1u << 1) /* header bit 65, word 2 */
#define HH_PSTATE_BYTES(d)     (HH_PSTATE_HEADER_BYTES + 4u * (uint32_t)(d))

/* TREE-MASK RECORD */
#define HH_TREE_MAX         64u /* draft tokens of a tree */
#define HH_MASK_REC_BYTES   512u
#define HH_MASK_WORD_BYTES  8u  /* one node's bitmap */
#define HH_MASK_REC_ADDR(base, index) ((uint64_t)(base) + HH_MASK_REC_BYTES * (uint64_t)(index))

/* FREQUENCY RECORD */
#define HH_ROPE_REC_BYTES  1024u
#define HH_ROPE_WORD_BYTES 8u /* one pair's phase step */
#define HH_ROPE_STEP_MASK  0x0000FFFFFFFFFFFFull /* F_i in 2^-48 turns */
#define HH_ROPE_REC_ADDR(base, index) ((uint64_t)(base) + HH_ROPE_REC_BYTES * (uint64_t)(index))

/* LOGIT RECORD */
#define HH_LOGIT_REC_BYTES   4096u
#define HH_LOGIT_CAP_BYTE    0u   /* CAP, FP32 */
#define HH_LOGIT_SLOPE_BYTE  32u  /* slope of query head 0, FP32 */
#define HH_LOGIT_SLOPE_BYTES 4u   /* from one query head to the next */
#define HH_LOGIT_HEADS       512u /* query heads of a record */
#define HH_LOGIT_REC_ADDR(base, index) ((uint64_t)(base) + HH_LOGIT_REC_BYTES * (uint64_t)(index))

#endif
