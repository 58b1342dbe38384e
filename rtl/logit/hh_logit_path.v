// Bank count and path choice of the score stream, with the marker pipeline of the long path.
module hh_logit_path #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    score_valid,
    score_kind,
    score_tag,
    score_attend,
    score_qnonfinite,
    score_knonfinite,
    bank_logit,
    path_start,
    path_bank,
    path_next,
    path_long,
    path_free,
    out_valid,
    out_kind,
    out_tag,
    out_attend,
    out_qnonfinite,
    out_knonfinite
);

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  // SIDE RECORD
  localparam SIDE_KIND_LSB = 0;
  localparam SIDE_TAG_LSB = SIDE_KIND_LSB + KIND_W;
  localparam SIDE_ATTEND_LSB = SIDE_TAG_LSB + TAG_W;
  localparam SIDE_QUERY_NONFINITE_LSB = SIDE_ATTEND_LSB + NUM_ROWS;
  localparam SIDE_KEY_NONFINITE_BIT = SIDE_QUERY_NONFINITE_LSB + NUM_ROWS;
  localparam SIDE_W = SIDE_KEY_NONFINITE_BIT + 1;

  input clk;
  input rst_n;

  // SCORES
  input score_valid;
  input [KIND_W-1:0] score_kind;
  input [TAG_W-1:0] score_tag;
  input [NUM_ROWS-1:0] score_attend;
  input [NUM_ROWS-1:0] score_qnonfinite;
  input score_knonfinite;

  // BANKS
  input [1:0] bank_logit;  // the settings of bank b name a logit pass
  output path_start;  // a START arrives
  output path_bank;  // bank of the pass, from the cycle after its START
  output path_next;  // bank that the next START takes
  output path_long;  // the item leaving is a long-path item
  output path_free;  // the END of a pass leaves

  // ITEMS LEAVING
  output out_valid;
  output [KIND_W-1:0] out_kind;
  output [TAG_W-1:0] out_tag;
  output [NUM_ROWS-1:0] out_attend;
  output [NUM_ROWS-1:0] out_qnonfinite;
  output out_knonfinite;

  // PATH CHOICE
  // Every START steps the bank. The items of a logit pass from START to END take
  // the long path, and every other item the short one.
  reg  path_bank_q;
  reg  path_next_q;
  reg  path_long_q;

  wire in_start = score_valid && (score_kind == KIND_START);
  wire in_end = score_valid && (score_kind == KIND_END);
  wire in_long = in_start ? bank_logit[path_next_q] : path_long_q;
  wire in_take = score_valid && in_long;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_bank_q <= 1'b0;
      path_next_q <= 1'b0;
      path_long_q <= 1'b0;
    end else begin
      if (in_start) begin
        path_bank_q <= path_next_q;
        path_next_q <= !path_next_q;
        path_long_q <= bank_logit[path_next_q];
      end else if (in_end) begin
        path_long_q <= 1'b0;
      end
    end
  end

  assign path_start = in_start;
  assign path_bank  = path_bank_q;
  assign path_next  = path_next_q;

  // LONG PATH
  // Valid bits are reset, the records are not.
  wire [SIDE_W-1:0] side_in;
  assign side_in[SIDE_KIND_LSB+:KIND_W] = score_kind;
  assign side_in[SIDE_TAG_LSB+:TAG_W] = score_tag;
  assign side_in[SIDE_ATTEND_LSB+:NUM_ROWS] = score_attend;
  assign side_in[SIDE_QUERY_NONFINITE_LSB+:NUM_ROWS] = score_qnonfinite;
  assign side_in[SIDE_KEY_NONFINITE_BIT] = score_knonfinite;

  reg side_valid_q[1:LOGIT_LAT];
  reg [SIDE_W-1:0] side_q[1:LOGIT_LAT];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 1; t <= LOGIT_LAT; t = t + 1) begin
        side_valid_q[t] <= 1'b0;
      end
    end else begin
      side_valid_q[1] <= in_take;
      for (t = 2; t <= LOGIT_LAT; t = t + 1) begin
        side_valid_q[t] <= side_valid_q[t-1];
      end
    end
  end

  always @(posedge clk) begin
    side_q[1] <= side_in;
    for (t = 2; t <= LOGIT_LAT; t = t + 1) begin
      side_q[t] <= side_q[t-1];
    end
  end

  // OUTPUT
  // The entry gate keeps the two paths apart, so a long-path item never leaves with
  // a short-path one. The bound checker asserts it.
  wire out_long = side_valid_q[LOGIT_LAT];
  wire [SIDE_W-1:0] out_rec = out_long ? side_q[LOGIT_LAT] : side_in;

  wire out_item = out_long || (score_valid && !in_long);

  assign path_long      = out_long;
  assign path_free      = out_item && (out_rec[SIDE_KIND_LSB+:KIND_W] == KIND_END);
  assign out_valid      = out_item;
  assign out_kind       = out_rec[SIDE_KIND_LSB+:KIND_W];
  assign out_tag        = out_rec[SIDE_TAG_LSB+:TAG_W];
  assign out_attend     = out_rec[SIDE_ATTEND_LSB+:NUM_ROWS];
  assign out_qnonfinite = out_rec[SIDE_QUERY_NONFINITE_LSB+:NUM_ROWS];
  assign out_knonfinite = out_rec[SIDE_KEY_NONFINITE_BIT];

endmodule
