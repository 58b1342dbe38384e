// Pair rotator of one lane, from the key phase to the key element format.
module hh_rope_lane (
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
    lane_rot,
    lane_x,
    lane_y,
    out_x,
    out_y
);

  `include "hh_arith.vh"

  localparam ANGLE_W = 22;  // z in units of 2^-24 of a turn
  localparam STEPS = 16;
  localparam GAIN_W = 19;
  localparam PRE_W = DEC_MAG_W + GAIN_W;  // magnitude times the gain constant
  localparam SH_W = 5;
  localparam T_W = 10;  // exponent of a leading one
  localparam NLEN_W = 4;
  localparam ROUND_SHIFT = 5;
  localparam [RWORD_W-1:0] ROUND_HALF = 22'd16;
  localparam [RWORD_W-1:0] ROUND_HALF_NEG = 22'd17;  // abs() of a negative word adds one
  localparam [T_W-1:0] OUT_EXP_BIAS = 10'd14;
  localparam STAGES = 8;  // stages of steps 1 to 15

  input clk;

  // FREQUENCY WRITE
  input wr_en;
  input wr_bank;
  input wr_slot;
  input [RPHASE_W-1:0] wr_freq;
  input [RPHASE_W-1:0] wr_base;

  // PAIR
  input key_en;
  input key_bank;
  input key_slot;
  input [RDELTA_W-1:0] key_delta;
  input lane_rot;  // rotate, otherwise pass both elements unchanged
  input [DEC_W-1:0] lane_x;
  input [DEC_W-1:0] lane_y;
  output [KEY_W-1:0] out_x;  // ten cycles after the pair
  output [KEY_W-1:0] out_y;

  // CONSTANTS
  // The angle of step 16 is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STEPS*ANGLE_W-1:0] rom_angles;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GAIN_W-1:0] rom_gain;

  hh_rope_rom u_rom (
      .angles(rom_angles),
      .gain  (rom_gain)
  );

  // STAGE 0: PHASE
  // Only bits 47:24 of the phase turn the pair.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RPHASE_W-1:0] lane_phase;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_rope_phase u_phase (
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
      .phase    (lane_phase)
  );

  wire [1:0] phase_quarter = lane_phase[RPHASE_W-1-:2] + {1'b0, lane_phase[RPHASE_W-3]};
  wire [ANGLE_W-1:0] phase_rest = lane_phase[RPHASE_W-3-:ANGLE_W];

  // STAGE 0: ALIGNMENT
  wire x_sign = lane_x[DEC_SIGN_BIT];
  wire y_sign = lane_y[DEC_SIGN_BIT];
  wire [DEC_MAG_W-1:0] x_mag = lane_x[DEC_MAG_LSB+:DEC_MAG_W];
  wire [DEC_MAG_W-1:0] y_mag = lane_y[DEC_MAG_LSB+:DEC_MAG_W];
  wire signed [T_W-1:0] x_exp = {lane_x[DEC_EXP_LSB+DEC_EXP_W-1], lane_x[DEC_EXP_LSB+:DEC_EXP_W]};
  wire signed [T_W-1:0] y_exp = {lane_y[DEC_EXP_LSB+DEC_EXP_W-1], lane_y[DEC_EXP_LSB+:DEC_EXP_W]};

  function [NLEN_W-1:0] bit_length;
    input [DEC_MAG_W-1:0] mag;
    integer b;
    begin
      bit_length = {NLEN_W{1'b0}};
      for (b = 0; b < DEC_MAG_W; b = b + 1) begin
        if (mag[b]) bit_length = b[NLEN_W-1:0] + 1'b1;
      end
    end
  endfunction

  wire signed [T_W-1:0] x_len = {{(T_W - NLEN_W) {1'b0}}, bit_length(x_mag)};
  wire signed [T_W-1:0] y_len = {{(T_W - NLEN_W) {1'b0}}, bit_length(y_mag)};
  wire signed [T_W-1:0] x_top = x_exp + x_len - 10'sd1;
  wire signed [T_W-1:0] y_top = y_exp + y_len - 10'sd1;
  wire x_leads = (y_mag == 0) || ((x_mag != 0) && (x_top >= y_top));
  wire signed [T_W-1:0] pair_top = x_leads ? x_top : y_top;
  wire signed [T_W:0] x_shift = pair_top - x_exp;
  wire signed [T_W:0] y_shift = pair_top - y_exp;

  wire [PRE_W-1:0] x_pre = x_mag * rom_gain;
  wire [PRE_W-1:0] y_pre = y_mag * rom_gain;

  // STAGE 0 REGISTER
  // A lane that does not rotate carries its two decoded elements in the magnitude
  // fields.
  reg [PRE_W-1:0] x_pre_s0;
  reg [PRE_W-1:0] y_pre_s0;
  reg [SH_W-1:0] x_shift_s0;
  reg [SH_W-1:0] y_shift_s0;
  reg x_gone_s0;  // shifted past the window
  reg y_gone_s0;
  reg x_sign_s0;
  reg y_sign_s0;
  reg [T_W-1:0] exp_s0;
  reg [1:0] quarter_s0;
  reg [ANGLE_W-1:0] z_s0;
  reg rot_s0;

  always @(posedge clk) begin
    x_pre_s0   <= lane_rot ? x_pre : {{(PRE_W - DEC_W) {1'b0}}, lane_x};
    y_pre_s0   <= lane_rot ? y_pre : {{(PRE_W - DEC_W) {1'b0}}, lane_y};
    x_shift_s0 <= x_shift[SH_W-1:0];
    y_shift_s0 <= y_shift[SH_W-1:0];
    x_gone_s0  <= (x_shift[T_W:SH_W] != 0);
    y_gone_s0  <= (y_shift[T_W:SH_W] != 0);
    x_sign_s0  <= x_sign;
    y_sign_s0  <= y_sign;
    exp_s0     <= pair_top - OUT_EXP_BIAS;
    quarter_s0 <= phase_quarter;
    z_s0       <= phase_rest;
    rot_s0     <= lane_rot;
  end

  // STAGE 1: SHIFT, SIGN AND STEP 1
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRE_W-1:0] x_aligned = x_gone_s0 ? {PRE_W{1'b0}} : (x_pre_s0 >> x_shift_s0);
  wire [PRE_W-1:0] y_aligned = y_gone_s0 ? {PRE_W{1'b0}} : (y_pre_s0 >> y_shift_s0);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [RWORD_W-1:0] x_plain = {2'b00, x_aligned[RWORD_W-3:0]};
  wire signed [RWORD_W-1:0] y_plain = {2'b00, y_aligned[RWORD_W-3:0]};
  wire signed [RWORD_W-1:0] x_first = !rot_s0 ? x_pre_s0[RWORD_W-1:0] :
      (x_sign_s0 ? -x_plain : x_plain);
  wire signed [RWORD_W-1:0] y_first = !rot_s0 ? y_pre_s0[RWORD_W-1:0] :
      (y_sign_s0 ? -y_plain : y_plain);

  // ANGLE CHAIN
  // The angle runs one step ahead of the pair, so that both directions of a stage
  // come from registers and the pair's adds do not wait for an angle add. Step i
  // turns z_i into z_(i+1). Step 16 needs only the sign of z_16, so the chain ends
  // there.
  wire [ANGLE_W-1:0] z_chain[1:STEPS-1];
  wire [ANGLE_W-1:0] z_after[1:STEPS-1];

  genvar i;
  generate
    for (i = 1; i < STEPS; i = i + 1) begin : g_angle
      hh_rope_add #(
          .WIDTH(ANGLE_W)
      ) u_z (
          .sub(!z_chain[i][ANGLE_W-1]),
          .a  (z_chain[i]),
          .b  (rom_angles[(i-1)*ANGLE_W+:ANGLE_W]),
          .sum(z_after[i])
      );
    end
  endgenerate

  // STAGES 1 TO 8
  // Stage 1 takes step 1 and stage k takes steps 2k - 2 and 2k - 1. After stage k
  // the registers hold z_(2k+1) and the directions of steps 2k and 2k + 1.
  reg signed [RWORD_W-1:0] x_q[1:STAGES];
  reg signed [RWORD_W-1:0] y_q[1:STAGES];
  reg [ANGLE_W-1:0] z_q[1:STAGES];
  reg [1:0] up_q[1:STAGES];  // {step 2k + 1, step 2k}
  reg [T_W-1:0] exp_q[1:STAGES];
  reg [1:0] quarter_q[1:STAGES];
  reg rot_q[1:STAGES];

  wire signed [RWORD_W-1:0] x_one;
  wire signed [RWORD_W-1:0] y_one;

  hh_rope_step #(
      .STEP(1)
  ) u_step1 (
      .rot  (rot_s0),
      .up   (!z_s0[ANGLE_W-1]),
      .x_in (x_first),
      .y_in (y_first),
      .x_out(x_one),
      .y_out(y_one)
  );

  assign z_chain[1] = z_s0;
  assign z_chain[2] = z_after[1];
  wire [ANGLE_W-1:0] z_two = z_after[1];
  wire [ANGLE_W-1:0] z_three = z_after[2];

  always @(posedge clk) begin
    x_q[1]       <= x_one;
    y_q[1]       <= y_one;
    z_q[1]       <= z_three;
    up_q[1]      <= {!z_three[ANGLE_W-1], !z_two[ANGLE_W-1]};
    exp_q[1]     <= exp_s0;
    quarter_q[1] <= quarter_s0;
    rot_q[1]     <= rot_s0;
  end

  genvar k;
  generate
    for (k = 2; k <= STAGES; k = k + 1) begin : g_stage
      wire signed [RWORD_W-1:0] x_mid;
      wire signed [RWORD_W-1:0] y_mid;
      wire signed [RWORD_W-1:0] x_end;
      wire signed [RWORD_W-1:0] y_end;

      hh_rope_step #(
          .STEP(2 * k - 2)
      ) u_even (
          .rot  (rot_q[k-1]),
          .up   (up_q[k-1][0]),
          .x_in (x_q[k-1]),
          .y_in (y_q[k-1]),
          .x_out(x_mid),
          .y_out(y_mid)
      );

      hh_rope_step #(
          .STEP(2 * k - 1)
      ) u_odd (
          .rot  (rot_q[k-1]),
          .up   (up_q[k-1][1]),
          .x_in (x_mid),
          .y_in (y_mid),
          .x_out(x_end),
          .y_out(y_end)
      );

      assign z_chain[2*k-1] = z_q[k-1];
      wire [ANGLE_W-1:0] z_even = z_after[2*k-1];
      wire [ANGLE_W-1:0] z_odd;

      // The last stage needs only the direction of step 16.
      if (k < STAGES) begin : g_odd
        assign z_chain[2*k] = z_after[2*k-1];
        assign z_odd = z_after[2*k];
      end else begin : g_last
        assign z_odd = z_even;
      end

      always @(posedge clk) begin
        x_q[k]       <= x_end;
        y_q[k]       <= y_end;
        z_q[k]       <= z_odd;
        up_q[k]      <= {!z_odd[ANGLE_W-1], !z_even[ANGLE_W-1]};
        exp_q[k]     <= exp_q[k-1];
        quarter_q[k] <= quarter_q[k-1];
        rot_q[k]     <= rot_q[k-1];
      end
    end
  endgenerate

  // STAGE 9: STEP 16
  wire signed [RWORD_W-1:0] x_last;
  wire signed [RWORD_W-1:0] y_last;

  hh_rope_step #(
      .STEP(STEPS)
  ) u_step16 (
      .rot  (rot_q[STAGES]),
      .up   (up_q[STAGES][0]),
      .x_in (x_q[STAGES]),
      .y_in (y_q[STAGES]),
      .x_out(x_last),
      .y_out(y_last)
  );

  // STAGE 9: ROUNDING
  // (abs(w) + 16) >> 5 in one add, where a negative word adds 17 to its complement.
  wire x_neg = x_last[RWORD_W-1];
  wire y_neg = y_last[RWORD_W-1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RWORD_W-1:0] x_round = (x_last ^ {RWORD_W{x_neg}}) + (x_neg ? ROUND_HALF_NEG : ROUND_HALF);
  wire [RWORD_W-1:0] y_round = (y_last ^ {RWORD_W{y_neg}}) + (y_neg ? ROUND_HALF_NEG : ROUND_HALF);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [KEY_MAG_W-1:0] x_mag_out = x_round[ROUND_SHIFT+:KEY_MAG_W];
  wire [KEY_MAG_W-1:0] y_mag_out = y_round[ROUND_SHIFT+:KEY_MAG_W];

  // STAGE 9: QUADRANT FOLD
  reg [KEY_MAG_W-1:0] fold_x_mag;
  reg [KEY_MAG_W-1:0] fold_y_mag;
  reg fold_x_neg;
  reg fold_y_neg;
  always @(*) begin
    case (quarter_q[STAGES])
      2'd0: begin
        fold_x_mag = x_mag_out;
        fold_x_neg = x_neg;
        fold_y_mag = y_mag_out;
        fold_y_neg = y_neg;
      end
      2'd1: begin
        fold_x_mag = y_mag_out;
        fold_x_neg = !y_neg;
        fold_y_mag = x_mag_out;
        fold_y_neg = x_neg;
      end
      2'd2: begin
        fold_x_mag = x_mag_out;
        fold_x_neg = !x_neg;
        fold_y_mag = y_mag_out;
        fold_y_neg = !y_neg;
      end
      default: begin
        fold_x_mag = y_mag_out;
        fold_x_neg = y_neg;
        fold_y_mag = x_mag_out;
        fold_y_neg = !x_neg;
      end
    endcase
  end

  // STAGE 9: KEY ELEMENT FORMAT
  // A zero magnitude leaves as +0 with exponent 0. A lane that does not rotate maps
  // its decoded elements exactly.
  wire [DEC_W-1:0] x_raw = x_q[STAGES][DEC_W-1:0];
  wire [DEC_W-1:0] y_raw = y_q[STAGES][DEC_W-1:0];
  wire x_zero = (fold_x_mag == 0);
  wire y_zero = (fold_y_mag == 0);
  wire [T_W-1:0] exp_out = exp_q[STAGES];

  wire [KEY_W-1:0] x_rotated = x_zero ? {KEY_W{1'b0}} : {fold_x_neg, exp_out, fold_x_mag};
  wire [KEY_W-1:0] y_rotated = y_zero ? {KEY_W{1'b0}} : {fold_y_neg, exp_out, fold_y_mag};
  wire [KEY_W-1:0] x_mapped = key_from_dec(x_raw);
  wire [KEY_W-1:0] y_mapped = key_from_dec(y_raw);

  reg [KEY_W-1:0] out_x_q;
  reg [KEY_W-1:0] out_y_q;
  always @(posedge clk) begin
    out_x_q <= rot_q[STAGES] ? x_rotated : x_mapped;
    out_y_q <= rot_q[STAGES] ? y_rotated : y_mapped;
  end

  assign out_x = out_x_q;
  assign out_y = out_y_q;

endmodule
