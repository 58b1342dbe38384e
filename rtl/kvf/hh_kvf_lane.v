// K or V chunk assembly from reorder-buffer beats.
module hh_kvf_lane #(
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    cmd_valid,
    cmd_kind,
    cmd_tag,
    cmd_pos,
    cmd_read,
    cmd_op,
    cmd_part,
    cmd_chunk,
    cmd_last,
    cmd_block,
    cmd_scale,
    rd_data,
    out_valid,
    out_kind,
    out_tag,
    out_pos,
    out_chunk,
    out_last,
    out_data,
    out_scale,
    out_bscale
);

  `include "hh_defs.vh"
  `include "hh_kvf_cmd.vh"

  localparam CHUNK_W = DOT_WIDTH * 16;
  localparam FULL_W = 2 * KV_DATA_W;  // chunk of 128 elements, reduced builds keep its low bits
  localparam HALF_BEAT_W = KV_DATA_W / 2;
  localparam QUARTER_BEAT_W = KV_DATA_W / 4;
  localparam NIB_W = 4;
  localparam ELEM_W = 16;  // chunk bits per element
  localparam SWORD_W = BSCALE_W;

  input clk;
  input rst_n;
  input cmd_valid;
  input [KIND_W-1:0] cmd_kind;
  input [TAG_W-1:0] cmd_tag;
  input [POS_W-1:0] cmd_pos;
  input cmd_read;
  input [LOP_W-1:0] cmd_op;
  input [CMD_PART_W-1:0] cmd_part;
  input cmd_chunk;
  input cmd_last;
  input cmd_block;  // FP4: the scale word holds block scales
  input [SWORD_W-1:0] cmd_scale;
  input [KV_DATA_W-1:0] rd_data;
  output out_valid;
  output [KIND_W-1:0] out_kind;
  output [TAG_W-1:0] out_tag;
  output [POS_W-1:0] out_pos;
  output out_chunk;
  output out_last;
  output [CHUNK_W-1:0] out_data;
  output [FP32_W-1:0] out_scale;
  output [SWORD_W-1:0] out_bscale;

  // SIDE-BAND FIELDS
  localparam SIDE_SCALE_LSB = 0;
  localparam SIDE_BLOCK_BIT = SIDE_SCALE_LSB + SWORD_W;
  localparam SIDE_LAST_BIT = SIDE_BLOCK_BIT + 1;
  localparam SIDE_CHUNK_BIT = SIDE_LAST_BIT + 1;
  localparam SIDE_PART_LSB = SIDE_CHUNK_BIT + 1;
  localparam SIDE_OP_LSB = SIDE_PART_LSB + CMD_PART_W;
  localparam SIDE_POS_LSB = SIDE_OP_LSB + LOP_W;
  localparam SIDE_TAG_LSB = SIDE_POS_LSB + POS_W;
  localparam SIDE_KIND_LSB = SIDE_TAG_LSB + TAG_W;
  localparam SIDE_W = SIDE_KIND_LSB + KIND_W;

  // COMMAND DELAY
  // Read data lags the command by two registers (macro, then bank select).
  reg valid_s1;
  reg valid_s2;
  reg read_s1;
  reg read_s2;
  reg [SIDE_W-1:0] side_s1;
  reg [SIDE_W-1:0] side_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      read_s1  <= 1'b0;
      read_s2  <= 1'b0;
    end else begin
      valid_s1 <= cmd_valid;
      valid_s2 <= valid_s1;
      read_s1  <= cmd_read;
      read_s2  <= read_s1;
    end
  end

  always @(posedge clk) begin
    side_s1 <= {
      cmd_kind, cmd_tag, cmd_pos, cmd_op, cmd_part, cmd_chunk, cmd_last, cmd_block, cmd_scale
    };
    side_s2 <= side_s1;
  end

  wire [SWORD_W-1:0] scale_s2 = side_s2[SIDE_SCALE_LSB+:SWORD_W];
  wire block_s2 = side_s2[SIDE_BLOCK_BIT];
  wire last_s2 = side_s2[SIDE_LAST_BIT];
  wire chunk_s2 = side_s2[SIDE_CHUNK_BIT];
  wire [CMD_PART_W-1:0] part_s2 = side_s2[SIDE_PART_LSB+:CMD_PART_W];
  wire [LOP_W-1:0] op_s2 = side_s2[SIDE_OP_LSB+:LOP_W];
  wire [POS_W-1:0] pos_s2 = side_s2[SIDE_POS_LSB+:POS_W];
  wire [TAG_W-1:0] tag_s2 = side_s2[SIDE_TAG_LSB+:TAG_W];
  wire [KIND_W-1:0] kind_s2 = side_s2[SIDE_KIND_LSB+:KIND_W];

  // FP4 CODES
  // Each 4-bit code of the selected bytes takes the low bits of its 16-bit element.
  wire [HALF_BEAT_W-1:0] nib_half = part_s2[0] ? rd_data[KV_DATA_W-1:HALF_BEAT_W] :
      rd_data[HALF_BEAT_W-1:0];
  wire [QUARTER_BEAT_W-1:0] nib_quarter = rd_data[part_s2*QUARTER_BEAT_W+:QUARTER_BEAT_W];
  reg [FULL_W-1:0] nib_half_chunk;
  reg [FULL_W-1:0] nib_quarter_chunk;
  integer e;

  always @(*) begin
    nib_half_chunk = {FULL_W{1'b0}};
    nib_quarter_chunk = {FULL_W{1'b0}};
    for (e = 0; e < HALF_BEAT_W / NIB_W; e = e + 1) begin
      nib_half_chunk[e*ELEM_W+:NIB_W] = nib_half[e*NIB_W+:NIB_W];
    end
    for (e = 0; e < QUARTER_BEAT_W / NIB_W; e = e + 1) begin
      nib_quarter_chunk[e*ELEM_W+:NIB_W] = nib_quarter[e*NIB_W+:NIB_W];
    end
  end

  // ASSEMBLY
  reg [KV_DATA_W-1:0] low_q;
  reg [FULL_W-1:0] pair_q;
  reg [FULL_W-1:0] chunk;
  reg emit;

  wire data_s2 = read_s2 && (kind_s2 == KIND_DATA);

  always @(*) begin
    emit  = 1'b0;
    chunk = {FULL_W{1'b0}};
    case (op_s2)
      LOP_SINGLE: begin
        emit  = 1'b1;
        chunk = {{KV_DATA_W{1'b0}}, rd_data};
      end
      LOP_PAIR: begin
        emit  = 1'b1;
        chunk = {rd_data, low_q};
      end
      LOP_FLUSH: begin
        emit  = 1'b1;
        chunk = pair_q;
      end
      LOP_HALF: begin
        emit = 1'b1;
        chunk = {
          {(FULL_W - HALF_BEAT_W) {1'b0}},
          (part_s2[0] ? rd_data[KV_DATA_W-1:HALF_BEAT_W] : rd_data[HALF_BEAT_W-1:0])
        };
      end
      LOP_NIB_HALF: begin
        emit  = 1'b1;
        chunk = nib_half_chunk;
      end
      LOP_NIB_QUARTER: begin
        emit  = 1'b1;
        chunk = nib_quarter_chunk;
      end
      default: emit = 1'b0;
    endcase
  end

  always @(posedge clk) begin
    if (data_s2 && ((op_s2 == LOP_STORE) || (op_s2 == LOP_FLUSH))) begin
      low_q <= rd_data;
    end
    if (data_s2 && (op_s2 == LOP_HOLD)) begin
      pair_q <= {rd_data, low_q};
    end
  end

  // OUTPUT REGISTER
  reg out_valid_q;
  reg [KIND_W-1:0] out_kind_q;
  reg [TAG_W-1:0] out_tag_q;
  reg [POS_W-1:0] out_pos_q;
  reg out_chunk_q;
  reg out_last_q;
  reg [CHUNK_W-1:0] out_data_q;
  reg [FP32_W-1:0] out_scale_q;
  reg [SWORD_W-1:0] out_bscale_q;

  wire marker_s2 = valid_s2 && (kind_s2 != KIND_DATA);
  wire emit_s2 = marker_s2 || (valid_s2 && data_s2 && emit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_kind_q  <= KIND_DATA;
      out_tag_q   <= {TAG_W{1'b0}};
      out_chunk_q <= 1'b0;
      out_last_q  <= 1'b0;
    end else begin
      out_valid_q <= emit_s2;
      out_kind_q  <= kind_s2;
      out_tag_q   <= tag_s2;
      out_chunk_q <= chunk_s2 && !marker_s2;
      out_last_q  <= last_s2 && !marker_s2;
    end
  end

  // Chunk data and scales are zero outside data items. The scale word is the FP32
  // per-token scale outside FP4 passes and the chunk's block scales in them.
  wire chunk_out_s2 = emit_s2 && !marker_s2;

  always @(posedge clk) begin
    out_pos_q    <= marker_s2 ? {POS_W{1'b0}} : pos_s2;
    out_data_q   <= chunk_out_s2 ? chunk[CHUNK_W-1:0] : {CHUNK_W{1'b0}};
    out_scale_q  <= (chunk_out_s2 && !block_s2) ? scale_s2[FP32_W-1:0] : {FP32_W{1'b0}};
    out_bscale_q <= (chunk_out_s2 && block_s2) ? scale_s2 : {SWORD_W{1'b0}};
  end

  assign out_valid = out_valid_q;
  assign out_kind = out_kind_q;
  assign out_tag = out_tag_q;
  assign out_pos = out_pos_q;
  assign out_chunk = out_chunk_q;
  assign out_last = out_last_q;
  assign out_data = out_data_q;
  assign out_scale = out_scale_q;
  assign out_bscale = out_bscale_q;

endmodule
