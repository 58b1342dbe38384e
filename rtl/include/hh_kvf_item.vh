// Items of the planner-to-gate queue in hh_kvf.

// Include after hh_defs.vh and hh_stream.vh.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

localparam ROB_ADDR_W = 9;  // reorder-buffer slot

// ITEM
// A page's item names its tokens, its first reorder-buffer slot and the position
// of its first token. Markers carry their kind and tag.
localparam I_KIND_LSB = 0;
localparam I_TAG_LSB = I_KIND_LSB + KIND_W;
localparam I_TFIRST_LSB = I_TAG_LSB + TAG_W;
localparam I_TLAST_LSB = I_TFIRST_LSB + TOFF_W;
localparam I_ROB_LSB = I_TLAST_LSB + TOFF_W;
localparam I_KPOS_LSB = I_ROB_LSB + ROB_ADDR_W;
localparam ITEM_W = I_KPOS_LSB + POS_W;

// PASS MODE
// A START item carries its pass's mode in the position field. I_ROPE is set when
// the pass's keys take the long path of hh_rope (RoPE, or a tree with ALiBi), and
// I_LOGIT when its scores take the long path of hh_logit (soft cap or ALiBi).
localparam I_MODE_LSB = I_KPOS_LSB;
localparam I_DTYPE_LSB = I_MODE_LSB;
localparam I_HD_LSB = I_DTYPE_LSB + DTYPE_W;
localparam I_SMODE_LSB = I_HD_LSB + HD_W;
localparam I_ROPE_BIT = I_SMODE_LSB + SMODE_W;
localparam I_BFMT_LSB = I_ROPE_BIT + 1;
localparam I_LOGIT_BIT = I_BFMT_LSB + BFMT_W;
localparam I_MODE_W = I_LOGIT_BIT + 1 - I_MODE_LSB;
/* verilator lint_on UNUSEDPARAM */
