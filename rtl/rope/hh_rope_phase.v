// Frequencies, phase accumulators and key phase of one rotator lane.
module hh_rope_phase (
    clk,
    wr_en,
    wr_bank,
    wr_slot,
    wr_freq,
    wr_base,
    key_en,
    key_bank,
    key_slot,
    key_delta,
    phase
);

  `include "hh_arith.vh"

  parameter PHASE_W = RPHASE_W;  // reduced only in proofs

  localparam DIGITS = 4;  // radix-4 Booth digits of the delta

  input clk;

  // FREQUENCY WRITE
  input wr_en;
  input wr_bank;
  input wr_slot;
  input [PHASE_W-1:0] wr_freq;
  input [PHASE_W-1:0] wr_base;  // first key position times the frequency

  // KEY
  input key_en;  // the key's pair enters, step the accumulator
  input key_bank;
  input key_slot;
  input [RDELTA_W-1:0] key_delta;  // tree depth less the node index, two's complement
  output [PHASE_W-1:0] phase;

  // BANKS
  // Entry {bank, slot}. The accumulator holds the phase of the next key.
  reg [PHASE_W-1:0] phase_freq_q[0:3];
  reg [PHASE_W-1:0] phase_acc_q[0:3];

  wire [1:0] key_sel = {key_bank, key_slot};
  wire [PHASE_W-1:0] key_acc = phase_acc_q[key_sel];
  wire [PHASE_W-1:0] key_freq = phase_freq_q[key_sel];

  // SMALL PRODUCT
  // delta x F in four Booth digits. A negative digit adds the complement of its
  // multiple and a one at the digit's lowest bit.
  wire [2*DIGITS:0] booth_bits = {key_delta[RDELTA_W-1], key_delta, 1'b0};
  wire [DIGITS*PHASE_W-1:0] booth_term;
  wire [PHASE_W-1:0] booth_carry;

  genvar k;
  generate
    for (k = 0; k < DIGITS; k = k + 1) begin : g_digit
      wire [2:0] code = booth_bits[2*k+:3];
      wire one = code[1] ^ code[0];
      wire two = (code == 3'b011) || (code == 3'b100);
      wire neg = code[2];
      wire [PHASE_W-1:0] multiple = one ? key_freq : (two ? {key_freq[PHASE_W-2:0], 1'b0} : {PHASE_W{1'b0}});
      wire [PHASE_W-1:0] signed_multiple = neg ? ~multiple : multiple;
      assign booth_term[k*PHASE_W+:PHASE_W] = signed_multiple << (2 * k);
      assign booth_carry[2*k] = neg;
      assign booth_carry[2*k+1] = 1'b0;
    end
  endgenerate
  assign booth_carry[PHASE_W-1:2*DIGITS] = {(PHASE_W - 2 * DIGITS) {1'b0}};

  // PHASE
  assign phase = key_acc + booth_term[0+:PHASE_W] + booth_term[PHASE_W+:PHASE_W] +
      booth_term[2*PHASE_W+:PHASE_W] + booth_term[3*PHASE_W+:PHASE_W] + booth_carry;

  // ACCUMULATOR STEP
  wire [PHASE_W-1:0] key_acc_next;

  hh_rope_add #(
      .WIDTH(PHASE_W)
  ) u_step (
      .sub(1'b0),
      .a  (key_acc),
      .b  (key_freq),
      .sum(key_acc_next)
  );

  // A bank is written only while no pass uses it, so a write never meets a step of
  // the same entry.
  always @(posedge clk) begin
    if (key_en) begin
      phase_acc_q[key_sel] <= key_acc_next;
    end
    if (wr_en) begin
      phase_freq_q[{wr_bank, wr_slot}] <= wr_freq;
      phase_acc_q[{wr_bank, wr_slot}]  <= wr_base;
    end
  end

endmodule
