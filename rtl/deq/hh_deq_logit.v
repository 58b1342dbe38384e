// Logit-record capture and logit bank writes.
module hh_deq_logit #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    logit_capture,
    logit_capture_slot,
    logit_capture_loads,
    logit_first_word,
    seq_deq_rec,
    logit_cap_valid,
    logit_slope_valid,
    logit_beat_slot,
    logit_beat_index,
    logit_beat_data,
    logit_depth_we,
    logit_depth_slot,
    logit_depth,
    logit_write,
    logit_write_slot,
    logit_write_bank,
    logit_bank_free,
    logit_bank_idle,
    deq_logit_cfg_we,
    deq_logit_cfg_bank,
    deq_logit_cfg_softcap,
    deq_logit_cfg_alibi,
    deq_logit_cap_we,
    deq_logit_cap_bank,
    deq_logit_cap,
    deq_logit_slope_we,
    deq_logit_slope_bank,
    deq_logit_slope,
    deq_logit_qpos_we,
    deq_logit_qpos_bank,
    deq_logit_qpos
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  // LOCAL SIZES
  localparam LANE_W = M_BEAT_LOG2 - 2;  // FP32 word within a beat
  localparam WORD_W = LANE_W + 1;  // slope word within a burst of two beats
  localparam OFFSET_W = TSIZE_W - 1;  // position of a row past its pass's base, 0 to 63

  input clk;
  input rst_n;

  // PASS CAPTURE AT THE RECORD POP
  input logit_capture;
  input logit_capture_slot;
  input logit_capture_loads;  // the pass reads its queries
  input [LANE_W-1:0] logit_first_word;  // word of slope q0 in the first slope beat
  /* verilator lint_off UNUSEDSIGNAL */  // logit fields only
  input [REC_W-1:0] seq_deq_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // RECORD BEATS
  input logit_cap_valid;
  input logit_slope_valid;
  input logit_beat_slot;
  input logit_beat_index;  // beat within the slope burst
  input [M_DATA_W-1:0] logit_beat_data;

  // TREE ROW DEPTHS
  input [NUM_ROWS-1:0] logit_depth_we;
  input logit_depth_slot;
  input [NUM_ROWS*OFFSET_W-1:0] logit_depth;  // depth of the row's node minus one

  // BANK WRITE AT PASS COMPLETION
  input logit_write;
  input logit_write_slot;
  input logit_write_bank;
  input logit_bank_free;
  output [1:0] logit_bank_idle;

  // LOGIT BANK WRITES
  output deq_logit_cfg_we;
  output deq_logit_cfg_bank;
  output deq_logit_cfg_softcap;
  output deq_logit_cfg_alibi;
  output deq_logit_cap_we;
  output deq_logit_cap_bank;
  output [FP32_W-1:0] deq_logit_cap;
  output [NUM_ROWS-1:0] deq_logit_slope_we;
  output deq_logit_slope_bank;
  output [NUM_ROWS*FP32_W-1:0] deq_logit_slope;
  output [NUM_ROWS-1:0] deq_logit_qpos_we;
  output deq_logit_qpos_bank;
  output [NUM_ROWS*POS_W-1:0] deq_logit_qpos;

  // RECORD FIELDS
  wire rec_softcap = seq_deq_rec[R_SOFTCAP_BIT];
  wire rec_alibi = seq_deq_rec[R_ALIBI_BIT];
  wire rec_tree = seq_deq_rec[R_TREE_BIT];
  wire [GROUP_W-1:0] rec_group = seq_deq_rec[R_GROUP_LSB+:GROUP_W];
  wire [POS_W-1:0] rec_qpos = seq_deq_rec[R_QPOS_LSB+:POS_W];
  wire [POS_W-1:0] rec_prefix = seq_deq_rec[R_PREFIX_LSB+:POS_W];
  wire [NUM_ROWS*R_TOKEN_W-1:0] rec_token = seq_deq_rec[R_TOKEN_LSB+:NUM_ROWS*R_TOKEN_W];

  // ROW SLOPE WORDS AND POSITIONS
  // Row r takes slope q0 + r mod G, counted without a divider. It sits at QPOS
  // plus its token, and a tree row at PREFIX plus the depth of its node minus one,
  // which its bitmap gives later.
  reg [NUM_ROWS*WORD_W-1:0] logit_row_word;
  reg [NUM_ROWS*OFFSET_W-1:0] logit_row_token;
  reg [GROUP_W-1:0] logit_member;
  integer r;
  always @(*) begin
    logit_member = {GROUP_W{1'b0}};
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      logit_row_word[r*WORD_W+:WORD_W] = {1'b0, logit_first_word} + logit_member[WORD_W-1:0];
      logit_row_token[r*OFFSET_W+:OFFSET_W] = {
        {(OFFSET_W - R_TOKEN_W) {1'b0}}, rec_token[r*R_TOKEN_W+:R_TOKEN_W]
      };
      if (logit_member + 1'b1 == rec_group) begin
        logit_member = {GROUP_W{1'b0}};
      end else begin
        logit_member = logit_member + 1'b1;
      end
    end
  end

  // PASS SLOTS
  reg logit_slot_softcap_q[0:1];
  reg logit_slot_alibi_q[0:1];
  reg logit_slot_loads_q[0:1];
  reg [NUM_ROWS*WORD_W-1:0] logit_slot_word_q[0:1];
  reg [POS_W-1:0] logit_slot_base_q[0:1];  // QPOS, or PREFIX on a tree
  reg [NUM_ROWS*OFFSET_W-1:0] logit_slot_offset_q[0:1];
  reg [FP32_W-1:0] logit_slot_cap_q[0:1];
  reg [NUM_ROWS*FP32_W-1:0] logit_slot_slope_q[0:1];

  // SLOPE SELECT
  // A slope beat fills the rows whose word lies in it.
  wire [NUM_ROWS*WORD_W-1:0] logit_beat_word = logit_slot_word_q[logit_beat_slot];
  reg [NUM_ROWS-1:0] logit_slope_hit;
  reg [NUM_ROWS*FP32_W-1:0] logit_slope_pick;
  reg [WORD_W-1:0] logit_word;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      logit_word = logit_beat_word[r*WORD_W+:WORD_W];
      logit_slope_hit[r] = logit_slope_valid && (logit_word[LANE_W] == logit_beat_index);
      logit_slope_pick[r*FP32_W+:FP32_W] = logit_beat_data[logit_word[LANE_W-1:0]*FP32_W+:FP32_W];
    end
  end

  // SLOT WRITES
  // A pass slot is taken again only after its bank write, and its beats and
  // depths all arrive before that, so these writes never meet in one slot.
  // CAP and slopes are cleared when the slot is taken, so that a pass whose beats
  // never come (an aborted job) writes zeros, not stale or unknown values.
  always @(posedge clk) begin
    if (logit_capture) begin
      logit_slot_softcap_q[logit_capture_slot] <= rec_softcap;
      logit_slot_alibi_q[logit_capture_slot]   <= rec_alibi;
      logit_slot_loads_q[logit_capture_slot]   <= logit_capture_loads;
      logit_slot_word_q[logit_capture_slot]    <= logit_row_word;
      logit_slot_base_q[logit_capture_slot]    <= rec_tree ? rec_prefix : rec_qpos;
      logit_slot_offset_q[logit_capture_slot]  <= logit_row_token;
      logit_slot_cap_q[logit_capture_slot]     <= {FP32_W{1'b0}};
      logit_slot_slope_q[logit_capture_slot]   <= {NUM_ROWS * FP32_W{1'b0}};
    end
    if (logit_cap_valid) begin
      logit_slot_cap_q[logit_beat_slot] <= logit_beat_data[0+:FP32_W];
    end
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      if (logit_slope_hit[r]) begin
        logit_slot_slope_q[logit_beat_slot][r*FP32_W+:FP32_W] <= logit_slope_pick[r*FP32_W+:FP32_W];
      end
      if (logit_depth_we[r]) begin
        logit_slot_offset_q[logit_depth_slot][r*OFFSET_W+:OFFSET_W] <=
            logit_depth[r*OFFSET_W+:OFFSET_W];
      end
    end
  end

  // BANK STATE
  // Bank b is busy from the write of a pass until that pass's END has left
  // hh_logit. The free pulses come in pass order, as the writes do.
  reg [1:0] logit_busy_q;
  reg logit_free_ptr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logit_busy_q     <= 2'b00;
      logit_free_ptr_q <= 1'b0;
    end else begin
      if (logit_bank_free) begin
        logit_free_ptr_q <= ~logit_free_ptr_q;
      end
      if (logit_write) begin
        logit_busy_q[logit_write_bank] <= 1'b1;
      end
      if (logit_bank_free) begin
        logit_busy_q[logit_free_ptr_q] <= 1'b0;
      end
    end
  end

  assign logit_bank_idle = ~logit_busy_q;

  // BANK WRITE
  reg logit_cfg_we_q;
  reg logit_cap_we_q;
  reg logit_rows_we_q;
  reg logit_bank_q;
  reg logit_softcap_q;
  reg logit_alibi_q;
  reg [FP32_W-1:0] logit_cap_q;
  reg [NUM_ROWS*FP32_W-1:0] logit_slope_q;
  reg [NUM_ROWS*POS_W-1:0] logit_qpos_q;

  wire logit_write_loads = logit_slot_loads_q[logit_write_slot];
  wire [POS_W-1:0] logit_write_base = logit_slot_base_q[logit_write_slot];
  wire [NUM_ROWS*OFFSET_W-1:0] logit_write_offset = logit_slot_offset_q[logit_write_slot];

  reg [NUM_ROWS*POS_W-1:0] logit_write_qpos;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      logit_write_qpos[r*POS_W+:POS_W] = logit_write_base +
          {{(POS_W - OFFSET_W) {1'b0}}, logit_write_offset[r*OFFSET_W+:OFFSET_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logit_cfg_we_q  <= 1'b0;
      logit_cap_we_q  <= 1'b0;
      logit_rows_we_q <= 1'b0;
    end else begin
      logit_cfg_we_q  <= logit_write;
      logit_cap_we_q  <= logit_write && logit_write_loads && logit_slot_softcap_q[logit_write_slot];
      logit_rows_we_q <= logit_write && logit_write_loads && logit_slot_alibi_q[logit_write_slot];
    end
  end

  always @(posedge clk) begin
    if (logit_write) begin
      logit_bank_q    <= logit_write_bank;
      logit_softcap_q <= logit_slot_softcap_q[logit_write_slot];
      logit_alibi_q   <= logit_slot_alibi_q[logit_write_slot];
      logit_cap_q     <= logit_slot_cap_q[logit_write_slot];
      logit_slope_q   <= logit_slot_slope_q[logit_write_slot];
      logit_qpos_q    <= logit_write_qpos;
    end
  end

  // OUTPUTS
  assign deq_logit_cfg_we      = logit_cfg_we_q;
  assign deq_logit_cfg_bank    = logit_bank_q;
  assign deq_logit_cfg_softcap = logit_softcap_q;
  assign deq_logit_cfg_alibi   = logit_alibi_q;
  assign deq_logit_cap_we      = logit_cap_we_q;
  assign deq_logit_cap_bank    = logit_bank_q;
  assign deq_logit_cap         = logit_cap_q;
  assign deq_logit_slope_we    = {NUM_ROWS{logit_rows_we_q}};
  assign deq_logit_slope_bank  = logit_bank_q;
  assign deq_logit_slope       = logit_slope_q;
  assign deq_logit_qpos_we     = {NUM_ROWS{logit_rows_we_q}};
  assign deq_logit_qpos_bank   = logit_bank_q;
  assign deq_logit_qpos        = logit_qpos_q;

endmodule
