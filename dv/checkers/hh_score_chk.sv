// Bound assertions of hh_score: latency, marker order, records, query banks, attend rule, positions.
module hh_score_chk #(
    parameter NUM_ROWS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   seq_score_rec_valid,
    input logic                   score_rec_pop,
    input logic                   deq_q_we,
    input logic                   deq_q_bank,
    input logic                   score_bank_free,
    input logic                   deq_k_valid,
    input logic [            1:0] deq_k_kind,
    input logic [            1:0] deq_k_tag,
    input logic [           23:0] deq_k_pos,
    input logic [           23:0] deq_k_position,
    input logic                   deq_k_chunk,
    input logic                   deq_k_last,
    input logic [   NUM_ROWS-1:0] deq_tree_we,
    input logic                   deq_tree_bank,
    input logic                   score_valid,
    input logic [            1:0] score_kind,
    input logic [            1:0] score_tag,
    input logic [   NUM_ROWS-1:0] score_attend,
    input logic [           23:0] score_position,
    input logic                   score_bank_q,
    input logic                   score_bank_next_q,
    input logic [   NUM_ROWS-1:0] score_rows_q,
    input logic [NUM_ROWS*24-1:0] score_hi_q,
    input logic                   score_tree_q,
    input logic [           23:0] score_prefix_q,
    input logic [NUM_ROWS*64-1:0] score_row_bitmap,
    input logic [NUM_ROWS*24-1:0] score_row_lo,
    input logic [NUM_ROWS*24-1:0] rec_lo,
    input logic [            6:0] rec_tsize,
    input logic                   tree_key_valid,
    input logic [   NUM_ROWS-1:0] tree_keep
);

  `include "hh_pipe.vh"

  localparam logic [1:0] KIND_DATA_C = 2'd0;
  localparam logic [1:0] KIND_START_C = 2'd1;
  localparam logic [1:0] KIND_END_C = 2'd2;

  wire in_data = deq_k_valid && (deq_k_kind == KIND_DATA_C);
  wire in_start = deq_k_valid && (deq_k_kind == KIND_START_C);
  wire in_end = deq_k_valid && (deq_k_kind == KIND_END_C);
  wire in_out = deq_k_valid && (!in_data || deq_k_last);

  // HISTORY
  // Every input item is delayed by SCORE_LAT here. Comparisons start once the
  // pipeline has been out of reset for its whole depth.
  int unsigned live_cycles;
  logic [4:0] delayed[SCORE_LAT];  // {item leaves, kind, tag}
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_cycles <= 0;
    else if (live_cycles < 64) live_cycles <= live_cycles + 1;
  end
  always_ff @(posedge clk) begin
    delayed[0] <= {in_out, deq_k_kind, deq_k_tag};
    for (int t = 1; t < SCORE_LAT; t++) delayed[t] <= delayed[t-1];
  end
  wire history = (live_cycles >= 16);
  wire [4:0] expected = delayed[SCORE_LAT-1];

  // LATENCY AND MARKERS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) history |-> (score_valid == expected[4]));

  a_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    (history && score_valid) |-> ({score_kind, score_tag} == expected[3:0]));

  a_marker_attends_nothing :
  assert property (@(posedge clk) disable iff (!rst_n)
    (score_valid && (score_kind != KIND_DATA_C)) |-> (score_attend == '0));

  a_attend_active_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_valid |-> ((score_attend & ~score_rows_q) == '0));

  // CHUNK ORDER
  // A second chunk follows the first chunk of its key, with nothing between.
  logic open_key;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) open_key <= 1'b0;
    else if (deq_k_valid) open_key <= in_data && !deq_k_last;
  end

  a_chunk_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_k_valid |-> (open_key == (in_data && deq_k_chunk)));

  // KEY POSITIONS
  // Both chunks of a key carry its position, and its score item leaves with it.
  a_chunk_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (in_data && deq_k_chunk) |-> (deq_k_position == $past(
      deq_k_position
  )));

  logic [23:0] position_delayed[SCORE_LAT];
  always_ff @(posedge clk) begin
    position_delayed[0] <= deq_k_position;
    for (int t = 1; t < SCORE_LAT; t++) position_delayed[t] <= position_delayed[t-1];
  end

  a_position :
  assert property (@(posedge clk) disable iff (!rst_n)
    (history && score_valid && (score_kind == KIND_DATA_C)) |->
      (score_position == position_delayed[SCORE_LAT-1]))
  else
    $error(
        "score item at position %0d, its key entered at %0d",
        score_position,
        position_delayed[SCORE_LAT-1]
    );

  // RECORDS AND BANKS
  a_start_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> seq_score_rec_valid);

  a_pop_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) score_rec_pop == in_start);

  a_free_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) history |-> (score_bank_free == $past(
      in_end
  )));

  // Between its START and its END a pass reads its bank, which is never written then.
  logic in_pass;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_pass <= 1'b0;
    else if (in_start) in_pass <= 1'b1;
    else if (in_end) in_pass <= 1'b0;
  end

  a_no_write_to_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_q_we && (in_pass || in_start)) |->
      (deq_q_bank != (in_start ? score_bank_next_q : score_bank_q)));

  // The entry gate holds the next START until the previous pass has left
  // the datapath, so the outputs of a pass never meet the next record.
  int unsigned since_end;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_end <= 1000;
    else if (in_end) since_end <= 0;
    else if (since_end < 1000) since_end <= since_end + 1;
  end

  a_pass_gap :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> (since_end >= SCORE_LAT));

  // Three assertions, because the simulator of the coverage runs does not apply
  // disable iff to every operand of a property and.
  a_start_outside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> !in_pass);

  a_end_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) in_end |-> in_pass);

  a_data_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) in_data |-> in_pass);

  // ATTEND RULE
  // Recomputed at the key's entry from the record's bounds and the bank's tree rows,
  // and compared when the key leaves. Outside tree passes this is the bound check alone.
  // The record's lower bounds and each tree row's own bound are taken at START.
  logic [NUM_ROWS*24-1:0] pass_lo;
  logic [NUM_ROWS*24-1:0] pass_row_lo;
  always_ff @(posedge clk) begin
    if (in_start) begin
      pass_lo <= rec_lo;
      pass_row_lo <= score_row_lo;
    end
  end

  logic [NUM_ROWS-1:0] rule_attend;
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      logic [23:0] lo;
      logic [23:0] hi;
      logic [23:0] lo_r;
      logic [23:0] offset;
      lo = pass_lo[r*24+:24];
      hi = score_hi_q[r*24+:24];
      lo_r = pass_row_lo[r*24+:24];
      offset = deq_k_pos - score_prefix_q;
      rule_attend[r] = score_rows_q[r] && in_data && (deq_k_pos >= lo) && (deq_k_pos <= hi);
      if (score_tree_q) begin
        rule_attend[r] = rule_attend[r] && (deq_k_pos >= lo_r) &&
            ((deq_k_pos < score_prefix_q) || score_row_bitmap[r*64+offset[5:0]]);
      end
    end
  end

  logic [NUM_ROWS-1:0] rule_delayed[SCORE_LAT];
  always_ff @(posedge clk) begin
    rule_delayed[0] <= rule_attend;
    for (int t = 1; t < SCORE_LAT; t++) rule_delayed[t] <= rule_delayed[t-1];
  end

  a_attend_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    (history && score_valid && (score_kind == KIND_DATA_C)) |->
      (score_attend == rule_delayed[SCORE_LAT-1]));

  // TREE ROWS
  // A tree key is decided on bitmaps without bits at or above N.
  logic [6:0] pass_tsize;
  always_ff @(posedge clk) begin
    if (in_start) pass_tsize <= rec_tsize;
  end

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    a_tree_bits_below_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      (in_data && score_tree_q && score_rows_q[r]) |->
        ((score_row_bitmap[r*64+:64] >> pass_tsize) == '0));
  end

  // The tree rule's output moves only SCORE_TREE_LAT cycles after a key, which is
  // where hh_score joins it to the attend bits.
  a_tree_latency :
  assert property (@(posedge clk) disable iff (!rst_n) (history && (tree_keep != $past(
      tree_keep
  ))) |-> $past(
      tree_key_valid, SCORE_TREE_LAT
  ));

  a_no_tree_write_to_read_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((deq_tree_we != '0) && (in_pass || in_start)) |->
      (deq_tree_bank != (in_start ? score_bank_next_q : score_bank_q)));

  // KNOWN CONTROL
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {score_valid, score_bank_free, score_rec_pop}
  ));

endmodule

bind hh_score hh_score_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_chk (
    .*,
    .rec_lo(seq_score_rec[R_LO_LSB+:NUM_ROWS*POS_W]),
    .rec_tsize(seq_score_rec[R_TSIZE_LSB+:TSIZE_W]),
    .tree_key_valid(score_in_data),
    .tree_keep(score_tree_keep)
);
