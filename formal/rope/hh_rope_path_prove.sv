// Proof harness of the path choice: one item out per cycle, each once and with its position.
module hh_rope_path_prove (
    input       clk,
    input       rst_n,
    input       deq_k_valid,
    input [1:0] deq_k_kind,
    input [1:0] deq_k_tag,
    input       deq_k_chunk,
    input       deq_k_last,
    input [1:0] pos_in,
    input [1:0] position_in,
    input       start_long,
    input [1:0] bank_long
);

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  // Two free bits of each position stand for all of them, because the side record
  // moves every bit alike.
  wire [POS_W-1:0] deq_k_pos = {{(POS_W - 2) {1'b0}}, pos_in};
  wire [POS_W-1:0] key_position = {{(POS_W - 2) {1'b0}}, position_in};
  wire path_start;
  wire path_take;
  wire path_bank;
  wire path_next;
  wire path_long;
  wire rope_k_valid;
  wire [KIND_W-1:0] rope_k_kind;
  wire [TAG_W-1:0] rope_k_tag;
  wire [POS_W-1:0] rope_k_position;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POS_W-1:0] rope_k_pos;
  wire rope_k_chunk;
  wire rope_k_last;
  wire [FP32_W-1:0] rope_k_scale;
  wire rope_k_nonfinite;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_rope_path dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .deq_k_valid     (deq_k_valid),
      .deq_k_kind      (deq_k_kind),
      .deq_k_tag       (deq_k_tag),
      .deq_k_pos       (deq_k_pos),
      .deq_k_chunk     (deq_k_chunk),
      .deq_k_last      (deq_k_last),
      .deq_k_scale     ({FP32_W{1'b0}}),
      .deq_k_nonfinite (1'b0),
      .key_position    (key_position),
      .bank_long       (bank_long),
      .path_start      (path_start),
      .path_take       (path_take),
      .path_bank       (path_bank),
      .path_next       (path_next),
      .path_long       (path_long),
      .rope_k_valid    (rope_k_valid),
      .rope_k_kind     (rope_k_kind),
      .rope_k_tag      (rope_k_tag),
      .rope_k_pos      (rope_k_pos),
      .rope_k_position (rope_k_position),
      .rope_k_chunk    (rope_k_chunk),
      .rope_k_last     (rope_k_last),
      .rope_k_scale    (rope_k_scale),
      .rope_k_nonfinite(rope_k_nonfinite)
  );

  // REFERENCE
  // Written from the path rule of the architecture note (Key rotation), not from
  // the RTL. start_long says whether the pass that a START opens is a long pass
  // (RoPE, or a tree with ALiBi). Passes are numbered from reset and pass n uses
  // bank n mod 2. An item takes the long path when it is the START of a long pass,
  // or a key or the END of an open long pass. JOB_END and the items of other
  // passes take the short path. A long-path item leaves with the position given
  // on its arrival, and a short-path item with its own.
  wire arrive_start = deq_k_valid && (deq_k_kind == KIND_START);
  wire arrive_end = deq_k_valid && (deq_k_kind == KIND_END);
  wire arrive_job_end = deq_k_valid && (deq_k_kind == KIND_JOB_END);

  reg [2:0] pass_count_q;  // passes started, modulo 8
  reg pass_open_q;  // from START to END
  reg pass_long_q;  // the open or last pass is a long pass
  reg pass_bank_q;  // bank of the open or last pass
  reg seen_start_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_count_q <= 3'd0;
      pass_open_q  <= 1'b0;
      pass_long_q  <= 1'b0;
      pass_bank_q  <= 1'b0;
      seen_start_q <= 1'b0;
    end else if (arrive_start) begin
      pass_count_q <= pass_count_q + 3'd1;
      pass_open_q  <= 1'b1;
      pass_long_q  <= start_long;
      pass_bank_q  <= pass_count_q[0];
      seen_start_q <= 1'b1;
    end else if (arrive_end) begin
      pass_open_q <= 1'b0;
    end
  end

  wire ref_bank_next = pass_count_q[0];
  reg  ref_long;
  always @(*) begin
    if (!deq_k_valid || arrive_job_end) ref_long = 1'b0;
    else if (arrive_start) ref_long = start_long;
    else ref_long = pass_open_q && pass_long_q;
  end

  // Long-path items in flight, each with its kind, tag and position
  reg [3:0] ref_item[1:ROPE_LAT];
  reg [POS_W-1:0] ref_position[1:ROPE_LAT];
  reg ref_valid[1:ROPE_LAT];
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 1; t <= ROPE_LAT; t = t + 1) ref_valid[t] <= 1'b0;
    end else begin
      ref_valid[1] <= ref_long;
      ref_item[1] <= {deq_k_kind, deq_k_tag};
      ref_position[1] <= key_position;
      for (t = 2; t <= ROPE_LAT; t = t + 1) begin
        ref_valid[t] <= ref_valid[t-1];
        ref_item[t] <= ref_item[t-1];
        ref_position[t] <= ref_position[t-1];
      end
    end
  end

  // BANK SETTINGS
  // The settings of pass n are in bank n mod 2 when its START arrives. The other
  // bank may hold anything, such as the settings of the next pass.
  always @(*) begin
    if (rst_n && arrive_start) assume (bank_long[ref_bank_next] == start_long);
  end

  // ENTRY GATE
  // Passes open at START and close at END, and a JOB_END comes between passes.
  // After the END of a long pass the gate waits for out_release, which is later
  // than ROPE_LAT cycles. The harness counts only that wait, and lets any item
  // follow the END of a short pass at once. The bound checker asserts
  // both rules in simulation.
  reg [4:0] wait_q;
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      wait_q <= 5'd0;
    end else if (arrive_end && pass_long_q) begin
      wait_q <= ROPE_LAT[4:0];
    end else if (wait_q != 0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  always @(*) begin
    assume (started_q || !rst_n);
    if (deq_k_valid) begin
      assume (wait_q == 0);
      if (deq_k_kind == KIND_START || deq_k_kind == KIND_JOB_END) assume (!pass_open_q);
      if (deq_k_kind == KIND_DATA || deq_k_kind == KIND_END) assume (pass_open_q);
    end
  end

  // PROPERTIES
  wire short_out = deq_k_valid && !ref_long;
  always @(*) begin
    if (rst_n && started_q) begin
      // One item out per cycle, and the long path holds only its own items
      assert (!(ref_valid[ROPE_LAT] && short_out));
      assert (path_start == arrive_start);
      assert (path_take == ref_long);
      assert (path_long == ref_valid[ROPE_LAT]);
      // Every item leaves exactly once, in its own cycle
      assert (rope_k_valid == (ref_valid[ROPE_LAT] || short_out));
      if (ref_valid[ROPE_LAT]) begin
        assert ({rope_k_kind, rope_k_tag} == ref_item[ROPE_LAT]);
        assert (rope_k_position == ref_position[ROPE_LAT]);
      end else if (deq_k_valid) begin
        assert ({rope_k_kind, rope_k_tag} == {deq_k_kind, deq_k_tag});
        assert (rope_k_position == deq_k_pos);
      end
      // Pass n takes bank n mod 2, from the cycle after its START
      assert (path_next == ref_bank_next);
      if (seen_start_q) assert (path_bank == pass_bank_q);
    end
  end

endmodule
