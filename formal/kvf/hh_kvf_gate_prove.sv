// Proof harness of entry-gate progress: resident keys and credited STARTs pass within a bound.
module hh_kvf_gate_prove (
    clk,
    rst_n,
    abort_vec,
    tag_busy,
    item_valid,
    item,
    resident_k,
    resident_v,
    skey_valid,
    sval_valid,
    deq_q_loaded,
    out_release
);

  localparam NUM_ROWS = 8;
  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_pipe.vh"
  `include "hh_kvf_item.vh"
  `include "hh_kvf_cmd.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  input [NUM_TAGS-1:0] tag_busy;
  input item_valid;
  input [ITEM_W-1:0] item;
  input [ROB_BEATS-1:0] resident_k;
  input [ROB_BEATS-1:0] resident_v;
  input skey_valid;
  input sval_valid;
  input deq_q_loaded;
  input out_release;

  localparam VLINE = V_DELAY + ROPE_LAT + LOGIT_LAT + 1;

  wire item_pop;
  wire scale_pop;
  wire cmd_valid;
  wire [KIND_W-1:0] cmd_kind;
  wire [TAG_W-1:0] cmd_tag;
  wire [POS_W-1:0] cmd_pos;
  wire cmd_read;
  wire [ROB_ADDR_W-1:0] cmd_addr;
  wire cmd_clear;
  wire [LOP_W-1:0] cmd_op;
  wire [CMD_PART_W-1:0] cmd_part;
  wire cmd_chunk;
  wire cmd_last;
  wire cmd_block;
  wire [BSCALE_W-1:0] cmd_kscale;
  wire [BSCALE_W-1:0] cmd_vscale;
  wire two_chunks;
  wire rope_pass;
  wire logit_pass;
  wire job_end_valid;
  wire [TAG_W-1:0] job_end_tag;

  // V LINE
  // hh_kvf replays every K command on V through a line of VLINE stages, and
  // the gate starts a pass only when the line is empty.
  reg [VLINE-1:0] vline_q;
  wire vline_busy = |vline_q;

  always @(posedge clk) begin
    if (!rst_n) vline_q <= {VLINE{1'b0}};
    else vline_q <= {vline_q[VLINE-2:0], cmd_read || cmd_clear};
  end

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
      .skey_data    ({M_DATA_W{1'b0}}),
      .sval_valid   (sval_valid),
      .sval_data    ({M_DATA_W{1'b0}}),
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
      .logit_pass   (logit_pass),
      .job_end_valid(job_end_valid),
      .job_end_tag  (job_end_tag)
  );

  // WAITS
  // A key is ready when the head item is a page, every K and V beat of its
  // next key is resident and its scales are in. A START is ready when its
  // query credit is in and the previous pass has been released.
  wire key_ready = u_gate.head_data && u_gate.key_resident && u_gate.scales_ready;
  wire start_ready = item_valid && (item[I_KIND_LSB+:KIND_W] == KIND_START) && (u_gate.credit_q != 3'd0)
      && u_gate.released && !u_gate.key_busy_q;

  reg [1:0] busy_run_q;  // cycles in a row inside one key
  reg [5:0] start_wait_q;

  always @(posedge clk) begin
    if (!rst_n || !u_gate.key_busy_q) busy_run_q <= 2'd0;
    else if (busy_run_q != 2'd3) busy_run_q <= busy_run_q + 2'd1;
    if (!rst_n || !start_ready || u_gate.start_go) start_wait_q <= 6'd0;
    else if (start_wait_q != 6'd63) start_wait_q <= start_wait_q + 6'd1;
  end

  // PROPERTIES
  reg started_q;
  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    assume (rst_n == started_q);
    // at most two query banks, so at most two credits ahead
    if (u_gate.credit_q == 3'd2) assume (!deq_q_loaded);
    if (started_q && rst_n) begin
`ifdef PROVE_KEY
      // a ready key has its first beat read in this cycle, or the gate is
      // still reading the beats of the key before it
      if (key_ready) assert (u_gate.key_go || u_gate.key_busy_q);
      // a key's beats are read on consecutive cycles, at most four of them
      if (u_gate.key_busy_q) assert (busy_run_q < 2'd3);
`endif
`ifdef PROVE_START
      // a ready START passes once the V line has drained
      assert (start_wait_q <= VLINE + 1);
`endif
    end
  end

endmodule
