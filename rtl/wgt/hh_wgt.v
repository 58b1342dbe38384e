// Weight unit with the per-row recurrence and substream merge.
module hh_wgt #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    seq_wgt_rec_valid,
    wgt_rec_pop,
    seq_wgt_rec,
    score_valid,
    score_kind,
    score_tag,
    score_s,
    score_attend,
    score_qnonfinite,
    score_knonfinite,
    wgt_valid,
    wgt_kind,
    wgt_tag,
    wgt_sub,
    wgt_sub_b,
    wgt_op,
    wgt_attend,
    wgt_w,
    wgt_omw
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_stream.vh"
  `include "hh_pipe.vh"

  // MERGE SCHEDULE
  // Steps count cycles after the END item is taken. Every item that reads a word
  // follows its writer by at least OUT_OP_LAT.
  localparam SEQ_W = 5;
  localparam [SEQ_W-1:0] SEQ_MERGE_01 = 5'd3;
  localparam [SEQ_W-1:0] SEQ_MERGE_23 = 5'd5;
  localparam [SEQ_W-1:0] SEQ_MERGE_02 = 5'd14;
  localparam [SEQ_W-1:0] SEQ_SECOND_01 = 5'd18;
  localparam [SEQ_W-1:0] SEQ_SECOND_23 = 5'd20;
  localparam [SEQ_W-1:0] SEQ_SECOND_02 = 5'd29;
  localparam [SEQ_W-1:0] SEQ_END = 5'd31;
  localparam PIPE_DEPTH = WGT_LAT - 1;  // stages before the output register

  // OUTPUT SELECT (hh_wgt_row)
  localparam [1:0] SEL_PIPE = 2'd0;
  localparam [1:0] SEL_SECOND = 2'd1;
  localparam [1:0] SEL_END = 2'd2;

  input clk;
  input rst_n;

  // PASS RECORD
  input seq_wgt_rec_valid;
  output wgt_rec_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Head dimension only
  input [REC_W-1:0] seq_wgt_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // SCORES
  input score_valid;
  input [KIND_W-1:0] score_kind;
  input [TAG_W-1:0] score_tag;
  input [NUM_ROWS*FP32_W-1:0] score_s;
  input [NUM_ROWS-1:0] score_attend;
  input [NUM_ROWS-1:0] score_qnonfinite;
  input score_knonfinite;

  // WEIGHT ITEMS
  output reg wgt_valid;
  output reg [KIND_W-1:0] wgt_kind;
  output reg [TAG_W-1:0] wgt_tag;
  output reg [1:0] wgt_sub;
  output reg [1:0] wgt_sub_b;
  output [NUM_ROWS*OP_W-1:0] wgt_op;
  output [NUM_ROWS-1:0] wgt_attend;
  output [NUM_ROWS*FP32_W-1:0] wgt_w;
  output [NUM_ROWS*FP32_W-1:0] wgt_omw;

  // INPUT DECODE
  wire in_key = score_valid && (score_kind == KIND_DATA);
  wire in_start = score_valid && (score_kind == KIND_START);
  wire in_end = score_valid && (score_kind == KIND_END);

  assign wgt_rec_pop = in_start && seq_wgt_rec_valid;

  // SUBSTREAM DEALING
  // S is 4 divided by ceil(d / DOT_WIDTH), the chunks of a key.
  localparam DOT_BITS = $clog2(DOT_WIDTH);
  localparam [3:0] DOT_LOG2 = DOT_BITS[3:0];
  localparam [3:0] D64_LOG2 = 4'd6;

  wire [HD_W-1:0] rec_hd = seq_wgt_rec[R_HD_LSB+:HD_W];
  wire [3:0] d_log2 = D64_LOG2 + {{(4 - HD_W) {1'b0}}, rec_hd};
  wire [3:0] chunk_log2 = (d_log2 > DOT_LOG2) ? (d_log2 - DOT_LOG2) : 4'd0;
  wire [1:0] sub_mask = (chunk_log2 == 4'd0) ? 2'b11 : (chunk_log2 == 4'd1) ? 2'b01 : 2'b00;

  reg [1:0] sub_mask_q;
  reg [1:0] key_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_mask_q  <= 2'b11;
      key_count_q <= 2'd0;
    end else if (in_start) begin
      sub_mask_q  <= sub_mask;
      key_count_q <= 2'd0;
    end else if (in_key) begin
      key_count_q <= key_count_q + 2'd1;
    end
  end

  wire [1:0] key_sub = key_count_q & sub_mask_q;

  // MERGE SEQUENCER
  reg seq_busy_q;
  reg [SEQ_W-1:0] seq_count_q;
  reg [TAG_W-1:0] seq_tag_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_busy_q  <= 1'b0;
      seq_count_q <= {SEQ_W{1'b0}};
      seq_tag_q   <= {TAG_W{1'b0}};
    end else if (in_end) begin
      seq_busy_q  <= 1'b1;
      seq_count_q <= {SEQ_W{1'b0}};
      seq_tag_q   <= score_tag;
    end else if (seq_busy_q) begin
      seq_count_q <= seq_count_q + 1'b1;
      if (seq_count_q == SEQ_END) begin
        seq_busy_q <= 1'b0;
      end
    end
  end

  wire seq_at_01 = seq_busy_q && (seq_count_q == SEQ_MERGE_01);
  wire seq_at_23 = seq_busy_q && (seq_count_q == SEQ_MERGE_23);
  wire seq_at_02 = seq_busy_q && (seq_count_q == SEQ_MERGE_02);
  wire merge_now = seq_at_01 || seq_at_23 || seq_at_02;
  wire [1:0] merge_sub = seq_at_23 ? 2'd2 : 2'd0;
  wire [1:0] merge_sub_b = seq_at_01 ? 2'd1 : seq_at_23 ? 2'd3 : 2'd2;
  wire merge_slot = seq_at_23;

  wire second_now = seq_busy_q && ((seq_count_q == SEQ_SECOND_01) ||
      (seq_count_q == SEQ_SECOND_23) || (seq_count_q == SEQ_SECOND_02));
  wire second_slot = (seq_count_q == SEQ_SECOND_23);
  wire [1:0] second_sub = (seq_count_q == SEQ_SECOND_23) ? 2'd2 : 2'd0;
  wire [1:0] second_sub_b = (seq_count_q == SEQ_SECOND_01) ? 2'd1 :
      (seq_count_q == SEQ_SECOND_23) ? 2'd3 : 2'd2;
  wire end_now = seq_busy_q && (seq_count_q == SEQ_END);

  // ITEM PIPELINE
  // END is held back and sent by the merge sequencer. Every other item travels
  // WGT_LAT cycles.
  wire item_in = in_key || in_start || (score_valid && (score_kind == KIND_JOB_END)) || merge_now;

  reg [PIPE_DEPTH-1:0] pipe_valid_q;
  reg [PIPE_DEPTH-1:0] pipe_merge_q;
  reg [PIPE_DEPTH-1:0] pipe_slot_q;
  reg [PIPE_DEPTH*KIND_W-1:0] pipe_kind_q;
  reg [PIPE_DEPTH*TAG_W-1:0] pipe_tag_q;
  reg [PIPE_DEPTH*2-1:0] pipe_sub_q;
  reg [PIPE_DEPTH*2-1:0] pipe_sub_b_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {PIPE_DEPTH{1'b0}};
      pipe_merge_q <= {PIPE_DEPTH{1'b0}};
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_DEPTH-2:0], item_in};
      pipe_merge_q <= {pipe_merge_q[PIPE_DEPTH-2:0], merge_now};
    end
  end

  always @(posedge clk) begin
    pipe_slot_q <= {pipe_slot_q[PIPE_DEPTH-2:0], merge_slot};
    pipe_kind_q <= {pipe_kind_q[(PIPE_DEPTH-1)*KIND_W-1:0], merge_now ? KIND_DATA : score_kind};
    pipe_tag_q <= {pipe_tag_q[(PIPE_DEPTH-1)*TAG_W-1:0], merge_now ? seq_tag_q : score_tag};
    pipe_sub_q <= {
      pipe_sub_q[(PIPE_DEPTH-1)*2-1:0], merge_now ? merge_sub : in_key ? key_sub : 2'd0
    };
    pipe_sub_b_q <= {pipe_sub_b_q[(PIPE_DEPTH-1)*2-1:0], merge_now ? merge_sub_b : 2'd0};
  end

  wire pipe_out_valid = pipe_valid_q[PIPE_DEPTH-1];
  wire pipe_out_merge = pipe_merge_q[PIPE_DEPTH-1];

  // OUTPUT REGISTER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_valid <= 1'b0;
      wgt_kind  <= KIND_DATA;
      wgt_tag   <= {TAG_W{1'b0}};
      wgt_sub   <= 2'd0;
      wgt_sub_b <= 2'd0;
    end else if (second_now) begin
      wgt_valid <= 1'b1;
      wgt_kind  <= KIND_DATA;
      wgt_tag   <= seq_tag_q;
      wgt_sub   <= second_sub;
      wgt_sub_b <= second_sub_b;
    end else if (end_now) begin
      wgt_valid <= 1'b1;
      wgt_kind  <= KIND_END;
      wgt_tag   <= seq_tag_q;
      wgt_sub   <= 2'd0;
      wgt_sub_b <= 2'd0;
    end else begin
      wgt_valid <= pipe_out_valid;
      wgt_kind  <= pipe_kind_q[(PIPE_DEPTH-1)*KIND_W+:KIND_W];
      wgt_tag   <= pipe_tag_q[(PIPE_DEPTH-1)*TAG_W+:TAG_W];
      wgt_sub   <= pipe_sub_q[(PIPE_DEPTH-1)*2+:2];
      wgt_sub_b <= pipe_sub_b_q[(PIPE_DEPTH-1)*2+:2];
    end
  end

  wire [1:0] out_sel = second_now ? SEL_SECOND : end_now ? SEL_END : SEL_PIPE;
  wire slot_write = pipe_out_valid && pipe_out_merge;
  wire slot_index = pipe_slot_q[PIPE_DEPTH-1];

  // ROWS
  genvar r;
  generate
    for (r = 0; r < NUM_ROWS; r = r + 1) begin : g_row
      hh_wgt_row #(
          .NUM_ROWS(NUM_ROWS)
      ) u_row (
          .clk       (clk),
          .rst_n     (rst_n),
          .in_start  (in_start),
          .in_key    (in_key),
          .in_merge  (merge_now),
          .in_sub    (merge_now ? merge_sub : key_sub),
          .in_sub_b  (merge_sub_b),
          .in_s      (score_s[r*FP32_W+:FP32_W]),
          .in_attend (score_attend[r]),
          .in_qflag  (score_qnonfinite[r]),
          .in_kflag  (score_knonfinite),
          .out_sel   (out_sel),
          .out_slot  (second_slot),
          .slot_write(slot_write),
          .slot_index(slot_index),
          .row_op    (wgt_op[r*OP_W+:OP_W]),
          .row_attend(wgt_attend[r]),
          .row_w     (wgt_w[r*FP32_W+:FP32_W]),
          .row_omw   (wgt_omw[r*FP32_W+:FP32_W])
      );
    end
  endgenerate

endmodule
