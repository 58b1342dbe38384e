module M64_miter (
    clk,
    rst_n,
    deq_k_valid,
    deq_k_kind,
    deq_k_tag,
    deq_k_pos,
    deq_k_chunk,
    deq_k_last,
    deq_k_scale,
    deq_k_nonfinite,
    key_position,
    bank_long
);

  `include "hh_defs.vh"

  input clk;
  input rst_n;
  input deq_k_valid;
  input [KIND_W-1:0] deq_k_kind;
  input [TAG_W-1:0] deq_k_tag;
  input [POS_W-1:0] deq_k_pos;
  input deq_k_chunk;
  input deq_k_last;
  input [FP32_W-1:0] deq_k_scale;
  input deq_k_nonfinite;
  input [POS_W-1:0] key_position;
  input [1:0] bank_long;

  // OUTPUTS OF BOTH COPIES
  wire gold_start, gate_start;
  wire gold_take, gate_take;
  wire gold_bank, gate_bank;
  wire gold_next, gate_next;
  wire gold_long, gate_long;
  wire gold_valid, gate_valid;
  wire [KIND_W-1:0] gold_kind, gate_kind;
  wire [TAG_W-1:0] gold_tag, gate_tag;
  wire [POS_W-1:0] gold_pos, gate_pos;
  wire [POS_W-1:0] gold_position, gate_position;
  wire gold_chunk, gate_chunk;
  wire gold_last, gate_last;
  wire [FP32_W-1:0] gold_scale, gate_scale;
  wire gold_nonfinite, gate_nonfinite;
  wire gold_long_q, gate_long_q;

  hh_rope_path_gold u_gold (
      .clk             (clk),
      .rst_n           (rst_n),
      .deq_k_valid     (deq_k_valid),
      .deq_k_kind      (deq_k_kind),
      .deq_k_tag       (deq_k_tag),
      .deq_k_pos       (deq_k_pos),
      .deq_k_chunk     (deq_k_chunk),
      .deq_k_last      (deq_k_last),
      .deq_k_scale     (deq_k_scale),
      .deq_k_nonfinite (deq_k_nonfinite),
      .key_position    (key_position),
      .bank_long       (bank_long),
      .path_start      (gold_start),
      .path_take       (gold_take),
      .path_bank       (gold_bank),
      .path_next       (gold_next),
      .path_long       (gold_long),
      .rope_k_valid    (gold_valid),
      .rope_k_kind     (gold_kind),
      .rope_k_tag      (gold_tag),
      .rope_k_pos      (gold_pos),
      .rope_k_position (gold_position),
      .rope_k_chunk    (gold_chunk),
      .rope_k_last     (gold_last),
      .rope_k_scale    (gold_scale),
      .rope_k_nonfinite(gold_nonfinite),
      .path_long_q     (gold_long_q)
  );

  hh_rope_path_gate u_gate (
      .clk             (clk),
      .rst_n           (rst_n),
      .deq_k_valid     (deq_k_valid),
      .deq_k_kind      (deq_k_kind),
      .deq_k_tag       (deq_k_tag),
      .deq_k_pos       (deq_k_pos),
      .deq_k_chunk     (deq_k_chunk),
      .deq_k_last      (deq_k_last),
      .deq_k_scale     (deq_k_scale),
      .deq_k_nonfinite (deq_k_nonfinite),
      .key_position    (key_position),
      .bank_long       (bank_long),
      .path_start      (gate_start),
      .path_take       (gate_take),
      .path_bank       (gate_bank),
      .path_next       (gate_next),
      .path_long       (gate_long),
      .rope_k_valid    (gate_valid),
      .rope_k_kind     (gate_kind),
      .rope_k_tag      (gate_tag),
      .rope_k_pos      (gate_pos),
      .rope_k_position (gate_position),
      .rope_k_chunk    (gate_chunk),
      .rope_k_last     (gate_last),
      .rope_k_scale    (gate_scale),
      .rope_k_nonfinite(gate_nonfinite),
      .path_long_q     (gate_long_q)
  );

  // RESET FIRST
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_n);

  // A START SINCE THE LAST RESET
  // hh_rope reads the pass bank, at a lane step or a depth read, only after a
  // START since the last reset, which the bound assertion a_bank_read_after_start
  // of hh_rope_chk checks in every test.
  reg seen_start_q;

  always @(posedge clk) begin
    if (!rst_n) seen_start_q <= 1'b0;
    else if (gold_start) seen_start_q <= 1'b1;
  end

  // OUTPUTS
  // The bank of the pass is compared out of reset from the cycle after the first
  // START, the item records while an item leaves, and everything else always.
  always @(*) begin
    if (started_q) begin
      assert (gold_start == gate_start);
      assert (gold_take == gate_take);
      assert (gold_next == gate_next);
      assert (gold_long == gate_long);
      assert (gold_valid == gate_valid);
      if (rst_n && seen_start_q) assert (gold_bank == gate_bank);
      if (gold_valid) begin
        assert (gold_kind == gate_kind);
        assert (gold_tag == gate_tag);
        assert (gold_pos == gate_pos);
        assert (gold_position == gate_position);
        assert (gold_chunk == gate_chunk);
        assert (gold_last == gate_last);
        assert (gold_scale == gate_scale);
        assert (gold_nonfinite == gate_nonfinite);
      end
    end
  end

  // INDUCTION STRENGTHENING
  // The marker pipeline follows the arriving items, so only the path register
  // needs a rule.
  always @(*) begin
    if (started_q) assert (gold_long_q == gate_long_q);
  end

endmodule
