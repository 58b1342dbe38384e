// Tree-mask bitmap unpack and per-row lower bounds.
module hh_deq_tree #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    tree_capture,
    tree_capture_slot,
    seq_deq_rec,
    tree_beat_valid,
    tree_beat_keep,
    tree_beat_last,
    tree_beat_slot,
    tree_beat_bank,
    tree_beat_index,
    tree_beat_data,
    tree_done,
    tree_done_slot,
    tree_depth_we,
    tree_depth_slot,
    tree_depth,
    deq_tree_we,
    deq_tree_bank,
    deq_tree_bitmap,
    deq_tree_lo
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  // LOCAL SIZES
  localparam WORD_IDX_W = R_MWORD_W;  // bitmap word within the burst, 0 to 63
  localparam LANE_W = 2;  // word within a 32-byte beat
  localparam BEAT_IDX_W = WORD_IDX_W - LANE_W;  // beat within the burst, 0 to 15
  localparam COUNT_W = TSIZE_W;  // set bits of one bitmap, 0 to 64
  localparam SUM_W = POS_W + 1;  // signed lower-bound sum
  localparam DEPTH_W = COUNT_W - 1;  // depth of a node minus one, 0 to 63

  input clk;
  input rst_n;

  // PASS CAPTURE AT THE RECORD POP
  input tree_capture;
  input tree_capture_slot;
  /* verilator lint_off UNUSEDSIGNAL */  // tree fields only
  input [REC_W-1:0] seq_deq_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // BITMAP BEATS
  input tree_beat_valid;
  input tree_beat_keep;  // response good and job not aborted
  input tree_beat_last;
  input tree_beat_slot;
  input tree_beat_bank;
  input [ROPE_MBEAT_W-1:0] tree_beat_index;
  input [M_DATA_W-1:0] tree_beat_data;

  // BURST DONE, WITH ITS ROWS WRITTEN
  output tree_done;
  output tree_done_slot;

  // DEPTH OF EACH ROW'S NODE, WITH THE ROW WRITES
  output [NUM_ROWS-1:0] tree_depth_we;
  output tree_depth_slot;
  output [NUM_ROWS*DEPTH_W-1:0] tree_depth;  // set bits below N, at least 1, minus one

  // ROW WRITES TO THE QUERY BANKS
  output [NUM_ROWS-1:0] deq_tree_we;
  output deq_tree_bank;
  output [NUM_ROWS*MASK_WORD_W-1:0] deq_tree_bitmap;
  output [NUM_ROWS*POS_W-1:0] deq_tree_lo;

  // RECORD FIELDS
  wire [NUM_ROWS-1:0] rec_rows = seq_deq_rec[R_ROWS_LSB+:NUM_ROWS];
  wire [NUM_ROWS*R_TOKEN_W-1:0] rec_token = seq_deq_rec[R_TOKEN_LSB+:NUM_ROWS*R_TOKEN_W];
  wire [TSIZE_W-1:0] rec_tsize = seq_deq_rec[R_TSIZE_LSB+:TSIZE_W];
  wire [POS_W-1:0] rec_prefix = seq_deq_rec[R_PREFIX_LSB+:POS_W];
  wire [POS_W-1:0] rec_window = seq_deq_rec[R_WINDOW_LSB+:POS_W];
  wire [WORD_IDX_W-1:0] rec_first_word = seq_deq_rec[R_MWORD_LSB+:R_MWORD_W];

  wire [SUM_W-1:0] tree_base = {1'b0, rec_prefix} - {1'b0, rec_window};

  // PASS SLOTS
  reg [NUM_ROWS*R_TOKEN_W-1:0] tree_slot_token_q[0:1];
  reg [NUM_ROWS-1:0] tree_slot_rows_q[0:1];
  reg [WORD_IDX_W-1:0] tree_slot_word_q[0:1];  // word of token 0 in the burst
  reg [TSIZE_W-1:0] tree_slot_tsize_q[0:1];
  reg [SUM_W-1:0] tree_slot_base_q[0:1];  // PREFIX - W
  reg tree_slot_windowed_q[0:1];

  always @(posedge clk) begin
    if (tree_capture) begin
      tree_slot_token_q[tree_capture_slot]    <= rec_token;
      tree_slot_rows_q[tree_capture_slot]     <= rec_rows;
      tree_slot_word_q[tree_capture_slot]     <= rec_first_word;
      tree_slot_tsize_q[tree_capture_slot]    <= rec_tsize;
      tree_slot_base_q[tree_capture_slot]     <= tree_base;
      tree_slot_windowed_q[tree_capture_slot] <= (rec_window != {POS_W{1'b0}});
    end
  end

  // STAGE 1: WORD SELECT AND MASK
  reg tree_valid_s1;
  reg tree_last_s1;
  reg tree_slot_s1;
  reg tree_bank_s1;
  reg [NUM_ROWS-1:0] tree_we_s1;
  reg [NUM_ROWS*MASK_WORD_W-1:0] tree_bits_s1;
  reg [SUM_W-1:0] tree_base_s1;
  reg tree_windowed_s1;

  wire [NUM_ROWS*R_TOKEN_W-1:0] tree_beat_token = tree_slot_token_q[tree_beat_slot];
  wire [NUM_ROWS-1:0] tree_beat_rows = tree_slot_rows_q[tree_beat_slot];
  wire [WORD_IDX_W-1:0] tree_beat_first_word = tree_slot_word_q[tree_beat_slot];
  wire [TSIZE_W-1:0] tree_beat_tsize = tree_slot_tsize_q[tree_beat_slot];

  // Row r takes word first word + token of the burst, and bits at or above N are cleared.
  reg [WORD_IDX_W-1:0] tree_word;
  reg [NUM_ROWS-1:0] tree_hit;
  reg [NUM_ROWS*MASK_WORD_W-1:0] tree_lane;
  reg [MASK_WORD_W-1:0] tree_beat_below;
  integer r;
  integer b;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      tree_word = tree_beat_first_word +
          {{(WORD_IDX_W - R_TOKEN_W) {1'b0}}, tree_beat_token[r*R_TOKEN_W+:R_TOKEN_W]};
      tree_hit[r] = tree_beat_rows[r] && (tree_word[LANE_W+:BEAT_IDX_W] == tree_beat_index);
      tree_lane[r*MASK_WORD_W+:MASK_WORD_W] =
          tree_beat_data[tree_word[0+:LANE_W]*MASK_WORD_W+:MASK_WORD_W];
    end
    for (b = 0; b < MASK_WORD_W; b = b + 1) begin
      tree_beat_below[b] = (b < tree_beat_tsize);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_valid_s1 <= 1'b0;
      tree_last_s1  <= 1'b0;
      tree_we_s1    <= {NUM_ROWS{1'b0}};
    end else begin
      tree_valid_s1 <= tree_beat_valid;
      tree_last_s1  <= tree_beat_valid && tree_beat_last;
      tree_we_s1    <= tree_hit & {NUM_ROWS{tree_beat_valid && tree_beat_keep}};
    end
  end

  always @(posedge clk) begin
    if (tree_beat_valid) begin
      tree_slot_s1     <= tree_beat_slot;
      tree_bank_s1     <= tree_beat_bank;
      tree_bits_s1     <= tree_lane & {NUM_ROWS{tree_beat_below}};
      tree_base_s1     <= tree_slot_base_q[tree_beat_slot];
      tree_windowed_s1 <= tree_slot_windowed_q[tree_beat_slot];
    end
  end

  // STAGE 2: SET-BIT COUNT
  reg tree_last_s2;
  reg tree_slot_s2;
  reg tree_bank_s2;
  reg [NUM_ROWS-1:0] tree_we_s2;
  reg [NUM_ROWS*MASK_WORD_W-1:0] tree_bits_s2;
  reg [NUM_ROWS*COUNT_W-1:0] tree_count_s2;
  reg [SUM_W-1:0] tree_base_s2;
  reg tree_windowed_s2;

  wire [NUM_ROWS*COUNT_W-1:0] tree_count;
  genvar g;
  generate
    for (g = 0; g < NUM_ROWS; g = g + 1) begin : g_count
      hh_deq_popcount u_popcount (
          .bits (tree_bits_s1[g*MASK_WORD_W+:MASK_WORD_W]),
          .count(tree_count[g*COUNT_W+:COUNT_W])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_last_s2 <= 1'b0;
      tree_we_s2   <= {NUM_ROWS{1'b0}};
    end else begin
      tree_last_s2 <= tree_last_s1;
      tree_we_s2   <= tree_we_s1;
    end
  end

  always @(posedge clk) begin
    if (tree_valid_s1) begin
      tree_slot_s2     <= tree_slot_s1;
      tree_bank_s2     <= tree_bank_s1;
      tree_bits_s2     <= tree_bits_s1;
      tree_count_s2    <= tree_count;
      tree_base_s2     <= tree_base_s1;
      tree_windowed_s2 <= tree_windowed_s1;
    end
  end

  // STAGE 3: ROW LOWER BOUND
  // lo_r = max(0, PREFIX + c_r - W) with c_r at least 1, and 0 without a window
  reg [NUM_ROWS*POS_W-1:0] tree_lo;
  reg [NUM_ROWS*DEPTH_W-1:0] tree_depth_m1;
  reg [COUNT_W-1:0] tree_c;
  reg [SUM_W-1:0] tree_sum;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      tree_c = tree_count_s2[r*COUNT_W+:COUNT_W];
      if (tree_c == {COUNT_W{1'b0}}) begin
        tree_c = {{(COUNT_W - 1) {1'b0}}, 1'b1};
      end
      tree_sum = tree_base_s2 + {{(SUM_W - COUNT_W) {1'b0}}, tree_c};
      tree_lo[r*POS_W+:POS_W] = (tree_windowed_s2 && !tree_sum[SUM_W-1]) ?
          tree_sum[POS_W-1:0] : {POS_W{1'b0}};
      // c_r - 1 is 0 to 63, so six bits of c_r give it exactly
      tree_depth_m1[r*DEPTH_W+:DEPTH_W] = tree_c[DEPTH_W-1:0] - 1'b1;
    end
  end

  reg [NUM_ROWS-1:0] tree_we_q;
  reg tree_bank_q;
  reg [NUM_ROWS*MASK_WORD_W-1:0] tree_bitmap_q;
  reg [NUM_ROWS*POS_W-1:0] tree_lo_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tree_we_q <= {NUM_ROWS{1'b0}};
    end else begin
      tree_we_q <= tree_we_s2;
    end
  end

  always @(posedge clk) begin
    if (|tree_we_s2) begin
      tree_bank_q   <= tree_bank_s2;
      tree_bitmap_q <= tree_bits_s2;
      tree_lo_q     <= tree_lo;
    end
  end

  // OUTPUTS
  // The burst counts as done in the cycle its last rows reach the write registers,
  // so the pass credit follows the bank writes as it does for query beats.
  assign tree_done       = tree_last_s2;
  assign tree_done_slot  = tree_slot_s2;
  assign tree_depth_we   = tree_we_s2;
  assign tree_depth_slot = tree_slot_s2;
  assign tree_depth      = tree_depth_m1;

  assign deq_tree_we     = tree_we_q;
  assign deq_tree_bank   = tree_bank_q;
  assign deq_tree_bitmap = tree_bitmap_q;
  assign deq_tree_lo     = tree_lo_q;

endmodule
