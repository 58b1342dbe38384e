// Frequency beats into the banks, with the base product of each word.
module hh_rope_wr (
    clk,
    rst_n,
    f_we,
    f_bank,
    f_beat,
    f_data,
    bank_kfirst,
    wr_valid,
    wr_bank,
    wr_beat,
    wr_freq,
    wr_base
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  // Reduced only in proofs
  parameter PHASE_W = RPHASE_W;
  parameter KPOS_W = POS_W;

  localparam WORD_BITS = 64;
  localparam LOW_W = KPOS_W / 2;
  localparam HIGH_W = KPOS_W - LOW_W;

  input clk;
  input rst_n;

  // BEAT
  input f_we;
  input f_bank;
  input [ROPE_FBEAT_W-1:0] f_beat;
  /* verilator lint_off UNUSEDSIGNAL */
  input [RBEAT_WORDS*WORD_BITS-1:0] f_data;  // bits 63:48 of each word are ignored
  /* verilator lint_on UNUSEDSIGNAL */
  input [2*KPOS_W-1:0] bank_kfirst;  // first key position of banks 0 and 1

  // BANK WRITE, THREE CYCLES AFTER THE BEAT
  output wr_valid;
  output wr_bank;
  output [ROPE_FBEAT_W-1:0] wr_beat;
  output [RBEAT_WORDS*PHASE_W-1:0] wr_freq;
  output [RBEAT_WORDS*PHASE_W-1:0] wr_base;

  // STAGE 1: BEAT REGISTER
  reg valid_s1;
  reg bank_s1;
  reg [ROPE_FBEAT_W-1:0] beat_s1;
  reg [RBEAT_WORDS*PHASE_W-1:0] freq_s1;
  reg [KPOS_W-1:0] kfirst_s1;

  integer w;
  always @(posedge clk) begin
    bank_s1   <= f_bank;
    beat_s1   <= f_beat;
    kfirst_s1 <= bank_kfirst[f_bank*KPOS_W+:KPOS_W];
    for (w = 0; w < RBEAT_WORDS; w = w + 1) begin
      freq_s1[w*PHASE_W+:PHASE_W] <= f_data[w*WORD_BITS+:PHASE_W];
    end
  end

  // STAGE 2: HALF PRODUCTS
  // KFIRST x F in two halves of the position, each narrow enough for one cycle.
  reg valid_s2;
  reg bank_s2;
  reg [ROPE_FBEAT_W-1:0] beat_s2;
  reg [RBEAT_WORDS*PHASE_W-1:0] freq_s2;
  reg [RBEAT_WORDS*PHASE_W-1:0] low_s2;
  reg [RBEAT_WORDS*(PHASE_W-LOW_W)-1:0] high_s2;

  wire [LOW_W-1:0] kfirst_low = kfirst_s1[LOW_W-1:0];
  wire [HIGH_W-1:0] kfirst_high = kfirst_s1[KPOS_W-1:LOW_W];

  always @(posedge clk) begin
    bank_s2 <= bank_s1;
    beat_s2 <= beat_s1;
    freq_s2 <= freq_s1;
    for (w = 0; w < RBEAT_WORDS; w = w + 1) begin
      low_s2[w*PHASE_W+:PHASE_W] <= kfirst_low * freq_s1[w*PHASE_W+:PHASE_W];
      high_s2[w*(PHASE_W-LOW_W)+:PHASE_W-LOW_W] <= kfirst_high * freq_s1[w*PHASE_W+:PHASE_W-LOW_W];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= f_we;
      valid_s2 <= valid_s1;
    end
  end

  // STAGE 3: BASE PRODUCTS
  genvar k;
  generate
    for (k = 0; k < RBEAT_WORDS; k = k + 1) begin : g_word
      assign wr_base[k*PHASE_W+:PHASE_W] = low_s2[k*PHASE_W+:PHASE_W] +
          {high_s2[k*(PHASE_W-LOW_W)+:PHASE_W-LOW_W], {LOW_W{1'b0}}};
    end
  endgenerate

  assign wr_valid = valid_s2;
  assign wr_bank  = bank_s2;
  assign wr_beat  = beat_s2;
  assign wr_freq  = freq_s2;

endmodule
