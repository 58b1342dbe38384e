// Proof harness of a lane's small product: phase = acc + delta x F for every bank entry.
module hh_rope_booth_prove (
    input       clk,
    input       wr_en,
    input       wr_bank,
    input       wr_slot,
    input [9:0] wr_freq,
    input [9:0] wr_base,
    input       key_en,
    input       key_bank,
    input       key_slot,
    input [6:0] key_delta
);

  // A 10-bit phase, as in hh_rope_phase_prove. The bank entries start free, so the identity holds for every
  // state, reachable or not.
  localparam PHASE_W = 10;

  wire [PHASE_W-1:0] phase;

  hh_rope_phase #(
      .PHASE_W(PHASE_W)
  ) u_phase (
      .clk      (clk),
      .wr_en    (wr_en),
      .wr_bank  (wr_bank),
      .wr_slot  (wr_slot),
      .wr_freq  (wr_freq),
      .wr_base  (wr_base),
      .key_en   (key_en),
      .key_bank (key_bank),
      .key_slot (key_slot),
      .key_delta(key_delta),
      .phase    (phase)
  );

  wire [PHASE_W-1:0] key_delta_ext = {{(PHASE_W - 7) {key_delta[6]}}, key_delta};

  always @(*) begin
    assert (phase == u_phase.key_acc + key_delta_ext * u_phase.key_freq);
  end

endmodule
