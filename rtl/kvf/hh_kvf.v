// K/V fetch unit.
module hh_kvf #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_kpool_base,
    cmd_vpool_base,
    cmd_page_stride,
    cmd_kscale_base,
    cmd_vscale_base,
    cmd_scale_stride,
    seq_kvf_rec_valid,
    kvf_rec_pop,
    seq_kvf_rec,
    bt_page_valid,
    kvf_page_ready,
    bt_page,
    kvf_k_arvalid,
    kg_arready,
    kvf_k_araddr,
    kvf_k_arid,
    kvf_k_arlen,
    kg_rvalid,
    kvf_k_rready,
    kg_rid,
    kg_rdata,
    kg_rresp,
    kg_rlast,
    kvf_v_arvalid,
    vg_arready,
    kvf_v_araddr,
    kvf_v_arid,
    kvf_v_arlen,
    vg_rvalid,
    kvf_v_rready,
    vg_rid,
    vg_rdata,
    vg_rresp,
    vg_rlast,
    kvf_m_arvalid,
    mp_kvf_arready,
    kvf_m_araddr,
    kvf_m_arlen,
    mp_kvf_rvalid,
    mp_kvf_rdata,
    mp_kvf_rresp,
    mp_kvf_rlast,
    deq_q_loaded,
    out_release,
    kvf_k_valid,
    kvf_k_kind,
    kvf_k_tag,
    kvf_k_pos,
    kvf_k_chunk,
    kvf_k_last,
    kvf_k_data,
    kvf_k_scale,
    kvf_k_bscale,
    kvf_v_valid,
    kvf_v_chunk,
    kvf_v_data,
    kvf_v_scale,
    kvf_v_bscale,
    kvf_fault_valid,
    kvf_fault_tag,
    kvf_fault_code,
    kvf_outst_k,
    kvf_outst_v
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_pipe.vh"
  `include "hh_kvf_item.vh"
  `include "hh_kvf_cmd.vh"

  // LOCAL LAYOUTS
  localparam BLEN_W = KV_BURST_LOG2;
  localparam BURST_W = TAG_W + BLEN_W + ROB_ADDR_W + ADDR_W;
  localparam BURST_FIFO_DEPTH = 4;
  localparam ITEM_FIFO_DEPTH = 64;
  localparam SREQ_W = TAG_W + SRUN_N_W + SRING_ADDR_W + ADDR_W;
  localparam SREQ_FIFO_DEPTH = 4;
  localparam OUTST_W = 6;
  localparam SOUTST_W = 8;
  localparam SBEAT_W = M_DATA_W;
  localparam CHUNK_W = DOT_WIDTH * 16;
  localparam ROB_FREE_W = 5;
  localparam SWORD_W = BSCALE_W;

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input [ADDR_W-1:0] cmd_kpool_base;
  input [ADDR_W-1:0] cmd_vpool_base;
  input [31:0] cmd_page_stride;
  input [ADDR_W-1:0] cmd_kscale_base;
  input [ADDR_W-1:0] cmd_vscale_base;
  input [31:0] cmd_scale_stride;

  // PASS RECORDS AND CHECKED PAGES
  input seq_kvf_rec_valid;
  output kvf_rec_pop;
  input [REC_W-1:0] seq_kvf_rec;
  input bt_page_valid;
  output kvf_page_ready;
  input [PAGE_ENTRY_W-1:0] bt_page;

  // K PORT
  output kvf_k_arvalid;
  input kg_arready;
  output [ADDR_W-1:0] kvf_k_araddr;
  output [KV_ID_W-1:0] kvf_k_arid;
  output [AXI_LEN_W-1:0] kvf_k_arlen;
  input kg_rvalid;
  output kvf_k_rready;
  input [KV_ID_W-1:0] kg_rid;
  input [KV_DATA_W-1:0] kg_rdata;
  input [1:0] kg_rresp;
  input kg_rlast;

  // V PORT
  output kvf_v_arvalid;
  input vg_arready;
  output [ADDR_W-1:0] kvf_v_araddr;
  output [KV_ID_W-1:0] kvf_v_arid;
  output [AXI_LEN_W-1:0] kvf_v_arlen;
  input vg_rvalid;
  output kvf_v_rready;
  input [KV_ID_W-1:0] vg_rid;
  input [KV_DATA_W-1:0] vg_rdata;
  input [1:0] vg_rresp;
  input vg_rlast;

  // M PORT CLIENT
  output kvf_m_arvalid;
  input mp_kvf_arready;
  output [ADDR_W-1:0] kvf_m_araddr;
  output [AXI_LEN_W-1:0] kvf_m_arlen;
  input mp_kvf_rvalid;
  input [M_DATA_W-1:0] mp_kvf_rdata;
  input [1:0] mp_kvf_rresp;
  input mp_kvf_rlast;

  // DATAPATH
  input deq_q_loaded;
  input out_release;
  output kvf_k_valid;
  output [KIND_W-1:0] kvf_k_kind;
  output [TAG_W-1:0] kvf_k_tag;
  output [POS_W-1:0] kvf_k_pos;
  output kvf_k_chunk;
  output kvf_k_last;
  output [CHUNK_W-1:0] kvf_k_data;
  output [FP32_W-1:0] kvf_k_scale;
  output [BSCALE_W-1:0] kvf_k_bscale;
  output kvf_v_valid;
  output kvf_v_chunk;
  output [CHUNK_W-1:0] kvf_v_data;
  output [FP32_W-1:0] kvf_v_scale;
  output [BSCALE_W-1:0] kvf_v_bscale;

  // STATUS
  output kvf_fault_valid;
  output [TAG_W-1:0] kvf_fault_tag;
  output [CODE_W-1:0] kvf_fault_code;
  output [OUTST_W-1:0] kvf_outst_k;
  output [OUTST_W-1:0] kvf_outst_v;

  integer i;

  // ABORTS
  // A read error stops the job here at once, a few cycles before hh_cmd raises its abort bit.
  reg [NUM_TAGS-1:0] err_q;
  wire [NUM_TAGS-1:0] abort_vec = cmd_abort | err_q;

  // PLANNER
  wire kburst_push;
  wire vburst_push;
  wire kburst_room;
  wire vburst_room;
  wire [BURST_W-1:0] burst;
  wire item_push;
  wire item_room;
  wire [ITEM_W-1:0] item_in;
  wire sreq_push;
  wire sreq_room;
  wire [SREQ_W-1:0] sreq_in;
  wire [ROB_FREE_W-1:0] rob_free;
  wire sring_free_k;
  wire sring_free_v;

  hh_kvf_plan #(
      .NUM_ROWS(NUM_ROWS)
  ) u_plan (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort_vec        (abort_vec),
      .page_stride      (cmd_page_stride),
      .scale_stride     (cmd_scale_stride),
      .seq_kvf_rec_valid(seq_kvf_rec_valid),
      .kvf_rec_pop      (kvf_rec_pop),
      .seq_kvf_rec      (seq_kvf_rec),
      .bt_page_valid    (bt_page_valid),
      .kvf_page_ready   (kvf_page_ready),
      .bt_page          (bt_page),
      .kburst_push      (kburst_push),
      .vburst_push      (vburst_push),
      .burst_room       (kburst_room && vburst_room),
      .burst            (burst),
      .item_push        (item_push),
      .item_room        (item_room),
      .item             (item_in),
      .sreq_push        (sreq_push),
      .sreq_room        (sreq_room),
      .sreq             (sreq_in),
      .rob_free         (rob_free),
      .sring_free_k     (sring_free_k),
      .sring_free_v     (sring_free_v)
  );

  // QUEUES
  wire kburst_valid;
  wire kburst_pop;
  wire [BURST_W-1:0] kburst;
  wire vburst_valid;
  wire vburst_pop;
  wire [BURST_W-1:0] vburst;
  wire item_valid;
  wire item_pop;
  wire [ITEM_W-1:0] item;
  wire sreq_valid;
  wire sreq_pop;
  wire [SREQ_W-1:0] sreq;
  // Bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(BURST_FIFO_DEPTH+1)-1:0] kburst_count;
  wire [$clog2(BURST_FIFO_DEPTH+1)-1:0] vburst_count;
  wire [$clog2(ITEM_FIFO_DEPTH+1)-1:0] item_count;
  wire [$clog2(SREQ_FIFO_DEPTH+1)-1:0] sreq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_FIFO_DEPTH)
  ) u_kburst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (kburst_push),
      .in_ready (kburst_room),
      .in_data  (burst),
      .out_valid(kburst_valid),
      .out_ready(kburst_pop),
      .out_data (kburst),
      .count    (kburst_count)
  );

  hh_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_FIFO_DEPTH)
  ) u_vburst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (vburst_push),
      .in_ready (vburst_room),
      .in_data  (burst),
      .out_valid(vburst_valid),
      .out_ready(vburst_pop),
      .out_data (vburst),
      .count    (vburst_count)
  );

  hh_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(ITEM_FIFO_DEPTH)
  ) u_item_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_push),
      .in_ready (item_room),
      .in_data  (item_in),
      .out_valid(item_valid),
      .out_ready(item_pop),
      .out_data (item),
      .count    (item_count)
  );

  hh_fifo #(
      .WIDTH(SREQ_W),
      .DEPTH(SREQ_FIFO_DEPTH)
  ) u_sreq_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sreq_push),
      .in_ready (sreq_room),
      .in_data  (sreq_in),
      .out_valid(sreq_valid),
      .out_ready(sreq_pop),
      .out_data (sreq),
      .count    (sreq_count)
  );

  // READ PORTS
  wire k_rd_en;
  wire [ROB_ADDR_W-1:0] k_rd_addr;
  wire k_rd_clear;
  wire [KV_DATA_W-1:0] k_rd_data;
  wire [ROB_BEATS-1:0] k_resident;
  wire k_err_valid;
  wire [TAG_W-1:0] k_err_tag;
  wire [NUM_TAGS*OUTST_W-1:0] k_outst_tag;
  wire k_ar_taken;
  wire [KV_ID_W-1:0] k_ar_taken_id;
  wire k_r_taken;
  wire [KV_ID_W-1:0] k_r_taken_id;

  wire v_rd_en;
  wire [ROB_ADDR_W-1:0] v_rd_addr;
  wire v_rd_clear;
  wire [KV_DATA_W-1:0] v_rd_data;
  wire [ROB_BEATS-1:0] v_resident;
  wire v_err_valid;
  wire [TAG_W-1:0] v_err_tag;
  wire [NUM_TAGS*OUTST_W-1:0] v_outst_tag;
  wire v_ar_taken;
  wire [KV_ID_W-1:0] v_ar_taken_id;
  wire v_r_taken;
  wire [KV_ID_W-1:0] v_r_taken_id;

  hh_kvf_port u_kport (
      .clk        (clk),
      .rst_n      (rst_n),
      .pool_base  (cmd_kpool_base),
      .abort_vec  (abort_vec),
      .burst_valid(kburst_valid),
      .burst_pop  (kburst_pop),
      .burst      (kburst),
      .arvalid    (kvf_k_arvalid),
      .arready    (kg_arready),
      .araddr     (kvf_k_araddr),
      .arid       (kvf_k_arid),
      .arlen      (kvf_k_arlen),
      .rvalid     (kg_rvalid),
      .rready     (kvf_k_rready),
      .rid        (kg_rid),
      .rdata      (kg_rdata),
      .rresp      (kg_rresp),
      .rlast      (kg_rlast),
      .ar_taken   (k_ar_taken),
      .ar_taken_id(k_ar_taken_id),
      .r_taken    (k_r_taken),
      .r_taken_id (k_r_taken_id),
      .rd_en      (k_rd_en),
      .rd_addr    (k_rd_addr),
      .rd_clear   (k_rd_clear),
      .rd_data    (k_rd_data),
      .resident   (k_resident),
      .err_valid  (k_err_valid),
      .err_tag    (k_err_tag),
      .outst_tag  (k_outst_tag),
      .outst      (kvf_outst_k)
  );

  hh_kvf_port u_vport (
      .clk        (clk),
      .rst_n      (rst_n),
      .pool_base  (cmd_vpool_base),
      .abort_vec  (abort_vec),
      .burst_valid(vburst_valid),
      .burst_pop  (vburst_pop),
      .burst      (vburst),
      .arvalid    (kvf_v_arvalid),
      .arready    (vg_arready),
      .araddr     (kvf_v_araddr),
      .arid       (kvf_v_arid),
      .arlen      (kvf_v_arlen),
      .rvalid     (vg_rvalid),
      .rready     (kvf_v_rready),
      .rid        (vg_rid),
      .rdata      (vg_rdata),
      .rresp      (vg_rresp),
      .rlast      (vg_rlast),
      .ar_taken   (v_ar_taken),
      .ar_taken_id(v_ar_taken_id),
      .r_taken    (v_r_taken),
      .r_taken_id (v_r_taken_id),
      .rd_en      (v_rd_en),
      .rd_addr    (v_rd_addr),
      .rd_clear   (v_rd_clear),
      .rd_data    (v_rd_data),
      .resident   (v_resident),
      .err_valid  (v_err_valid),
      .err_tag    (v_err_tag),
      .outst_tag  (v_outst_tag),
      .outst      (kvf_outst_v)
  );

  // PER-TOKEN AND BLOCK SCALES
  wire scale_pop;
  wire skey_valid;
  wire [SBEAT_W-1:0] skey_data;
  wire sval_valid;
  wire [SBEAT_W-1:0] sval_data;
  wire s_err_valid;
  wire [TAG_W-1:0] s_err_tag;
  wire s_err_v;
  wire [NUM_TAGS*SOUTST_W-1:0] s_outst_tag;

  hh_kvf_scale u_scale (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort_vec     (abort_vec),
      .kscale_base   (cmd_kscale_base),
      .vscale_base   (cmd_vscale_base),
      .sreq_valid    (sreq_valid),
      .sreq_pop      (sreq_pop),
      .sreq          (sreq),
      .kvf_m_arvalid (kvf_m_arvalid),
      .mp_kvf_arready(mp_kvf_arready),
      .kvf_m_araddr  (kvf_m_araddr),
      .kvf_m_arlen   (kvf_m_arlen),
      .mp_kvf_rvalid (mp_kvf_rvalid),
      .mp_kvf_rdata  (mp_kvf_rdata),
      .mp_kvf_rresp  (mp_kvf_rresp),
      .mp_kvf_rlast  (mp_kvf_rlast),
      .scale_pop     (scale_pop),
      .skey_valid    (skey_valid),
      .skey_data     (skey_data),
      .sval_valid    (sval_valid),
      .sval_data     (sval_data),
      .sring_free_k  (sring_free_k),
      .sring_free_v  (sring_free_v),
      .err_valid     (s_err_valid),
      .err_tag       (s_err_tag),
      .err_v         (s_err_v),
      .outst_tag     (s_outst_tag)
  );

  // FAULTS
  reg [NUM_TAGS-1:0] fault_pend_q;
  reg [NUM_TAGS-1:0] fault_v_q;
  reg [NUM_TAGS-1:0] tag_busy;
  wire job_end_valid;
  wire [TAG_W-1:0] job_end_tag;
  reg fault_valid_q;
  reg [TAG_W-1:0] fault_tag_q;
  reg [CODE_W-1:0] fault_code_q;
  reg [TAG_W-1:0] fault_pick;
  reg fault_any;

  always @(*) begin
    fault_pick = {TAG_W{1'b0}};
    fault_any  = 1'b0;
    for (i = NUM_TAGS - 1; i >= 0; i = i - 1) begin
      if (fault_pend_q[i]) begin
        fault_pick = i[TAG_W-1:0];
        fault_any  = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q         <= {NUM_TAGS{1'b0}};
      fault_pend_q  <= {NUM_TAGS{1'b0}};
      fault_v_q     <= {NUM_TAGS{1'b0}};
      fault_valid_q <= 1'b0;
      fault_tag_q   <= {TAG_W{1'b0}};
      fault_code_q  <= ERR_NONE;
    end else begin
      fault_valid_q <= fault_any;
      fault_tag_q   <= fault_pick;
      fault_code_q  <= fault_v_q[fault_pick] ? ERR_V_READ : ERR_K_READ;
      if (fault_any) begin
        fault_pend_q[fault_pick] <= 1'b0;
      end
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (!abort_vec[i]) begin
          if (k_err_valid && (k_err_tag == i[TAG_W-1:0])) begin
            err_q[i] <= 1'b1;
            fault_pend_q[i] <= 1'b1;
            fault_v_q[i] <= 1'b0;
          end else if (v_err_valid && (v_err_tag == i[TAG_W-1:0])) begin
            err_q[i] <= 1'b1;
            fault_pend_q[i] <= 1'b1;
            fault_v_q[i] <= 1'b1;
          end else if (s_err_valid && (s_err_tag == i[TAG_W-1:0])) begin
            err_q[i] <= 1'b1;
            fault_pend_q[i] <= 1'b1;
            fault_v_q[i] <= s_err_v;
          end
        end
        if (job_end_valid && (job_end_tag == i[TAG_W-1:0])) begin
          err_q[i] <= 1'b0;
        end
      end
    end
  end

  assign kvf_fault_valid = fault_valid_q;
  assign kvf_fault_tag   = fault_tag_q;
  assign kvf_fault_code  = fault_code_q;

  // A job end waits for its reads on every port and for its own fault report.
  always @(*) begin
    for (i = 0; i < NUM_TAGS; i = i + 1) begin
      tag_busy[i] = (k_outst_tag[i*OUTST_W+:OUTST_W] != {OUTST_W{1'b0}})
          || (v_outst_tag[i*OUTST_W+:OUTST_W] != {OUTST_W{1'b0}})
          || (s_outst_tag[i*SOUTST_W+:SOUTST_W] != {SOUTST_W{1'b0}})
          || fault_pend_q[i] || fault_valid_q && (fault_tag_q == i[TAG_W-1:0]);
    end
  end

  // ENTRY GATE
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
  wire [SWORD_W-1:0] cmd_kscale;
  wire [SWORD_W-1:0] cmd_vscale;
  wire two_chunks;
  wire rope_pass;
  wire logit_pass;
  reg vline_busy;

  hh_kvf_gate #(
      .NUM_ROWS(NUM_ROWS)
  ) u_gate (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort_vec    (abort_vec),
      .tag_busy     (tag_busy),
      .item_valid   (item_valid),
      .item_pop     (item_pop),
      .item         (item),
      .resident_k   (k_resident),
      .resident_v   (v_resident),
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
      .logit_pass   (logit_pass),
      .job_end_valid(job_end_valid),
      .job_end_tag  (job_end_tag)
  );

  assign k_rd_en    = cmd_read;
  assign k_rd_addr  = cmd_addr;
  assign k_rd_clear = cmd_clear;

  // EARLY FREE
  // A span of 16 slots whose K and V beats are all in is handed back up to 64 slots
  // before the gate reads it. A beat for a slot whose previous beat is still unread
  // waits in the write queue. The latency samples take both handshakes from the
  // ports' registers, each one cycle late, so that they measure the bus latency.
  wire start_push = item_push && (item_in[I_KIND_LSB+:KIND_W] == KIND_START);
  wire start_pop = item_pop && (item[I_KIND_LSB+:KIND_W] == KIND_START);

  hh_kvf_ahead u_ahead (
      .clk       (clk),
      .rst_n     (rst_n),
      .resident_k(k_resident),
      .resident_v(v_resident),
      .rd_clear  (cmd_clear),
      .start_push(start_push),
      .start_pop (start_pop),
      .start_slot(item_in[I_ROB_LSB+:ROB_ADDR_W]),
      .k_ar_take (k_ar_taken),
      .k_ar_id   (k_ar_taken_id),
      .k_r_take  (k_r_taken),
      .k_r_id    (k_r_taken_id),
      .v_ar_take (v_ar_taken),
      .v_ar_id   (v_ar_taken_id),
      .v_r_take  (v_r_taken),
      .v_r_id    (v_r_taken_id),
      .rob_free  (rob_free)
  );

  // K CHUNKS
  hh_kvf_lane #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_klane (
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
      .rd_data   (k_rd_data),
      .out_valid (kvf_k_valid),
      .out_kind  (kvf_k_kind),
      .out_tag   (kvf_k_tag),
      .out_pos   (kvf_k_pos),
      .out_chunk (kvf_k_chunk),
      .out_last  (kvf_k_last),
      .out_data  (kvf_k_data),
      .out_scale (kvf_k_scale),
      .out_bscale(kvf_k_bscale)
  );

  // V DELAY LINE
  // V replays the K reads V_DELAY cycles later, plus one for a two-chunk key,
  // because V follows the key's last K chunk. It waits ROPE_LAT more in a pass
  // whose keys take the long path of hh_rope, and LOGIT_LAT more in one whose
  // scores take the long path of hh_logit.
  localparam VCMD_SCALE_LSB = 0;
  localparam VCMD_BLOCK_BIT = VCMD_SCALE_LSB + SWORD_W;
  localparam VCMD_LAST_BIT = VCMD_BLOCK_BIT + 1;
  localparam VCMD_CHUNK_BIT = VCMD_LAST_BIT + 1;
  localparam VCMD_PART_LSB = VCMD_CHUNK_BIT + 1;
  localparam VCMD_OP_LSB = VCMD_PART_LSB + CMD_PART_W;
  localparam VCMD_ADDR_LSB = VCMD_OP_LSB + LOP_W;
  localparam VCMD_CLEAR_BIT = VCMD_ADDR_LSB + ROB_ADDR_W;
  localparam VCMD_READ_BIT = VCMD_CLEAR_BIT + 1;
  localparam VCMD_W = VCMD_READ_BIT + 1;
  localparam VLINE = V_DELAY + ROPE_LAT + LOGIT_LAT + 1;
  localparam VTAP = V_DELAY - 1;
  localparam VTAP_ROPE = VTAP + ROPE_LAT;
  localparam VTAP_LOGIT = VTAP + LOGIT_LAT;
  localparam VTAP_BOTH = VTAP + ROPE_LAT + LOGIT_LAT;

  reg [VCMD_W-1:0] vline_q[0:VLINE-1];
  wire [VCMD_W-1:0] vcmd_in = {
    cmd_read, cmd_clear, cmd_addr, cmd_op, cmd_part, cmd_chunk, cmd_last, cmd_block, cmd_vscale
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < VLINE; i = i + 1) begin
        vline_q[i] <= {VCMD_W{1'b0}};
      end
    end else begin
      vline_q[0] <= vcmd_in;
      for (i = 1; i < VLINE; i = i + 1) begin
        vline_q[i] <= vline_q[i-1];
      end
    end
  end

  // The whole line must be empty, because a command past the short tap would
  // still meet a longer tap of the following pass.
  always @(*) begin
    vline_busy = 1'b0;
    for (i = 0; i < VLINE; i = i + 1) begin
      vline_busy = vline_busy || vline_q[i][VCMD_READ_BIT] || vline_q[i][VCMD_CLEAR_BIT];
    end
  end

  reg [VCMD_W-1:0] vcmd;
  always @(*) begin
    case ({
      rope_pass, logit_pass, two_chunks
    })
      3'b000:  vcmd = vline_q[VTAP];
      3'b001:  vcmd = vline_q[VTAP+1];
      3'b010:  vcmd = vline_q[VTAP_LOGIT];
      3'b011:  vcmd = vline_q[VTAP_LOGIT+1];
      3'b100:  vcmd = vline_q[VTAP_ROPE];
      3'b101:  vcmd = vline_q[VTAP_ROPE+1];
      3'b110:  vcmd = vline_q[VTAP_BOTH];
      default: vcmd = vline_q[VTAP_BOTH+1];
    endcase
  end
  wire vcmd_read = vcmd[VCMD_READ_BIT];
  wire vcmd_clear = vcmd[VCMD_CLEAR_BIT];
  wire [ROB_ADDR_W-1:0] vcmd_addr = vcmd[VCMD_ADDR_LSB+:ROB_ADDR_W];
  wire [LOP_W-1:0] vcmd_op = vcmd[VCMD_OP_LSB+:LOP_W];
  wire [CMD_PART_W-1:0] vcmd_part = vcmd[VCMD_PART_LSB+:CMD_PART_W];
  wire vcmd_chunk = vcmd[VCMD_CHUNK_BIT];
  wire vcmd_last = vcmd[VCMD_LAST_BIT];
  wire vcmd_block = vcmd[VCMD_BLOCK_BIT];
  wire [SWORD_W-1:0] vcmd_scale = vcmd[VCMD_SCALE_LSB+:SWORD_W];

  assign v_rd_en    = vcmd_read;
  assign v_rd_addr  = vcmd_addr;
  assign v_rd_clear = vcmd_clear;


  // V CHUNKS
  wire [KIND_W-1:0] v_kind_unused;
  wire [TAG_W-1:0] v_tag_unused;
  wire [POS_W-1:0] v_pos_unused;
  wire v_last_unused;

  hh_kvf_lane #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_vlane (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmd_valid (vcmd_read),
      .cmd_kind  (KIND_DATA),
      .cmd_tag   ({TAG_W{1'b0}}),
      .cmd_pos   ({POS_W{1'b0}}),
      .cmd_read  (vcmd_read),
      .cmd_op    (vcmd_op),
      .cmd_part  (vcmd_part),
      .cmd_chunk (vcmd_chunk),
      .cmd_last  (vcmd_last),
      .cmd_block (vcmd_block),
      .cmd_scale (vcmd_scale),
      .rd_data   (v_rd_data),
      .out_valid (kvf_v_valid),
      .out_kind  (v_kind_unused),
      .out_tag   (v_tag_unused),
      .out_pos   (v_pos_unused),
      .out_chunk (kvf_v_chunk),
      .out_last  (v_last_unused),
      .out_data  (kvf_v_data),
      .out_scale (kvf_v_scale),
      .out_bscale(kvf_v_bscale)
  );

endmodule
