// Bank count and path choice of the key stream, with the marker pipeline of the long path.
module hh_rope_path (
    clk,
    rst_n,
    deq_k_valid,
    deq_k_kind,
    deq_k_tag,
    deq_k_pos,
    deq_k_chunk,
    deq_k_last,
    deq_k_scale,
    deq_k_nonfinite,
    key_position,
    bank_long,
    path_start,
    path_take,
    path_bank,
    path_next,
    path_long,
    rope_k_valid,
    rope_k_kind,
    rope_k_tag,
    rope_k_pos,
    rope_k_position,
    rope_k_chunk,
    rope_k_last,
    rope_k_scale,
    rope_k_nonfinite
);

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  // SIDE RECORD
  localparam SIDE_KIND_LSB = 0;
  localparam SIDE_TAG_LSB = SIDE_KIND_LSB + KIND_W;
  localparam SIDE_POS_LSB = SIDE_TAG_LSB + TAG_W;
  localparam SIDE_CHUNK_BIT = SIDE_POS_LSB + POS_W;
  localparam SIDE_LAST_BIT = SIDE_CHUNK_BIT + 1;
  localparam SIDE_SCALE_LSB = SIDE_LAST_BIT + 1;
  localparam SIDE_NONFINITE_BIT = SIDE_SCALE_LSB + FP32_W;
  localparam SIDE_POSITION_LSB = SIDE_NONFINITE_BIT + 1;
  localparam SIDE_W = SIDE_POSITION_LSB + POS_W;

  input clk;
  input rst_n;

  // DECODED KEYS
  input deq_k_valid;
  input [KIND_W-1:0] deq_k_kind;
  input [TAG_W-1:0] deq_k_tag;
  input [POS_W-1:0] deq_k_pos;
  input deq_k_chunk;
  input deq_k_last;
  input [FP32_W-1:0] deq_k_scale;
  input deq_k_nonfinite;
  input [POS_W-1:0] key_position;  // sequence position of the arriving key, for the long path

  // BANKS
  input [1:0] bank_long;  // the settings of bank b send its pass on the long path
  output path_start;  // a START arrives
  output path_take;  // the arriving item takes the long path
  output path_bank;  // bank of the pass, from the cycle after its START
  output path_next;  // bank that the next START takes
  output path_long;  // the item leaving is a long-path item

  // ROTATED KEYS
  output rope_k_valid;
  output [KIND_W-1:0] rope_k_kind;
  output [TAG_W-1:0] rope_k_tag;
  output [POS_W-1:0] rope_k_pos;
  output [POS_W-1:0] rope_k_position;
  output rope_k_chunk;
  output rope_k_last;
  output [FP32_W-1:0] rope_k_scale;
  output rope_k_nonfinite;

  // PATH CHOICE
  // Every START steps the bank. The items of a long pass (RoPE, or a tree with ALiBi)
  // from START to END take the long path, and every other item the short one.
  reg  path_bank_q;
  reg  path_next_q;
  reg  path_long_q;

  wire in_start = deq_k_valid && (deq_k_kind == KIND_START);
  wire in_end = deq_k_valid && (deq_k_kind == KIND_END);
  wire in_long = in_start ? bank_long[path_next_q] : path_long_q;
  wire in_take = deq_k_valid && in_long;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_bank_q <= 1'b0;
      path_next_q <= 1'b0;
      path_long_q <= 1'b0;
    end else begin
      if (in_start) begin
        path_bank_q <= path_next_q;
        path_next_q <= !path_next_q;
        path_long_q <= bank_long[path_next_q];
      end else if (in_end) begin
        path_long_q <= 1'b0;
      end
    end
  end

  assign path_start = in_start;
  assign path_take  = in_take;
  assign path_bank  = path_bank_q;
  assign path_next  = path_next_q;

  // LONG PATH
  // Valid bits are reset, the records are not.
  wire [SIDE_W-1:0] side_in;
  assign side_in[SIDE_KIND_LSB+:KIND_W] = deq_k_kind;
  assign side_in[SIDE_TAG_LSB+:TAG_W] = deq_k_tag;
  assign side_in[SIDE_POS_LSB+:POS_W] = deq_k_pos;
  assign side_in[SIDE_CHUNK_BIT] = deq_k_chunk;
  assign side_in[SIDE_LAST_BIT] = deq_k_last;
  assign side_in[SIDE_SCALE_LSB+:FP32_W] = deq_k_scale;
  assign side_in[SIDE_NONFINITE_BIT] = deq_k_nonfinite;
  assign side_in[SIDE_POSITION_LSB+:POS_W] = key_position;

  reg side_valid_q[1:ROPE_LAT];
  reg [SIDE_W-1:0] side_q[1:ROPE_LAT];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 1; t <= ROPE_LAT; t = t + 1) begin
        side_valid_q[t] <= 1'b0;
      end
    end else begin
      side_valid_q[1] <= in_take;
      for (t = 2; t <= ROPE_LAT; t = t + 1) begin
        side_valid_q[t] <= side_valid_q[t-1];
      end
    end
  end

  always @(posedge clk) begin
    side_q[1] <= side_in;
    for (t = 2; t <= ROPE_LAT; t = t + 1) begin
      side_q[t] <= side_q[t-1];
    end
  end

  // OUTPUT
  // The entry gate keeps the two paths apart, so a long-path item never leaves with
  // a short-path one. The bound checker asserts it.
  wire out_long = side_valid_q[ROPE_LAT];
  wire [SIDE_W-1:0] out_rec = out_long ? side_q[ROPE_LAT] : side_in;

  assign path_long        = out_long;
  assign rope_k_valid     = out_long || (deq_k_valid && !in_long);
  assign rope_k_kind      = out_rec[SIDE_KIND_LSB+:KIND_W];
  assign rope_k_tag       = out_rec[SIDE_TAG_LSB+:TAG_W];
  assign rope_k_pos       = out_rec[SIDE_POS_LSB+:POS_W];
  assign rope_k_position  = out_long ? out_rec[SIDE_POSITION_LSB+:POS_W] : deq_k_pos;
  assign rope_k_chunk     = out_rec[SIDE_CHUNK_BIT];
  assign rope_k_last      = out_rec[SIDE_LAST_BIT];
  assign rope_k_scale     = out_rec[SIDE_SCALE_LSB+:FP32_W];
  assign rope_k_nonfinite = out_rec[SIDE_NONFINITE_BIT];

endmodule
