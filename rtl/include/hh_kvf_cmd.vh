// Beat commands from the entry gate of hh_kvf to its K and V lanes.

// Include after hh_defs.vh.

// Each module uses a subset
/* verilator lint_off UNUSEDPARAM */

// LANE OPERATIONS
localparam LOP_W = 3;
localparam [LOP_W-1:0] LOP_SINGLE = 3'd0;  // emit the beat as the low half
localparam [LOP_W-1:0] LOP_STORE = 3'd1;  // keep the beat as a low half
localparam [LOP_W-1:0] LOP_PAIR = 3'd2;  // emit the beat above the kept half
localparam [LOP_W-1:0] LOP_HOLD = 3'd3;  // keep a pair for the next flush
localparam [LOP_W-1:0] LOP_FLUSH = 3'd4;  // emit the kept pair, keep the beat
localparam [LOP_W-1:0] LOP_HALF = 3'd5;  // emit one 64-byte key of the beat
localparam [LOP_W-1:0] LOP_NIB_QUARTER = 3'd6;  // emit 32 bytes of FP4 codes
localparam [LOP_W-1:0] LOP_NIB_HALF = 3'd7;  // emit 64 bytes of FP4 codes

localparam CMD_PART_W = 2;  // quarter or half of a beat
/* verilator lint_on UNUSEDPARAM */
