// Output update array with the pass read-out.
module hh_out #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    seq_out_rec_valid,
    out_rec_pop,
    seq_out_rec,
    deq_v_valid,
    deq_v_chunk,
    deq_v_elem,
    deq_v_scale,
    deq_v_nonfinite,
    wgt_valid,
    wgt_kind,
    wgt_tag,
    wgt_sub,
    wgt_sub_b,
    wgt_op,
    wgt_attend,
    wgt_w,
    wgt_omw,
    out_rd_valid,
    mrg_rd_ready,
    out_rd_kind,
    out_rd_tag,
    out_rd_row,
    out_rd_slice,
    out_rd_last,
    out_rd_data,
    out_rd_s,
    out_rd_lnw,
    out_rd_empty,
    out_rd_poison,
    out_release
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  input clk;
  input rst_n;

  // PASS RECORD
  // Head dimension only
  /* verilator lint_off UNUSEDSIGNAL */
  input seq_out_rec_valid;
  output out_rec_pop;
  input [REC_W-1:0] seq_out_rec;
  /* verilator lint_on UNUSEDSIGNAL */

  // DECODED VALUES
  input deq_v_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The chunk order is fixed by the key timing and only checked.
  input deq_v_chunk;
  /* verilator lint_on UNUSEDSIGNAL */
  input [DOT_WIDTH*DEC_W-1:0] deq_v_elem;
  input [FP32_W-1:0] deq_v_scale;
  input deq_v_nonfinite;

  // WEIGHT ITEMS
  input wgt_valid;
  input [KIND_W-1:0] wgt_kind;
  input [TAG_W-1:0] wgt_tag;
  input [1:0] wgt_sub;
  input [1:0] wgt_sub_b;
  input [NUM_ROWS*OP_W-1:0] wgt_op;
  input [NUM_ROWS-1:0] wgt_attend;
  input [NUM_ROWS*FP32_W-1:0] wgt_w;
  input [NUM_ROWS*FP32_W-1:0] wgt_omw;

  // STATE READ-OUT
  output out_rd_valid;
  input mrg_rd_ready;
  output [KIND_W-1:0] out_rd_kind;
  output [TAG_W-1:0] out_rd_tag;
  output [ROW_W-1:0] out_rd_row;
  output [SLICE_W-1:0] out_rd_slice;
  output out_rd_last;
  output [RD_LANES*FP32_W-1:0] out_rd_data;
  output [FP32_W-1:0] out_rd_s;
  output [FP32_W-1:0] out_rd_lnw;
  output out_rd_empty;
  output out_rd_poison;
  output out_release;

  localparam ISSUE_TO_PROD = 2;  // s1 to s3, the w x v_scale product
  localparam LOOP_LAT = 4;  // s4 to s7, read to write
  localparam PIPE_STAGES = 1 + ISSUE_TO_PROD + LOOP_LAT;
  localparam MARK_W = KIND_W + TAG_W;
  localparam MARK_DEPTH = 8;  // one START and every job end in flight
  localparam [ROW_W-1:0] LAST_ROW = NUM_ROWS[ROW_W-1:0] - 1'b1;
  localparam [SLICE_W-1:0] SLICE_LAST_64 = 3'd1;
  localparam [SLICE_W-1:0] SLICE_LAST_128 = 3'd3;
  localparam [SLICE_W-1:0] SLICE_LAST_256 = 3'd7;

  genvar r;

  // PASS PARAMETERS
  reg two_chunks_q;
  reg [SLICE_W-1:0] slice_last_q;

  wire item_data = wgt_valid && (wgt_kind == KIND_DATA);
  wire item_start = wgt_valid && (wgt_kind == KIND_START);
  wire item_end = wgt_valid && (wgt_kind == KIND_END);
  wire item_mark = wgt_valid && (wgt_kind != KIND_DATA);
  wire [HD_W-1:0] rec_hd = seq_out_rec[R_HD_LSB+:HD_W];

  assign out_rec_pop = item_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      two_chunks_q <= 1'b0;
      slice_last_q <= SLICE_LAST_128;
    end else if (item_start) begin
      two_chunks_q <= (rec_hd == HD_256);
      case (rec_hd)
        HD_64:   slice_last_q <= SLICE_LAST_64;
        HD_256:  slice_last_q <= SLICE_LAST_256;
        default: slice_last_q <= SLICE_LAST_128;
      endcase
    end
  end

  // SECOND CHUNK REPLAY
  // At d = 256 an item is issued twice on consecutive cycles, once per V chunk.
  reg replay_q;
  reg [1:0] hold_sub_q;
  reg [1:0] hold_sub_b_q;
  reg [NUM_ROWS*OP_W-1:0] hold_op_q;
  reg [NUM_ROWS-1:0] hold_attend_q;
  reg [NUM_ROWS*FP32_W-1:0] hold_w_q;
  reg [NUM_ROWS*FP32_W-1:0] hold_omw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q <= 1'b0;
    end else begin
      replay_q <= item_data && two_chunks_q && !replay_q;
    end
  end

  always @(posedge clk) begin
    if (item_data && !replay_q) begin
      hold_sub_q    <= wgt_sub;
      hold_sub_b_q  <= wgt_sub_b;
      hold_op_q     <= wgt_op;
      hold_attend_q <= wgt_attend;
      hold_w_q      <= wgt_w;
      hold_omw_q    <= wgt_omw;
    end
  end

  // ISSUE
  wire issue_valid = replay_q || item_data;
  wire [1:0] issue_sub = replay_q ? hold_sub_q : wgt_sub;
  wire [1:0] issue_sub_b = replay_q ? hold_sub_b_q : wgt_sub_b;
  wire [NUM_ROWS*OP_W-1:0] issue_op = replay_q ? hold_op_q : wgt_op;
  wire [NUM_ROWS-1:0] issue_attend = replay_q ? hold_attend_q : wgt_attend;
  wire [NUM_ROWS*FP32_W-1:0] issue_w = replay_q ? hold_w_q : wgt_w;
  wire [NUM_ROWS*FP32_W-1:0] issue_omw = replay_q ? hold_omw_q : wgt_omw;

  // State word to update
  wire [1:0] issue_word = two_chunks_q ? {issue_sub[0], replay_q} : issue_sub;
  wire [1:0] issue_word_b = two_chunks_q ? {issue_sub_b[0], replay_q} : issue_sub_b;

  reg issue_valid_s1;
  reg clear_s1;
  reg [1:0] word_s1;
  reg [1:0] word_b_s1;
  reg [NUM_ROWS*OP_W-1:0] op_s1;
  reg [NUM_ROWS*FP32_W-1:0] w_s1;
  reg [NUM_ROWS*FP32_W-1:0] omw_s1;
  reg [FP32_W-1:0] v_scale_s1;
  wire [NUM_ROWS*FP32_W-1:0] w_s0 = issue_valid ? issue_w : w_s1;
  wire [FP32_W-1:0] v_scale_s0 = issue_valid ? deq_v_scale : v_scale_s1;
  reg [DOT_WIDTH*DEC_W-1:0] v_elem_s1;
  reg [DOT_WIDTH*DEC_W-1:0] v_elem_s2;
  reg [DOT_WIDTH*DEC_W-1:0] v_elem_s3;
  reg [PIPE_STAGES-2:0] busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_s1 <= 1'b0;
      clear_s1       <= 1'b0;
      op_s1          <= {NUM_ROWS * OP_W{1'b0}};
      busy_q         <= {(PIPE_STAGES - 1) {1'b0}};
    end else begin
      issue_valid_s1 <= issue_valid;
      clear_s1       <= item_start;
      op_s1          <= issue_valid ? issue_op : {NUM_ROWS * OP_W{1'b0}};
      busy_q         <= {busy_q[PIPE_STAGES-3:0], issue_valid_s1};
    end
  end

  // Operand flops need no reset because their rows hold when the op is OP_HOLD.
  always @(posedge clk) begin
    if (issue_valid) begin
      word_s1    <= issue_word;
      word_b_s1  <= issue_word_b;
      w_s1       <= issue_w;
      omw_s1     <= issue_omw;
      v_scale_s1 <= deq_v_scale;
      v_elem_s1  <= deq_v_elem;
    end
    v_elem_s2 <= v_elem_s1;
    v_elem_s3 <= v_elem_s2;
  end

  // V POISON
  reg [NUM_ROWS-1:0] v_poison_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v_poison_q <= {NUM_ROWS{1'b0}};
    end else if (item_start) begin
      v_poison_q <= {NUM_ROWS{1'b0}};
    end else if (issue_valid && deq_v_valid && deq_v_nonfinite) begin
      v_poison_q <= v_poison_q | issue_attend;
    end
  end

  // FINAL ROW STATE
  reg [NUM_ROWS*FP32_W-1:0] fin_s_q;
  reg [NUM_ROWS*FP32_W-1:0] fin_lnw_q;
  reg [NUM_ROWS-1:0] fin_empty_q;
  reg [NUM_ROWS-1:0] fin_poison_q;

  always @(posedge clk) begin
    if (item_end) begin
      fin_s_q   <= wgt_w;
      fin_lnw_q <= wgt_omw;
    end
  end

  integer i;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fin_empty_q  <= {NUM_ROWS{1'b0}};
      fin_poison_q <= {NUM_ROWS{1'b0}};
    end else if (item_end) begin
      for (i = 0; i < NUM_ROWS; i = i + 1) begin
        fin_empty_q[i]  <= wgt_op[i*OP_W+FIN_EMPTY_BIT];
        fin_poison_q[i] <= wgt_op[i*OP_W+FIN_POISON_BIT];
      end
    end
  end

  // ROW ARRAYS
  wire [SLICE_W-1:0] rd_slice;
  wire [NUM_ROWS*RD_LANES*FP32_W-1:0] row_rd_data;

  generate
    for (r = 0; r < NUM_ROWS; r = r + 1) begin : g_row
      hh_out_row #(
          .NUM_ROWS (NUM_ROWS),
          .DOT_WIDTH(DOT_WIDTH)
      ) u_row (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear_s1   (clear_s1),
          .op_s1      (op_s1[r*OP_W+:OP_W]),
          .word_s1    (word_s1),
          .word_b_s1  (word_b_s1),
          .w_s0       (w_s0[r*FP32_W+:FP32_W]),
          .w_s1       (w_s1[r*FP32_W+:FP32_W]),
          .omw_s1     (omw_s1[r*FP32_W+:FP32_W]),
          .v_scale_s0 (v_scale_s0),
          .v_elem_s3  (v_elem_s3),
          .rd_slice   (rd_slice),
          .row_rd_data(row_rd_data[r*RD_LANES*FP32_W+:RD_LANES*FP32_W])
      );
    end
  endgenerate

  // MARKER QUEUE
  wire mark_valid;
  wire mark_pop;
  wire [MARK_W-1:0] mark_head;
  // The queue has room for every marker in flight, which the checker asserts.
  /* verilator lint_off UNUSEDSIGNAL */
  wire mark_ready;
  wire [$clog2(MARK_DEPTH+1)-1:0] mark_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_marks (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_mark),
      .in_ready (mark_ready),
      .in_data  ({wgt_kind, wgt_tag}),
      .out_valid(mark_valid),
      .out_ready(mark_pop),
      .out_data (mark_head),
      .count    (mark_count)
  );

  wire [KIND_W-1:0] head_kind = mark_head[TAG_W+:KIND_W];
  wire [TAG_W-1:0] head_tag = mark_head[0+:TAG_W];
  wire head_is_end = (head_kind == KIND_END);
  wire pipe_busy = issue_valid_s1 || (|busy_q);

  // READ-OUT SEQUENCER
  // An END waits until the last merge item has written its word.
  reg [ROW_W-1:0] seq_row_q;
  reg [SLICE_W-1:0] seq_slice_q;
  reg out_valid_q;

  wire seq_valid = mark_valid && (!head_is_end || !pipe_busy);
  wire seq_row_done = (seq_slice_q == slice_last_q);
  wire seq_last = !head_is_end || (seq_row_done && (seq_row_q == LAST_ROW));
  wire advance = seq_valid && (!out_valid_q || mrg_rd_ready);

  assign mark_pop = advance && seq_last;
  assign rd_slice = seq_slice_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_row_q   <= {ROW_W{1'b0}};
      seq_slice_q <= {SLICE_W{1'b0}};
    end else if (advance && head_is_end) begin
      if (seq_row_done) begin
        seq_slice_q <= {SLICE_W{1'b0}};
        seq_row_q   <= seq_last ? {ROW_W{1'b0}} : seq_row_q + 1'b1;
      end else begin
        seq_slice_q <= seq_slice_q + 1'b1;
      end
    end
  end

  // READ-OUT REGISTER
  reg [KIND_W-1:0] out_kind_q;
  reg [TAG_W-1:0] out_tag_q;
  reg [ROW_W-1:0] out_row_q;
  reg [SLICE_W-1:0] out_slice_q;
  reg out_last_q;
  reg out_empty_q;
  reg out_poison_q;
  reg [RD_LANES*FP32_W-1:0] out_data_q;
  reg [FP32_W-1:0] out_s_q;
  reg [FP32_W-1:0] out_lnw_q;
  reg out_release_q;

  wire out_take = out_valid_q && mrg_rd_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_kind_q    <= KIND_DATA;
      out_tag_q     <= {TAG_W{1'b0}};
      out_row_q     <= {ROW_W{1'b0}};
      out_slice_q   <= {SLICE_W{1'b0}};
      out_last_q    <= 1'b0;
      out_empty_q   <= 1'b0;
      out_poison_q  <= 1'b0;
      out_release_q <= 1'b0;
    end else begin
      out_release_q <= out_take && out_last_q && (out_kind_q == KIND_END);
      if (advance) begin
        out_valid_q  <= 1'b1;
        out_kind_q   <= head_kind;
        out_tag_q    <= head_tag;
        out_row_q    <= head_is_end ? seq_row_q : {ROW_W{1'b0}};
        out_slice_q  <= head_is_end ? seq_slice_q : {SLICE_W{1'b0}};
        out_last_q   <= seq_last;
        out_empty_q  <= head_is_end && fin_empty_q[seq_row_q];
        out_poison_q <= head_is_end && (fin_poison_q[seq_row_q] || v_poison_q[seq_row_q]);
      end else if (out_take) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_data_q <= row_rd_data[seq_row_q*RD_LANES*FP32_W+:RD_LANES*FP32_W];
      out_s_q    <= fin_s_q[seq_row_q*FP32_W+:FP32_W];
      out_lnw_q  <= fin_lnw_q[seq_row_q*FP32_W+:FP32_W];
    end
  end

  assign out_rd_valid  = out_valid_q;
  assign out_rd_kind   = out_kind_q;
  assign out_rd_tag    = out_tag_q;
  assign out_rd_row    = out_row_q;
  assign out_rd_slice  = out_slice_q;
  assign out_rd_last   = out_last_q;
  assign out_rd_data   = out_data_q;
  assign out_rd_s      = out_s_q;
  assign out_rd_lnw    = out_lnw_q;
  assign out_rd_empty  = out_empty_q;
  assign out_rd_poison = out_poison_q;
  assign out_release   = out_release_q;

endmodule
