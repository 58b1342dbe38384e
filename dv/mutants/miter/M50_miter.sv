module M50_miter (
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
    key_delta
);

  // Phases of 12 bits and positions of 6, so that the base products stay small
  localparam PHASE_W = 12;
  localparam KPOS_W = 6;
  localparam WORDS = 4;
  localparam WORD_BITS = 64;
  localparam BEAT_W = 5;
  localparam LANE_BEAT_W = 4;
  localparam DELTA_W = 7;
  localparam LOW_W = KPOS_W / 2;
  localparam HIGH_W = PHASE_W - LOW_W;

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

  // LANE
  // The lane's beat and word within the beat, as hh_rope wires lane 4 beat + word.
  (* anyconst *) reg [LANE_BEAT_W-1:0] lane_beat;
  (* anyconst *) reg [1:0] lane_word;

  // BANK WRITE COPIES
  wire gold_wr_valid, gate_wr_valid;
  wire gold_wr_bank, gate_wr_bank;
  wire [BEAT_W-1:0] gold_wr_beat, gate_wr_beat;
  wire [WORDS*PHASE_W-1:0] gold_wr_freq, gate_wr_freq;
  wire [WORDS*PHASE_W-1:0] gold_wr_base, gate_wr_base;
  wire gold_valid_s1, gate_valid_s1;
  wire gold_bank_s1, gate_bank_s1;
  wire [BEAT_W-1:0] gold_beat_s1, gate_beat_s1;
  wire [WORDS*PHASE_W-1:0] gold_freq_s1, gate_freq_s1;
  wire [KPOS_W-1:0] gold_kfirst_s1, gate_kfirst_s1;
  wire [WORDS*PHASE_W-1:0] gold_low_s2, gate_low_s2;
  wire [WORDS*HIGH_W-1:0] gold_high_s2, gate_high_s2;

  hh_rope_wr_gold u_gold_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_we       (f_we),
      .f_bank     (f_bank),
      .f_beat     (f_beat),
      .f_data     (f_data),
      .bank_kfirst(bank_kfirst),
      .wr_valid   (gold_wr_valid),
      .wr_bank    (gold_wr_bank),
      .wr_beat    (gold_wr_beat),
      .wr_freq    (gold_wr_freq),
      .wr_base    (gold_wr_base),
      .valid_s1   (gold_valid_s1),
      .bank_s1    (gold_bank_s1),
      .beat_s1    (gold_beat_s1),
      .freq_s1    (gold_freq_s1),
      .kfirst_s1  (gold_kfirst_s1),
      .low_s2     (gold_low_s2),
      .high_s2    (gold_high_s2)
  );

  hh_rope_wr_gate u_gate_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_we       (f_we),
      .f_bank     (f_bank),
      .f_beat     (f_beat),
      .f_data     (f_data),
      .bank_kfirst(bank_kfirst),
      .wr_valid   (gate_wr_valid),
      .wr_bank    (gate_wr_bank),
      .wr_beat    (gate_wr_beat),
      .wr_freq    (gate_wr_freq),
      .wr_base    (gate_wr_base),
      .valid_s1   (gate_valid_s1),
      .bank_s1    (gate_bank_s1),
      .beat_s1    (gate_beat_s1),
      .freq_s1    (gate_freq_s1),
      .kfirst_s1  (gate_kfirst_s1),
      .low_s2     (gate_low_s2),
      .high_s2    (gate_high_s2)
  );

  // ONE LANE'S PHASES BEHIND EACH COPY
  wire gold_lane_wr = gold_wr_valid && (gold_wr_beat[LANE_BEAT_W-1:0] == lane_beat);
  wire gate_lane_wr = gate_wr_valid && (gate_wr_beat[LANE_BEAT_W-1:0] == lane_beat);
  wire [PHASE_W-1:0] gold_phase, gate_phase;
  wire [PHASE_W-1:0] gold_freq[0:3];
  wire [PHASE_W-1:0] gate_freq[0:3];
  wire [PHASE_W-1:0] gold_acc [0:3];
  wire [PHASE_W-1:0] gate_acc [0:3];

  hh_rope_phase u_gold_phase (
      .clk      (clk),
      .wr_en    (gold_lane_wr),
      .wr_bank  (gold_wr_bank),
      .wr_slot  (gold_wr_beat[LANE_BEAT_W]),
      .wr_freq  (gold_wr_freq[lane_word*PHASE_W+:PHASE_W]),
      .wr_base  (gold_wr_base[lane_word*PHASE_W+:PHASE_W]),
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

  hh_rope_phase u_gate_phase (
      .clk      (clk),
      .wr_en    (gate_lane_wr),
      .wr_bank  (gate_wr_bank),
      .wr_slot  (gate_wr_beat[LANE_BEAT_W]),
      .wr_freq  (gate_wr_freq[lane_word*PHASE_W+:PHASE_W]),
      .wr_base  (gate_wr_base[lane_word*PHASE_W+:PHASE_W]),
      .key_en   (key_en),
      .key_bank (key_bank),
      .key_slot (key_slot),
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
  reg started2_q = 1'b0;

  always @(posedge clk) begin
    started_q  <= 1'b1;
    started2_q <= started_q;
  end

  always @(*) if (!started_q) assume (!rst_n);

  // ENTRIES WRITTEN SINCE THE LAST RESET
  // A reset clears the flags, and only a write of the gold copy sets one. A lane
  // steps, and its phase is used, only for an entry written since, which the bound
  // assertion a_phase_read_written of hh_rope_chk checks in every test.
  reg run1_q;  // reset was low at the last edge
  reg run2_q;  // and at the edge before
  reg [3:0] written_q;

  always @(posedge clk) begin
    run1_q <= rst_n;
    run2_q <= run1_q;
    if (!rst_n) written_q <= 4'b0000;
    else if (gold_lane_wr) written_q[{gold_wr_bank, gold_wr_beat[LANE_BEAT_W]}] <= 1'b1;
  end

  // OUTPUT
  always @(*) begin
    if (started_q && written_q[{key_bank, key_slot}]) assert (gold_phase == gate_phase);
  end

  // INDUCTION STRENGTHENING
  // Data registers load every cycle. The valids differ only in the two cycles
  // after a reset, before any write of the gold copy.
  integer e;

  always @(*) begin
    if (started_q) begin
      assert (gold_bank_s1 == gate_bank_s1);
      assert (gold_beat_s1 == gate_beat_s1);
      assert (gold_freq_s1 == gate_freq_s1);
      assert (gold_kfirst_s1 == gate_kfirst_s1);
      if (!rst_n || !run1_q) assert (!gold_valid_s1 && !gold_wr_valid && !gate_wr_valid);
      if (rst_n && run1_q) assert (gold_valid_s1 == gate_valid_s1);
      if (rst_n && run1_q && !run2_q) assert (!gold_wr_valid);
      if (rst_n && run1_q && run2_q) assert (gold_wr_valid == gate_wr_valid);
      if (!run1_q || !run2_q) assert (written_q == 4'b0000);
      for (e = 0; e < 4; e = e + 1) begin
        if (written_q[e]) assert ((gold_freq[e] == gate_freq[e]) && (gold_acc[e] == gate_acc[e]));
      end
    end
    if (started2_q) begin
      assert (gold_wr_bank == gate_wr_bank);
      assert (gold_wr_beat == gate_wr_beat);
      assert (gold_wr_freq == gate_wr_freq);
      assert (gold_low_s2 == gate_low_s2);
      assert (gold_high_s2 == gate_high_s2);
    end
  end

endmodule
