// Soft cap and ALiBi bias of logit passes between the score array and the weight unit.
module hh_logit #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    deq_logit_cfg_we,
    deq_logit_cfg_bank,
    deq_logit_cfg_softcap,
    deq_logit_cfg_alibi,
    deq_logit_cap_we,
    deq_logit_cap_bank,
    deq_logit_cap,
    deq_logit_slope_we,
    deq_logit_slope_bank,
    deq_logit_slope,
    deq_logit_qpos_we,
    deq_logit_qpos_bank,
    deq_logit_qpos,
    logit_bank_free,
    score_valid,
    score_kind,
    score_tag,
    score_s,
    score_attend,
    score_qnonfinite,
    score_knonfinite,
    score_position,
    logit_valid,
    logit_kind,
    logit_tag,
    logit_s,
    logit_attend,
    logit_qnonfinite,
    logit_knonfinite
);

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  // STAGE BUDGET
  // The key position enters the bias so that its product ends with the cap product.
  localparam IN_LAT = 1;  // score register of the rows
  localparam DIST_LAT = 2;  // distance and its FP32 value in hh_logit_bias
  localparam DIST_AT = IN_LAT + TANH_LAT - DIST_LAT;

  input clk;
  input rst_n;

  // BANK WRITES
  input deq_logit_cfg_we;
  input deq_logit_cfg_bank;
  input deq_logit_cfg_softcap;
  input deq_logit_cfg_alibi;
  input deq_logit_cap_we;
  input deq_logit_cap_bank;
  input [FP32_W-1:0] deq_logit_cap;
  input [NUM_ROWS-1:0] deq_logit_slope_we;
  input deq_logit_slope_bank;
  input [NUM_ROWS*FP32_W-1:0] deq_logit_slope;
  input [NUM_ROWS-1:0] deq_logit_qpos_we;
  input deq_logit_qpos_bank;
  input [NUM_ROWS*POS_W-1:0] deq_logit_qpos;
  output logit_bank_free;

  // SCORES
  input score_valid;
  input [KIND_W-1:0] score_kind;
  input [TAG_W-1:0] score_tag;
  input [NUM_ROWS*FP32_W-1:0] score_s;
  input [NUM_ROWS-1:0] score_attend;
  input [NUM_ROWS-1:0] score_qnonfinite;
  input score_knonfinite;
  input [POS_W-1:0] score_position;

  // CAPPED AND BIASED SCORES
  output logit_valid;
  output [KIND_W-1:0] logit_kind;
  output [TAG_W-1:0] logit_tag;
  output [NUM_ROWS*FP32_W-1:0] logit_s;
  output [NUM_ROWS-1:0] logit_attend;
  output [NUM_ROWS-1:0] logit_qnonfinite;
  output logit_knonfinite;

  // LOGIT BANKS
  // Settings and flags steer the path and the poison, so they are reset. CAP,
  // slopes and query positions are operands.
  reg bank_softcap_q[0:1];
  reg bank_alibi_q[0:1];
  reg bank_cap_nonfinite_q[0:1];
  reg [NUM_ROWS-1:0] bank_slope_nonfinite_q[0:1];
  reg [FP32_W-1:0] bank_cap_q[0:1];
  reg [NUM_ROWS*FP32_W-1:0] bank_slope_q[0:1];
  reg [NUM_ROWS*POS_W-1:0] bank_qpos_q[0:1];
  integer b;
  integer r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < 2; b = b + 1) begin
        bank_softcap_q[b]         <= 1'b0;
        bank_alibi_q[b]           <= 1'b0;
        bank_cap_nonfinite_q[b]   <= 1'b0;
        bank_slope_nonfinite_q[b] <= {NUM_ROWS{1'b0}};
      end
    end else begin
      if (deq_logit_cfg_we) begin
        bank_softcap_q[deq_logit_cfg_bank] <= deq_logit_cfg_softcap;
        bank_alibi_q[deq_logit_cfg_bank]   <= deq_logit_cfg_alibi;
      end
      if (deq_logit_cap_we) begin
        bank_cap_nonfinite_q[deq_logit_cap_bank] <= (deq_logit_cap[30:23] == 8'hFF);
      end
      for (r = 0; r < NUM_ROWS; r = r + 1) begin
        if (deq_logit_slope_we[r]) begin
          bank_slope_nonfinite_q[deq_logit_slope_bank][r] <=
              (deq_logit_slope[r*FP32_W+23+:8] == 8'hFF);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (deq_logit_cap_we) begin
      bank_cap_q[deq_logit_cap_bank] <= deq_logit_cap;
    end
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      if (deq_logit_slope_we[r]) begin
        bank_slope_q[deq_logit_slope_bank][r*FP32_W+:FP32_W] <= deq_logit_slope[r*FP32_W+:FP32_W];
      end
      if (deq_logit_qpos_we[r]) begin
        bank_qpos_q[deq_logit_qpos_bank][r*POS_W+:POS_W] <= deq_logit_qpos[r*POS_W+:POS_W];
      end
    end
  end

  // PATH AND BANK COUNT
  wire path_start;
  wire path_bank;
  wire path_next;
  wire path_long;
  wire [NUM_ROWS-1:0] path_qnonfinite;

  hh_logit_path #(
      .NUM_ROWS(NUM_ROWS)
  ) u_path (
      .clk(clk),
      .rst_n(rst_n),
      .score_valid(score_valid),
      .score_kind(score_kind),
      .score_tag(score_tag),
      .score_attend(score_attend),
      .score_qnonfinite(score_qnonfinite),
      .score_knonfinite(score_knonfinite),
      .bank_logit({bank_softcap_q[1] || bank_alibi_q[1], bank_softcap_q[0] || bank_alibi_q[0]}),
      .path_start(path_start),
      .path_bank(path_bank),
      .path_next(path_next),
      .path_long(path_long),
      .path_free(logit_bank_free),
      .out_valid(logit_valid),
      .out_kind(logit_kind),
      .out_tag(logit_tag),
      .out_attend(logit_attend),
      .out_qnonfinite(path_qnonfinite),
      .out_knonfinite(logit_knonfinite)
  );

  // PASS SETTINGS
  reg pass_softcap_q;
  reg pass_alibi_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_softcap_q <= 1'b0;
      pass_alibi_q   <= 1'b0;
    end else if (path_start) begin
      pass_softcap_q <= bank_softcap_q[path_next];
      pass_alibi_q   <= bank_alibi_q[path_next];
    end
  end

  // KEY POSITIONS
  reg [POS_W-1:0] position_q[1:DIST_AT];
  integer t;

  always @(posedge clk) begin
    position_q[1] <= score_position;
    for (t = 2; t <= DIST_AT; t = t + 1) begin
      position_q[t] <= position_q[t-1];
    end
  end

  // ROWS
  // Each stage reads the bank of the pass, which hh_deq rewrites only after the
  // pass's END has left.
  wire [FP32_W-1:0] pass_cap = bank_cap_q[path_bank];
  wire [NUM_ROWS*FP32_W-1:0] pass_slope = bank_slope_q[path_bank];
  wire [NUM_ROWS*POS_W-1:0] pass_qpos = bank_qpos_q[path_bank];
  wire [NUM_ROWS*FP32_W-1:0] long_s;

  genvar g;
  generate
    for (g = 0; g < NUM_ROWS; g = g + 1) begin : g_row
      wire [FP32_W-1:0] row_bias;

      hh_logit_bias u_bias (
          .clk         (clk),
          .key_position(position_q[DIST_AT]),
          .row_qpos    (pass_qpos[g*POS_W+:POS_W]),
          .row_slope   (pass_slope[g*FP32_W+:FP32_W]),
          .bias        (row_bias)
      );

      hh_logit_row u_row (
          .clk         (clk),
          .pass_softcap(pass_softcap_q),
          .pass_alibi  (pass_alibi_q),
          .row_u       (score_s[g*FP32_W+:FP32_W]),
          .row_cap     (pass_cap),
          .row_bias    (row_bias),
          .row_s       (long_s[g*FP32_W+:FP32_W])
      );
    end
  endgenerate

  // OUTPUT
  // A non-finite CAP flags every row of a soft-cap pass, a non-finite slope its own
  // row of an ALiBi pass.
  wire [NUM_ROWS-1:0] pass_flags = {NUM_ROWS{pass_softcap_q && bank_cap_nonfinite_q[path_bank]}} |
      ({NUM_ROWS{pass_alibi_q}} & bank_slope_nonfinite_q[path_bank]);

  assign logit_s = path_long ? long_s : score_s;
  assign logit_qnonfinite = path_long ? (path_qnonfinite | pass_flags) : path_qnonfinite;

endmodule
