// Entry gate feeding the K lane, as hh_kvf connects them, for the proof of M72.
module M72_pair #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    abort_vec,
    tag_busy,
    item_valid,
    item_pop,
    item,
    resident_k,
    resident_v,
    skey_valid,
    skey_data,
    sval_valid,
    sval_data,
    scale_pop,
    deq_q_loaded,
    out_release,
    vline_busy,
    rd_data,
    cmd_valid,
    cmd_read,
    cmd_addr,
    cmd_clear,
    cmd_vscale,
    two_chunks,
    rope_pass,
    job_end_valid,
    job_end_tag,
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
  `include "hh_stream.vh"

  localparam ROB_ADDR_W = 9;
  localparam ITEM_W = KIND_W + TAG_W + 2 * TOFF_W + ROB_ADDR_W + POS_W;
  localparam LOP_W = 3;
  localparam DOT_WIDTH = 128;

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  input [NUM_TAGS-1:0] tag_busy;
  input item_valid;
  output item_pop;
  input [ITEM_W-1:0] item;
  input [ROB_BEATS-1:0] resident_k;
  input [ROB_BEATS-1:0] resident_v;
  input skey_valid;
  input [M_DATA_W-1:0] skey_data;
  input sval_valid;
  input [M_DATA_W-1:0] sval_data;
  output scale_pop;
  input deq_q_loaded;
  input out_release;
  input vline_busy;
  input [KV_DATA_W-1:0] rd_data;
  output cmd_valid;
  output cmd_read;
  output [ROB_ADDR_W-1:0] cmd_addr;
  output cmd_clear;
  output [BSCALE_W-1:0] cmd_vscale;
  output two_chunks;
  output rope_pass;
  output job_end_valid;
  output [TAG_W-1:0] job_end_tag;
  output out_valid;
  output [KIND_W-1:0] out_kind;
  output [TAG_W-1:0] out_tag;
  output [POS_W-1:0] out_pos;
  output out_chunk;
  output out_last;
  output [DOT_WIDTH*16-1:0] out_data;
  output [FP32_W-1:0] out_scale;
  output [BSCALE_W-1:0] out_bscale;

  wire [KIND_W-1:0] cmd_kind;
  wire [TAG_W-1:0] cmd_tag;
  wire [POS_W-1:0] cmd_pos;
  wire [LOP_W-1:0] cmd_op;
  wire [1:0] cmd_part;
  wire cmd_chunk;
  wire cmd_last;
  wire cmd_block;
  wire [BSCALE_W-1:0] cmd_kscale;

  hh_kvf_gate u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_vec    (abort_vec),
      .tag_busy     (tag_busy),
      .item_valid   (item_valid),
      .item_pop     (item_pop),
      .item         (item),
      .resident_k   (resident_k),
      .resident_v   (resident_v),
      .skey_valid   (skey_valid),
      .skey_data    (skey_data),
      .sval_valid   (sval_valid),
      .sval_data    (sval_data),
      .scale_pop    (scale_pop),
      .deq_q_loaded (deq_q_loaded),
      .out_release  (out_release),
      .vline_busy   (vline_busy),
      .cmd_valid    (cmd_valid),
      .cmd_kind     (cmd_kind),
      .cmd_tag      (cmd_tag),
      .cmd_pos      (cmd_pos),
      .cmd_read     (cmd_read),
      .cmd_addr     (cmd_addr),
      .cmd_clear    (cmd_clear),
      .cmd_op       (cmd_op),
      .cmd_part     (cmd_part),
      .cmd_chunk    (cmd_chunk),
      .cmd_last     (cmd_last),
      .cmd_block    (cmd_block),
      .cmd_kscale   (cmd_kscale),
      .cmd_vscale   (cmd_vscale),
      .two_chunks   (two_chunks),
      .rope_pass    (rope_pass),
      .job_end_valid(job_end_valid),
      .job_end_tag  (job_end_tag)
  );

  hh_kvf_lane #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (cmd_valid),
      .cmd_kind  (cmd_kind),
      .cmd_tag   (cmd_tag),
      .cmd_pos   (cmd_pos),
      .cmd_read  (cmd_read),
      .cmd_op    (cmd_op),
      .cmd_part  (cmd_part),
      .cmd_chunk (cmd_chunk),
      .cmd_last  (cmd_last),
      .cmd_block (cmd_block),
      .cmd_scale (cmd_kscale),
      .rd_data   (rd_data),
      .out_valid (out_valid),
      .out_kind  (out_kind),
      .out_tag   (out_tag),
      .out_pos   (out_pos),
      .out_chunk (out_chunk),
      .out_last  (out_last),
      .out_data  (out_data),
      .out_scale (out_scale),
      .out_bscale(out_bscale)
  );

endmodule
