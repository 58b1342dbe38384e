// Bound checker of hh_out: op and V alignment, loop spacing, markers and read-out order.
module hh_out_chk #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic seq_out_rec_valid,
    input logic deq_v_valid,
    input logic deq_v_chunk,
    input logic wgt_valid,
    input logic [1:0] wgt_kind,
    input logic [1:0] wgt_sub,
    input logic [1:0] wgt_sub_b,
    input logic [NUM_ROWS*3-1:0] wgt_op,
    input logic item_data,
    input logic item_start,
    input logic item_end,
    input logic item_mark,
    input logic replay_q,
    input logic two_chunks_q,
    input logic issue_valid,
    input logic [NUM_ROWS*3-1:0] issue_op,
    input logic [1:0] issue_word,
    input logic [1:0] issue_word_b,
    input logic mark_ready,
    input logic out_rd_valid,
    input logic mrg_rd_ready,
    input logic [1:0] out_rd_kind,
    input logic [2:0] out_rd_slice,
    input logic [$clog2(NUM_ROWS)-1:0] out_rd_row,
    input logic out_rd_last,
    input logic [2:0] slice_last_q,
    input logic out_release
);

  localparam logic [2:0] OP_HOLD = 3'd0;
  localparam logic [2:0] OP_UPDATE = 3'd1;
  localparam logic [2:0] OP_TAKE = 3'd2;
  localparam logic [2:0] OP_SCALE = 3'd3;
  localparam logic [2:0] OP_MERGE = 3'd4;
  localparam logic [2:0] OP_COPY = 3'd5;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam OUT_OP_LAT = 4;

  function automatic logic uses_v(input logic [NUM_ROWS*3-1:0] ops);
    uses_v = 1'b0;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ops[r*3+:3] == OP_UPDATE || ops[r*3+:3] == OP_TAKE) uses_v = 1'b1;
    end
  endfunction

  function automatic logic all_hold(input logic [NUM_ROWS*3-1:0] ops);
    all_hold = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ops[r*3+:3] != OP_HOLD) all_hold = 1'b0;
    end
  endfunction

  // OP AND V ALIGNMENT
  // A key's first V chunk comes with its item, the second one cycle later at d = 256.
  a_v_with_key :
  assert property (@(posedge clk) disable iff (!rst_n) item_data && !replay_q && uses_v(
      wgt_op
  ) |-> deq_v_valid && !deq_v_chunk);
  a_v_second_chunk :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_data && !replay_q && two_chunks_q && uses_v(
      wgt_op
  ) |=> deq_v_valid && deq_v_chunk);
  a_v_has_item :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_v_valid && !deq_v_chunk |-> item_data && !replay_q);
  a_no_item_in_replay :
  assert property (@(posedge clk) disable iff (!rst_n) replay_q |-> !item_data);
  a_upper_substreams_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_data && two_chunks_q && (wgt_sub[1] || wgt_sub_b[1]) |-> all_hold(
      wgt_op
  ));

  // LOOP SPACING
  // A word written by an op may be read by another op only OUT_OP_LAT cycles later.
  logic [NUM_ROWS*4-1:0] written_q[1:OUT_OP_LAT-1];
  logic [NUM_ROWS*4-1:0] written_now;
  logic [NUM_ROWS*4-1:0] read_now;

  always_comb begin
    written_now = '0;
    read_now = '0;
    if (issue_valid) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        case (issue_op[r*3+:3])
          OP_UPDATE: begin
            written_now[r*4+issue_word] = 1'b1;
            read_now[r*4+issue_word] = 1'b1;
          end
          OP_TAKE: written_now[r*4+issue_word] = 1'b1;
          OP_SCALE: begin
            written_now[r*4+issue_word_b] = 1'b1;
            read_now[r*4+issue_word_b] = 1'b1;
          end
          OP_MERGE: begin
            written_now[r*4+issue_word] = 1'b1;
            read_now[r*4+issue_word] = 1'b1;
            read_now[r*4+issue_word_b] = 1'b1;
          end
          OP_COPY: begin
            written_now[r*4+issue_word] = 1'b1;
            read_now[r*4+issue_word_b]  = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 1; k < OUT_OP_LAT; k++) written_q[k] <= '0;
    end else begin
      written_q[1] <= written_now;
      for (int k = 2; k < OUT_OP_LAT; k++) written_q[k] <= written_q[k-1];
    end
  end

  a_loop_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_now & (written_q[1] | written_q[2] | written_q[3])) == '0);

  // MARKERS AND PASSES
  // The entry gate holds the next START until the previous pass is released.
  logic pass_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_open_q <= 1'b0;
    else if (item_start) pass_open_q <= 1'b1;
    else if (out_release) pass_open_q <= 1'b0;
  end

  a_marker_room :
  assert property (@(posedge clk) disable iff (!rst_n) item_mark |-> mark_ready);
  a_record_ready :
  assert property (@(posedge clk) disable iff (!rst_n) item_start |-> seq_out_rec_valid);
  a_one_pass :
  assert property (@(posedge clk) disable iff (!rst_n) item_start |-> !pass_open_q);
  a_no_data_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) item_data |-> pass_open_q);

  // READ-OUT HANDSHAKE AND ORDER
  a_rd_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rd_valid && !mrg_rd_ready |=> out_rd_valid && $stable(
      out_rd_kind
  ) && $stable(
      out_rd_row
  ) && $stable(
      out_rd_slice
  ) && $stable(
      out_rd_last
  ));
  a_rd_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      item_end |-> !(out_rd_valid && out_rd_kind == KIND_END));

  logic [$clog2(NUM_ROWS)-1:0] exp_row_q;
  logic [2:0] exp_slice_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exp_row_q   <= '0;
      exp_slice_q <= '0;
    end else if (out_rd_valid && mrg_rd_ready && out_rd_kind == KIND_END) begin
      if (out_rd_slice == slice_last_q) begin
        exp_slice_q <= '0;
        exp_row_q   <= out_rd_last ? '0 : exp_row_q + 1'b1;
      end else begin
        exp_slice_q <= exp_slice_q + 1'b1;
      end
    end
  end

  a_rd_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rd_valid && out_rd_kind == KIND_END |->
      out_rd_row == exp_row_q && out_rd_slice == exp_slice_q);
  a_rd_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rd_valid && out_rd_kind == KIND_END |->
      out_rd_last == (out_rd_row == NUM_ROWS - 1 && out_rd_slice == slice_last_q));
  a_release_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) out_release |-> $past(
      out_rd_valid && mrg_rd_ready && out_rd_last && out_rd_kind == KIND_END
  ));

endmodule

bind hh_out hh_out_chk #(
    .NUM_ROWS (NUM_ROWS),
    .DOT_WIDTH(DOT_WIDTH)
) u_chk (.*);
