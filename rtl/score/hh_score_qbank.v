// Two query banks in flops, with the tree-mask bitmaps and row bounds beside them.
module hh_score_qbank #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    deq_q_we,
    deq_q_bank,
    deq_q_row,
    deq_q_beat,
    deq_q_data,
    deq_q_nonfinite,
    deq_tree_we,
    deq_tree_bank,
    deq_tree_bitmap,
    deq_tree_lo,
    score_clear,
    score_clear_bank,
    score_rd_bank,
    score_rd_sel,
    score_rd_rows,
    score_rd_query,
    score_rd_nonfinite,
    score_rd_bitmap,
    score_lo_bank,
    score_rd_lo
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  localparam ROW_ELEMS = 256;  // largest head dimension
  localparam ROW_BEATS = ROW_ELEMS * BF16_W / M_DATA_W;
  localparam ELEM_W = BF16_W;
  localparam CHUNK_W = DOT_WIDTH * ELEM_W;
  localparam QSEL_W = 4;

  input clk;
  input rst_n;

  // WRITE PORT
  input deq_q_we;
  input deq_q_bank;
  input [ROW_W-1:0] deq_q_row;
  input [QBEAT_W-1:0] deq_q_beat;
  input [M_DATA_W-1:0] deq_q_data;
  input deq_q_nonfinite;
  input [NUM_ROWS-1:0] deq_tree_we;
  input deq_tree_bank;
  input [NUM_ROWS*MASK_WORD_W-1:0] deq_tree_bitmap;
  input [NUM_ROWS*POS_W-1:0] deq_tree_lo;

  // FLAG CLEAR ON RELEASE
  input score_clear;
  input score_clear_bank;

  // READ PORT
  input score_rd_bank;
  input [NUM_ROWS*QSEL_W-1:0] score_rd_sel;  // one-hot {bank, chunk} per row, zero when inactive
  input [NUM_ROWS-1:0] score_rd_rows;  // rows of the pass, for the flags
  output [NUM_ROWS*DOT_WIDTH*ELEM_W-1:0] score_rd_query;
  output [NUM_ROWS-1:0] score_rd_nonfinite;
  output [NUM_ROWS*MASK_WORD_W-1:0] score_rd_bitmap;
  input score_lo_bank;  // bank of the pass being started
  output [NUM_ROWS*POS_W-1:0] score_rd_lo;

  // QUERY NON-FINITE FLAGS
  reg [NUM_ROWS-1:0] score_qnf_q[0:1];
  integer b;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        score_qnf_q[b] <= {NUM_ROWS{1'b0}};
      end
    end else begin
      if (score_clear) begin
        score_qnf_q[score_clear_bank] <= {NUM_ROWS{1'b0}};
      end
      if (deq_q_we && deq_q_nonfinite) begin
        score_qnf_q[deq_q_bank][deq_q_row] <= 1'b1;
      end
    end
  end

  assign score_rd_nonfinite = score_qnf_q[score_rd_bank] & score_rd_rows;

  // TREE-MASK ROWS
  // Only the rows of a tree pass are written, and only a tree pass reads them.
  reg [NUM_ROWS*MASK_WORD_W-1:0] score_bitmap_q[0:1];
  reg [NUM_ROWS*POS_W-1:0] score_lo_q[0:1];
  integer t;
  always @(posedge clk) begin
    for (t = 0; t < NUM_ROWS; t = t + 1) begin
      if (deq_tree_we[t]) begin
        score_bitmap_q[deq_tree_bank][t*MASK_WORD_W+:MASK_WORD_W] <=
            deq_tree_bitmap[t*MASK_WORD_W+:MASK_WORD_W];
        score_lo_q[deq_tree_bank][t*POS_W+:POS_W] <= deq_tree_lo[t*POS_W+:POS_W];
      end
    end
  end

  assign score_rd_bitmap = score_bitmap_q[score_rd_bank];
  assign score_rd_lo = score_lo_q[score_lo_bank];

  // STORAGE
  // Each bank row is its own 4,096-bit array of 16 beats.
  genvar r;
  genvar k;
  genvar j;
  generate
    for (r = 0; r < NUM_ROWS; r = r + 1) begin : g_row
      for (k = 0; k < 2; k = k + 1) begin : g_bank
        reg [M_DATA_W-1:0] beat_q[0:ROW_BEATS-1];
        wire [ROW_ELEMS*ELEM_W-1:0] bits;
        always @(posedge clk) begin
          if (deq_q_we && (deq_q_bank == k) && (deq_q_row == r)) begin
            beat_q[deq_q_beat] <= deq_q_data;
          end
        end
        for (j = 0; j < ROW_BEATS; j = j + 1) begin : g_beat
          assign bits[j*M_DATA_W+:M_DATA_W] = beat_q[j];
        end
      end

      // One-hot AND-OR select
      wire [QSEL_W-1:0] sel = score_rd_sel[r*QSEL_W+:QSEL_W];
      assign score_rd_query[r*CHUNK_W+:CHUNK_W] =
          (g_bank[0].bits[0+:CHUNK_W] & {CHUNK_W{sel[0]}}) |
          (g_bank[0].bits[CHUNK_W+:CHUNK_W] & {CHUNK_W{sel[1]}}) |
          (g_bank[1].bits[0+:CHUNK_W] & {CHUNK_W{sel[2]}}) |
          (g_bank[1].bits[CHUNK_W+:CHUNK_W] & {CHUNK_W{sel[3]}});
    end
  endgenerate

endmodule
