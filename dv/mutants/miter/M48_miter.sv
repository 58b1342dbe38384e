module M48_miter (
    clk,
    rst_n,
    map_we,
    map_bank,
    map_beat,
    map_data,
    bank_tsize
);

  `include "hh_defs.vh"

  localparam WORDS = 4;
  localparam BEAT_W = 4;
  localparam NODE_W = 6;
  localparam ENTRY_W = 1 + NODE_W;

  input clk;
  input rst_n;
  input map_we;
  input map_bank;
  input [BEAT_W-1:0] map_beat;
  input [WORDS*MASK_WORD_W-1:0] map_data;
  input [2*TSIZE_W-1:0] bank_tsize;

  // READ ENTRY
  // The read port changes no state, so one entry chosen freely for the whole run
  // stands for every read.
  (* anyconst *) reg [ENTRY_W-1:0] entry;

  // OUTPUTS AND EXPOSED STATE OF BOTH COPIES
  wire [NODE_W-1:0] gold_depth, gate_depth;
  wire gold_valid, gate_valid;
  wire gold_bank, gate_bank;
  wire [BEAT_W-1:0] gold_beat, gate_beat;
  wire [WORDS*MASK_WORD_W-1:0] gold_data, gate_data;
  wire [MASK_WORD_W-1:0] gold_below, gate_below;

  hh_rope_map_gold u_gold (
      .clk         (clk),
      .rst_n       (rst_n),
      .map_we      (map_we),
      .map_bank    (map_bank),
      .map_beat    (map_beat),
      .map_data    (map_data),
      .bank_tsize  (bank_tsize),
      .rd_bank     (entry[ENTRY_W-1]),
      .rd_node     (entry[NODE_W-1:0]),
      .rd_depth    (gold_depth),
      .map_valid_s1(gold_valid),
      .map_bank_s1 (gold_bank),
      .map_beat_s1 (gold_beat),
      .map_data_s1 (gold_data),
      .map_below_s1(gold_below)
  );

  hh_rope_map_gate u_gate (
      .clk         (clk),
      .rst_n       (rst_n),
      .map_we      (map_we),
      .map_bank    (map_bank),
      .map_beat    (map_beat),
      .map_data    (map_data),
      .bank_tsize  (bank_tsize),
      .rd_bank     (entry[ENTRY_W-1]),
      .rd_node     (entry[NODE_W-1:0]),
      .rd_depth    (gate_depth),
      .map_valid_s1(gate_valid),
      .map_bank_s1 (gate_bank),
      .map_beat_s1 (gate_beat),
      .map_data_s1 (gate_data),
      .map_below_s1(gate_below)
  );

  // RESET FIRST
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_n);

  // ENTRY WRITTEN SINCE THE LAST RESET
  // A reset clears the flag, and only a write of the gold copy sets it. hh_rope
  // reads a depth only from an entry written since, which the bound assertion
  // a_depth_read_written of hh_rope_chk checks in every test.
  reg after_reset_q;
  reg written_q;

  always @(posedge clk) begin
    after_reset_q <= !rst_n;
    if (!rst_n) written_q <= 1'b0;
    else if (gold_valid && ({gold_bank, gold_beat} == entry[ENTRY_W-1:2])) written_q <= 1'b1;
  end

  // OUTPUT
  always @(*) begin
    if (started_q && written_q) assert (gold_depth == gate_depth);
  end

  // INDUCTION STRENGTHENING
  // The beat registers load every cycle, and the valid differs only in the first
  // cycle after a reset, before any write of the gold copy.
  always @(*) begin
    if (started_q) begin
      assert (gold_bank == gate_bank);
      assert (gold_beat == gate_beat);
      assert (gold_data == gate_data);
      assert (gold_below == gate_below);
      if (rst_n && !after_reset_q) assert (gold_valid == gate_valid);
      if (after_reset_q) assert (!written_q && !gold_valid);
    end
  end

endmodule
