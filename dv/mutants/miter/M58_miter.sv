module M58_miter (
    clk,
    rst_n,
    f_we,
    f_bank,
    f_beat,
    f_data,
    bank_kfirst,
    key_en,
    key_bank,
    key_slot,
    key_delta,
    gate_key_en,
    gate_key_slot
);

  localparam PHASE_W = 48;
  localparam KPOS_W = 24;
  localparam WORDS = 4;
  localparam WORD_BITS = 64;
  localparam BEAT_W = 5;
  localparam LANE_BEAT_W = 4;
  localparam DELTA_W = 7;

  input clk;
  input rst_n;
  input f_we;
  input f_bank;
  input [BEAT_W-1:0] f_beat;
  input [WORDS*WORD_BITS-1:0] f_data;
  input [2*KPOS_W-1:0] bank_kfirst;
  input key_en;
  input key_bank;
  input key_slot;
  input [DELTA_W-1:0] key_delta;
  input gate_key_en;  // the gate's step, free in the two cycles after a reset
  input gate_key_slot;

  // LANE
  (* anyconst *) reg [LANE_BEAT_W-1:0] lane_beat;
  (* anyconst *) reg [1:0] lane_word;

  // BANK WRITES, THE SAME FOR BOTH COPIES
  wire wr_valid_s1;
  wire wr_valid;
  wire wr_bank;
  wire [BEAT_W-1:0] wr_beat;
  wire [WORDS*PHASE_W-1:0] wr_freq;
  wire [WORDS*PHASE_W-1:0] wr_base;

  hh_rope_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_we       (f_we),
      .f_bank     (f_bank),
      .f_beat     (f_beat),
      .f_data     (f_data),
      .bank_kfirst(bank_kfirst),
      .wr_valid   (wr_valid),
      .wr_bank    (wr_bank),
      .wr_beat    (wr_beat),
      .wr_freq    (wr_freq),
      .wr_base    (wr_base),
      .valid_s1   (wr_valid_s1)
  );

  wire lane_wr = wr_valid && (wr_beat[LANE_BEAT_W-1:0] == lane_beat);

  // ONE LANE'S PHASES IN EACH COPY
  wire [PHASE_W-1:0] gold_phase, gate_phase;
  wire [PHASE_W-1:0] gold_freq[0:3];
  wire [PHASE_W-1:0] gate_freq[0:3];
  wire [PHASE_W-1:0] gold_acc [0:3];
  wire [PHASE_W-1:0] gate_acc [0:3];

  hh_rope_phase u_gold (
      .clk      (clk),
      .wr_en    (lane_wr),
      .wr_bank  (wr_bank),
      .wr_slot  (wr_beat[LANE_BEAT_W]),
      .wr_freq  (wr_freq[lane_word*PHASE_W+:PHASE_W]),
      .wr_base  (wr_base[lane_word*PHASE_W+:PHASE_W]),
      .key_en   (key_en),
      .key_bank (key_bank),
      .key_slot (key_slot),
      .key_delta(key_delta),
      .phase    (gold_phase),
      .freq0    (gold_freq[0]),
      .freq1    (gold_freq[1]),
      .freq2    (gold_freq[2]),
      .freq3    (gold_freq[3]),
      .acc0     (gold_acc[0]),
      .acc1     (gold_acc[1]),
      .acc2     (gold_acc[2]),
      .acc3     (gold_acc[3])
  );

  hh_rope_phase u_gate (
      .clk      (clk),
      .wr_en    (lane_wr),
      .wr_bank  (wr_bank),
      .wr_slot  (wr_beat[LANE_BEAT_W]),
      .wr_freq  (wr_freq[lane_word*PHASE_W+:PHASE_W]),
      .wr_base  (wr_base[lane_word*PHASE_W+:PHASE_W]),
      .key_en   (gate_key_en),
      .key_bank (key_bank),
      .key_slot (gate_key_slot),
      .key_delta(key_delta),
      .phase    (gate_phase),
      .freq0    (gate_freq[0]),
      .freq1    (gate_freq[1]),
      .freq2    (gate_freq[2]),
      .freq3    (gate_freq[3]),
      .acc0     (gate_acc[0]),
      .acc1     (gate_acc[1]),
      .acc2     (gate_acc[2]),
      .acc3     (gate_acc[3])
  );

  // RESET FIRST
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_n);

  // THE GATE'S EXTRA STEPS
  // data_s1 leaves reset set, so the lanes may step in reset, in the first cycle
  // after it (data_s1) and in the second (data_s2). Elsewhere the step and its
  // slot are the same in both copies.
  reg run1_q;  // reset was high at the last edge
  reg run2_q;  // and at the edge before

  always @(posedge clk) begin
    run1_q <= rst_n;
    run2_q <= run1_q;
  end

  wire settled = rst_n && run1_q && run2_q;

  always @(*) begin
    if (settled) assume ((gate_key_en == key_en) && (gate_key_slot == key_slot));
  end

  // ENTRIES WRITTEN SINCE THE LAST RESET
  // A lane steps only for a key due at the lanes and only an entry written since,
  // which the bound assertions a_step_follows_key and a_phase_read_written of
  // hh_rope_chk check in every test.
  reg [3:0] written_q;

  always @(posedge clk) begin
    if (!rst_n) written_q <= 4'b0000;
    else if (lane_wr) written_q[{wr_bank, wr_beat[LANE_BEAT_W]}] <= 1'b1;
  end

  // OUTPUT
  always @(*) begin
    if (started_q && settled && written_q[{key_bank, key_slot}]) assert (gold_phase == gate_phase);
  end

  // INDUCTION STRENGTHENING
  // The bank write pipeline is two deep and empty after a reset, so no entry is
  // written before the gate's last extra step.
  integer e;

  always @(*) begin
    if (started_q) begin
      if (rst_n && !settled) assert (written_q == 4'b0000);
      if (!rst_n || !run1_q) assert (!wr_valid_s1 && !wr_valid);
      if (rst_n && run1_q && !run2_q) assert (!wr_valid);
      for (e = 0; e < 4; e = e + 1) begin
        if (written_q[e]) assert ((gold_freq[e] == gate_freq[e]) && (gold_acc[e] == gate_acc[e]));
      end
    end
  end

endmodule
