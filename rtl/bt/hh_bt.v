// Block-table walker with the pool check and page prefetch buffer.
module hh_bt #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_pool_pages,
    seq_walk_valid,
    bt_walk_ready,
    seq_walk,
    bt_m_arvalid,
    mp_bt_arready,
    bt_m_araddr,
    bt_m_arlen,
    mp_bt_rvalid,
    mp_bt_rdata,
    mp_bt_rresp,
    mp_bt_rlast,
    bt_page_valid,
    kvf_page_ready,
    bt_page,
    bt_fault_valid,
    bt_fault_tag,
    bt_fault_code
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input [PAGE_W-1:0] cmd_pool_pages;
  input seq_walk_valid;
  output bt_walk_ready;
  input [WALK_W-1:0] seq_walk;
  output bt_m_arvalid;
  input mp_bt_arready;
  output [ADDR_W-1:0] bt_m_araddr;
  output [AXI_LEN_W-1:0] bt_m_arlen;
  input mp_bt_rvalid;
  input [M_DATA_W-1:0] mp_bt_rdata;
  input [1:0] mp_bt_rresp;
  input mp_bt_rlast;
  output bt_page_valid;
  input kvf_page_ready;
  output [PAGE_ENTRY_W-1:0] bt_page;
  output bt_fault_valid;
  output [TAG_W-1:0] bt_fault_tag;
  output [CODE_W-1:0] bt_fault_code;

  // LOCAL SIZES
  localparam STAGE_BEATS = 16;  // R landing buffer, 4,096 bits
  localparam SLOT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam STAGE_W = $clog2(STAGE_BEATS + 1);
  localparam OUTST_W = STAGE_W;  // a burst holds at least one staging beat
  localparam CMD_DEPTH = 64;
  localparam INFO_DEPTH = 16;  // walks ahead of the unpacker, to cover short passes
  localparam [SLOT_W-1:0] SLOT_FULL = PREFETCH_DEPTH;
  localparam [STAGE_W-1:0] STAGE_FULL = STAGE_BEATS;
  localparam [OUTST_W-1:0] OUTST_ZERO = 0;

  // Stream command fields
  localparam BTC_KIND_LSB = 0;
  localparam BTC_TAG_LSB = BTC_KIND_LSB + KIND_W;
  localparam BTC_BEATS_LSB = BTC_TAG_LSB + TAG_W;
  localparam BTC_FIRST_LSB = BTC_BEATS_LSB + 3;
  localparam BTC_LAST_LSB = BTC_FIRST_LSB + 3;
  localparam BTC_W = BTC_LAST_LSB + 3;

  // Walk fields for the unpacker
  localparam BTI_PFIRST_LSB = 0;
  localparam BTI_PLAST_LSB = BTI_PFIRST_LSB + PIDX_W;
  localparam BTI_KFIRST_LSB = BTI_PLAST_LSB + PIDX_W;
  localparam BTI_KLAST_LSB = BTI_KFIRST_LSB + POS_W;
  localparam BTI_PS_LSB = BTI_KLAST_LSB + TOFF_W;
  localparam BTI_W = BTI_PS_LSB + PS_W;

  // The page FIFO is split in two halves so that neither array passes 4,096 bits.
  localparam PG_LOW_W = PG_TFIRST_LSB;
  localparam PG_HIGH_W = PAGE_ENTRY_W - PG_TFIRST_LSB;

  // PLANNER
  wire [NUM_TAGS-1:0] bt_dead;
  wire [TAG_W-1:0] bt_ar_tag;
  wire bt_plan_cmd_valid;
  wire bt_cmd_room;
  wire [KIND_W-1:0] bt_plan_kind;
  wire [TAG_W-1:0] bt_plan_tag;
  wire [2:0] bt_plan_beats;
  wire [2:0] bt_plan_first_off;
  wire [2:0] bt_plan_last_off;
  wire bt_plan_info_valid;
  wire bt_info_room;
  wire [PIDX_W-1:0] bt_plan_pfirst;
  wire [PIDX_W-1:0] bt_plan_plast;
  wire [POS_W-1:0] bt_plan_kfirst;
  wire [TOFF_W-1:0] bt_plan_klast;
  wire [PS_W-1:0] bt_plan_ps;
  wire [STAGE_W-1:0] bt_stage_avail;
  wire [STAGE_W-1:0] bt_plan_stage_take;

  hh_bt_plan #(
      .NUM_ROWS   (NUM_ROWS),
      .STAGE_BEATS(STAGE_BEATS)
  ) u_plan (
      .clk               (clk),
      .rst_n             (rst_n),
      .cmd_abort         (cmd_abort),
      .bt_dead           (bt_dead),
      .seq_walk_valid    (seq_walk_valid),
      .bt_walk_ready     (bt_walk_ready),
      .seq_walk          (seq_walk),
      .bt_m_arvalid      (bt_m_arvalid),
      .mp_bt_arready     (mp_bt_arready),
      .bt_m_araddr       (bt_m_araddr),
      .bt_m_arlen        (bt_m_arlen),
      .bt_ar_tag         (bt_ar_tag),
      .bt_plan_cmd_valid (bt_plan_cmd_valid),
      .bt_cmd_room       (bt_cmd_room),
      .bt_plan_kind      (bt_plan_kind),
      .bt_plan_tag       (bt_plan_tag),
      .bt_plan_beats     (bt_plan_beats),
      .bt_plan_first_off (bt_plan_first_off),
      .bt_plan_last_off  (bt_plan_last_off),
      .bt_plan_info_valid(bt_plan_info_valid),
      .bt_info_room      (bt_info_room),
      .bt_plan_pfirst    (bt_plan_pfirst),
      .bt_plan_plast     (bt_plan_plast),
      .bt_plan_kfirst    (bt_plan_kfirst),
      .bt_plan_klast     (bt_plan_klast),
      .bt_plan_ps        (bt_plan_ps),
      .bt_stage_avail    (bt_stage_avail),
      .bt_plan_stage_take(bt_plan_stage_take)
  );

  /* verilator lint_off UNUSEDSIGNAL */
  // Flags for the bound checker
  wire bt_buf_room_low;
  wire bt_buf_room_high;
  wire bt_buf_valid_high;
  wire bt_stage_room;
  wire bt_stage_err_room;
  wire bt_stage_err_valid;
  wire bt_flight_valid;
  wire bt_flight_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // COMMAND AND WALK QUEUES
  wire [BTC_W-1:0] bt_plan_cmd;
  wire bt_cmd_valid;
  wire bt_cmd_pop;
  wire [BTC_W-1:0] bt_cmd;
  wire [BTI_W-1:0] bt_plan_info;
  wire bt_info_valid;
  wire bt_info_pop;
  wire [BTI_W-1:0] bt_info;

  assign bt_plan_cmd[BTC_KIND_LSB+:KIND_W] = bt_plan_kind;
  assign bt_plan_cmd[BTC_TAG_LSB+:TAG_W] = bt_plan_tag;
  assign bt_plan_cmd[BTC_BEATS_LSB+:3] = bt_plan_beats;
  assign bt_plan_cmd[BTC_FIRST_LSB+:3] = bt_plan_first_off;
  assign bt_plan_cmd[BTC_LAST_LSB+:3] = bt_plan_last_off;

  assign bt_plan_info[BTI_PFIRST_LSB+:PIDX_W] = bt_plan_pfirst;
  assign bt_plan_info[BTI_PLAST_LSB+:PIDX_W] = bt_plan_plast;
  assign bt_plan_info[BTI_KFIRST_LSB+:POS_W] = bt_plan_kfirst;
  assign bt_plan_info[BTI_KLAST_LSB+:TOFF_W] = bt_plan_klast;
  assign bt_plan_info[BTI_PS_LSB+:PS_W] = bt_plan_ps;

  /* verilator lint_off PINCONNECTEMPTY */
  // The fill levels stay open because room and reservations are tracked separately.
  hh_fifo #(
      .WIDTH(BTC_W),
      .DEPTH(CMD_DEPTH)
  ) u_cmd_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_plan_cmd_valid),
      .in_ready (bt_cmd_room),
      .in_data  (bt_plan_cmd),
      .out_valid(bt_cmd_valid),
      .out_ready(bt_cmd_pop),
      .out_data (bt_cmd),
      .count    ()
  );

  hh_fifo #(
      .WIDTH(BTI_W),
      .DEPTH(INFO_DEPTH)
  ) u_info_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_plan_info_valid),
      .in_ready (bt_info_room),
      .in_data  (bt_plan_info),
      .out_valid(bt_info_valid),
      .out_ready(bt_info_pop),
      .out_data (bt_info),
      .count    ()
  );

  // R LANDING BUFFER
  wire bt_stage_valid;
  wire bt_stage_pop;
  wire [M_DATA_W-1:0] bt_stage_data;
  wire bt_stage_err;
  wire bt_rresp_err = (mp_bt_rresp == AXI_RESP_SLVERR) || (mp_bt_rresp == AXI_RESP_DECERR);

  hh_fifo #(
      .WIDTH(M_DATA_W),
      .DEPTH(STAGE_BEATS)
  ) u_stage_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mp_bt_rvalid),
      .in_ready (bt_stage_room),
      .in_data  (mp_bt_rdata),
      .out_valid(bt_stage_valid),
      .out_ready(bt_stage_pop),
      .out_data (bt_stage_data),
      .count    ()
  );

  hh_fifo #(
      .WIDTH(1),
      .DEPTH(STAGE_BEATS)
  ) u_stage_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mp_bt_rvalid),
      .in_ready (bt_stage_err_room),
      .in_data  (bt_rresp_err),
      .out_valid(bt_stage_err_valid),
      .out_ready(bt_stage_pop),
      .out_data (bt_stage_err),
      .count    ()
  );

  // OUTSTANDING READS PER TAG
  wire bt_ar_done = bt_m_arvalid && mp_bt_arready;
  wire bt_r_done = mp_bt_rvalid && mp_bt_rlast;
  wire [TAG_W-1:0] bt_flight_tag;
  reg [NUM_TAGS*OUTST_W-1:0] bt_outst_q;
  wire [NUM_TAGS-1:0] bt_outst_zero;

  hh_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(STAGE_BEATS)
  ) u_flight_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_ar_done),
      .in_ready (bt_flight_room),
      .in_data  (bt_ar_tag),
      .out_valid(bt_flight_valid),
      .out_ready(bt_r_done),
      .out_data (bt_flight_tag),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  genvar g;
  generate
    for (g = 0; g < NUM_TAGS; g = g + 1) begin : g_outst
      localparam [TAG_W-1:0] TAG = g;
      wire bt_inc = bt_ar_done && (bt_ar_tag == TAG);
      wire bt_dec = bt_r_done && (bt_flight_tag == TAG);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bt_outst_q[g*OUTST_W+:OUTST_W] <= OUTST_ZERO;
        end else if (bt_inc && !bt_dec) begin
          bt_outst_q[g*OUTST_W+:OUTST_W] <= bt_outst_q[g*OUTST_W+:OUTST_W] + 1'b1;
        end else if (bt_dec && !bt_inc) begin
          bt_outst_q[g*OUTST_W+:OUTST_W] <= bt_outst_q[g*OUTST_W+:OUTST_W] - 1'b1;
        end
      end

      assign bt_outst_zero[g] = (bt_outst_q[g*OUTST_W+:OUTST_W] == OUTST_ZERO);
    end
  endgenerate

  // UNPACKER
  wire bt_entry_valid;
  wire [PAGE_ENTRY_W-1:0] bt_entry;
  wire bt_entry_drop;
  wire bt_slot_ok;
  wire bt_unpack_take;

  hh_bt_unpack #(
      .NUM_ROWS(NUM_ROWS)
  ) u_unpack (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_abort       (cmd_abort),
      .cmd_pool_pages  (cmd_pool_pages),
      .bt_cmd_valid    (bt_cmd_valid),
      .bt_cmd_pop      (bt_cmd_pop),
      .bt_cmd_kind     (bt_cmd[BTC_KIND_LSB+:KIND_W]),
      .bt_cmd_tag      (bt_cmd[BTC_TAG_LSB+:TAG_W]),
      .bt_cmd_beats    (bt_cmd[BTC_BEATS_LSB+:3]),
      .bt_cmd_first_off(bt_cmd[BTC_FIRST_LSB+:3]),
      .bt_cmd_last_off (bt_cmd[BTC_LAST_LSB+:3]),
      .bt_info_valid   (bt_info_valid),
      .bt_info_pop     (bt_info_pop),
      .bt_info_pfirst  (bt_info[BTI_PFIRST_LSB+:PIDX_W]),
      .bt_info_plast   (bt_info[BTI_PLAST_LSB+:PIDX_W]),
      .bt_info_kfirst  (bt_info[BTI_KFIRST_LSB+:POS_W]),
      .bt_info_klast   (bt_info[BTI_KLAST_LSB+:TOFF_W]),
      .bt_info_ps      (bt_info[BTI_PS_LSB+:PS_W]),
      .bt_stage_valid  (bt_stage_valid),
      .bt_stage_pop    (bt_stage_pop),
      .bt_stage_data   (bt_stage_data),
      .bt_stage_err    (bt_stage_err),
      .bt_outst_zero   (bt_outst_zero),
      .bt_slot_ok      (bt_slot_ok),
      .bt_unpack_take  (bt_unpack_take),
      .bt_entry_valid  (bt_entry_valid),
      .bt_entry        (bt_entry),
      .bt_entry_drop   (bt_entry_drop),
      .bt_dead         (bt_dead),
      .bt_fault_valid  (bt_fault_valid),
      .bt_fault_tag    (bt_fault_tag),
      .bt_fault_code   (bt_fault_code)
  );

  // PREFETCH BUFFER
  /* verilator lint_off PINCONNECTEMPTY */
  // The slot counter stands for the fill level.
  wire bt_buf_valid_low;
  wire bt_buf_pop;
  wire [PG_LOW_W-1:0] bt_buf_low;
  wire [PG_HIGH_W-1:0] bt_buf_high;


  hh_fifo #(
      .WIDTH(PG_LOW_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_buf_low (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_entry_valid),
      .in_ready (bt_buf_room_low),
      .in_data  (bt_entry[PG_LOW_W-1:0]),
      .out_valid(bt_buf_valid_low),
      .out_ready(bt_buf_pop),
      .out_data (bt_buf_low),
      .count    ()
  );

  hh_fifo #(
      .WIDTH(PG_HIGH_W),
      .DEPTH(PREFETCH_DEPTH)
  ) u_buf_high (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_entry_valid),
      .in_ready (bt_buf_room_high),
      .in_data  (bt_entry[PAGE_ENTRY_W-1:PG_LOW_W]),
      .out_valid(bt_buf_valid_high),
      .out_ready(bt_buf_pop),
      .out_data (bt_buf_high),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // OUTPUT REGISTER
  // Pages of an aborted job are dropped here, but a page already presented stays
  // until it is taken, and hh_kvf discards it.
  wire [KIND_W-1:0] bt_head_kind = bt_buf_low[PG_KIND_LSB+:KIND_W];
  wire [TAG_W-1:0] bt_head_tag = bt_buf_low[PG_TAG_LSB+:TAG_W];
  wire bt_head_drop = (bt_head_kind == KIND_DATA) && cmd_abort[bt_head_tag];
  reg bt_page_valid_q;
  reg [PAGE_ENTRY_W-1:0] bt_page_q;
  wire bt_page_load = bt_buf_valid_low && !bt_head_drop && (!bt_page_valid_q || kvf_page_ready);

  assign bt_buf_pop = bt_buf_valid_low && (bt_head_drop || bt_page_load);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_page_valid_q <= 1'b0;
    end else if (bt_page_load) begin
      bt_page_valid_q <= 1'b1;
    end else if (kvf_page_ready) begin
      bt_page_valid_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (bt_page_load) begin
      bt_page_q <= {bt_buf_high, bt_buf_low};
    end
  end

  assign bt_page_valid = bt_page_valid_q;
  assign bt_page = bt_page_q;

  // RESERVATIONS
  // A staging beat is held from its AR until it is unpacked, and a buffer slot from
  // the select stage until its entry leaves the buffer or is dropped.
  reg [ SLOT_W-1:0] bt_slot_avail_q;
  reg [STAGE_W-1:0] bt_stage_avail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_slot_avail_q  <= SLOT_FULL;
      bt_stage_avail_q <= STAGE_FULL;
    end else begin
      bt_slot_avail_q <= bt_slot_avail_q - {{(SLOT_W - 1) {1'b0}}, bt_unpack_take}
          + {{(SLOT_W - 1) {1'b0}}, bt_buf_pop} + {{(SLOT_W - 1) {1'b0}}, bt_entry_drop};
      bt_stage_avail_q <= bt_stage_avail_q - bt_plan_stage_take
          + {{(STAGE_W - 1) {1'b0}}, bt_stage_pop};
    end
  end

  assign bt_slot_ok = (bt_slot_avail_q != {SLOT_W{1'b0}});
  assign bt_stage_avail = bt_stage_avail_q;

endmodule
