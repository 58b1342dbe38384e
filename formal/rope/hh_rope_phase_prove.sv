// Proof harness of the key phases: every step's phase is (p x F) mod 2^W at a reduced width.
module hh_rope_phase_prove (
    input        clk,
    input        rst_n,
    input        cfg_we,
    input        cfg_bank,
    input [ 3:0] cfg_kfirst,
    input        f_we,
    input        f_bank,
    input [ 4:0] f_beat,
    input [63:0] f_word,
    input        key_en,
    input        key_bank,
    input        key_slot,
    input [ 6:0] key_delta
);

  // One lane, word 0 of every beat, with a 10-bit phase and 4-bit positions. Beat 0
  // fills slot 0 and beat 16 slot 1, as for lane 0 of the shipped unit.
  localparam PHASE_W = 10;
  localparam KPOS_W = 4;

  reg [KPOS_W-1:0] kfirst_q[0:1];
  always @(posedge clk) begin
    if (cfg_we) kfirst_q[cfg_bank] <= cfg_kfirst;
  end

  wire wr_valid;
  wire wr_bank;
  wire [4:0] wr_beat;
  wire [4*PHASE_W-1:0] wr_freq;
  wire [4*PHASE_W-1:0] wr_base;

  hh_rope_wr #(
      .PHASE_W(PHASE_W),
      .KPOS_W (KPOS_W)
  ) u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_we       (f_we),
      .f_bank     (f_bank),
      .f_beat     (f_beat),
      .f_data     ({192'd0, f_word}),
      .bank_kfirst({kfirst_q[1], kfirst_q[0]}),
      .wr_valid   (wr_valid),
      .wr_bank    (wr_bank),
      .wr_beat    (wr_beat),
      .wr_freq    (wr_freq),
      .wr_base    (wr_base)
  );

  wire lane_wr = wr_valid && (wr_beat[3:0] == 4'd0);
  wire [PHASE_W-1:0] phase;

  hh_rope_phase #(
      .PHASE_W(PHASE_W)
  ) u_phase (
      .clk      (clk),
      .wr_en    (lane_wr),
      .wr_bank  (wr_bank),
      .wr_slot  (wr_beat[4]),
      .wr_freq  (wr_freq[0+:PHASE_W]),
      .wr_base  (wr_base[0+:PHASE_W]),
      .key_en   (key_en),
      .key_bank (key_bank),
      .key_slot (key_slot),
      .key_delta(key_delta),
      .phase    (phase)
  );

  // REFERENCE
  // Each entry {bank, slot} follows the position of its next key from the first
  // key position that its write used, and keeps its own copy of F.
  reg [KPOS_W-1:0] port_kfirst_s1;
  reg [KPOS_W-1:0] port_kfirst_s2;
  reg [PHASE_W-1:0] port_freq_s1;
  reg [PHASE_W-1:0] port_freq_s2;
  reg [PHASE_W-1:0] ref_pos[0:3];
  reg [PHASE_W-1:0] ref_freq[0:3];
  reg [PHASE_W-1:0] ref_acc[0:3];  // the base product, then one F per key
  reg [3:0] ref_loaded;
  wire [PHASE_W-1:0] port_base_s2 = port_kfirst_s2 * port_freq_s2;

  always @(posedge clk) begin
    port_kfirst_s1 <= kfirst_q[f_bank];
    port_kfirst_s2 <= port_kfirst_s1;
    port_freq_s1   <= f_word[PHASE_W-1:0];
    port_freq_s2   <= port_freq_s1;
    if (!rst_n) begin
      ref_loaded <= 4'd0;
    end else begin
      if (key_en) begin
        ref_pos[{key_bank, key_slot}] <= ref_pos[{key_bank, key_slot}] + 1'b1;
        ref_acc[{
          key_bank, key_slot
        }] <= ref_acc[{key_bank, key_slot}] + ref_freq[{key_bank, key_slot}];
      end
      if (lane_wr) begin
        ref_acc[{wr_bank, wr_beat[4]}]    <= port_base_s2;
        ref_pos[{wr_bank, wr_beat[4]}]    <= {{(PHASE_W - KPOS_W) {1'b0}}, port_kfirst_s2};
        ref_freq[{wr_bank, wr_beat[4]}]   <= port_freq_s2;
        ref_loaded[{wr_bank, wr_beat[4]}] <= 1'b1;
      end
    end
  end

  // NEIGHBOURS
  // A pass steps only a loaded bank that no write touches in the same cycle, and
  // the settings of a bank stay still while its beats are in the write pipeline.
  reg started_q = 1'b0;
  reg settled_q = 1'b0;  // the write pipeline holds port values
  always @(posedge clk) begin
    started_q <= 1'b1;
    settled_q <= started_q;
  end
  always @(*) begin
    assume (started_q || !rst_n);
    if (key_en) begin
      assume (ref_loaded[{key_bank, key_slot}]);
      assume (!(lane_wr && (wr_bank == key_bank) && (wr_beat[4] == key_slot)));
    end
  end

  // PROPERTY
  // The proof has two tasks. The state task shows that every key's phase is the
  // reference accumulator plus delta x F, where the accumulator starts from
  // KFIRST x F and adds F once per key. The math task shows, on the reference
  // alone, that this equals (p + delta) x F, p being the key's position. The small
  // product itself is proved for every state by hh_rope_booth_prove and taken as
  // given here. Each task is then a small induction.
  wire [PHASE_W-1:0] key_delta_ext = {{(PHASE_W - 7) {key_delta[6]}}, key_delta};
  wire [1:0] key_entry = {key_bank, key_slot};
  wire [PHASE_W-1:0] key_pos = ref_pos[key_entry] + key_delta_ext;
  wire [PHASE_W-1:0] want = key_pos * ref_freq[key_entry];
  wire [PHASE_W-1:0] stepped = ref_acc[key_entry] + key_delta_ext * ref_freq[key_entry];
  integer e;

`ifdef PROVE_MATH
  always @(*) begin
    if (rst_n && started_q) begin
      if (key_en) assert (stepped == want);
      for (e = 0; e < 4; e = e + 1) begin
        if (ref_loaded[e]) assert (ref_acc[e] == ref_pos[e] * ref_freq[e]);
      end
    end
  end
`else
  wire [PHASE_W-1:0] booth_want = u_phase.key_acc + key_delta_ext * u_phase.key_freq;
  wire [PHASE_W-1:0] wr_sum_s2 = u_wr.low_s2[0+:PHASE_W] +
      {u_wr.high_s2[0+:PHASE_W-KPOS_W/2], {(KPOS_W / 2) {1'b0}}};

  always @(*) begin
    assume (phase == booth_want);
    if (rst_n && key_en) assert (phase == stepped);
  end

  // Invariants of the induction: the write pipeline and every loaded bank entry
  always @(*) begin
    if (rst_n && started_q) begin
      assert (u_wr.kfirst_s1 == port_kfirst_s1);
      assert (u_wr.freq_s1[0+:PHASE_W] == port_freq_s1);
      if (settled_q) begin
        assert (u_wr.freq_s2[0+:PHASE_W] == port_freq_s2);
        assert (wr_sum_s2 == port_base_s2);
      end
      for (e = 0; e < 4; e = e + 1) begin
        if (ref_loaded[e]) begin
          assert (u_phase.phase_freq_q[e] == ref_freq[e]);
          assert (u_phase.phase_acc_q[e] == ref_acc[e]);
        end
      end
    end
  end
`endif

endmodule
