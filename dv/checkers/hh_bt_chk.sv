// Bound assertions of hh_bt: pool bounds, marker framing, reservations and outstanding reads.
module hh_bt_chk #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_pool_pages,
    seq_walk_valid,
    bt_walk_ready,
    bt_m_arvalid,
    mp_bt_arready,
    bt_m_araddr,
    bt_m_arlen,
    mp_bt_rvalid,
    mp_bt_rlast,
    bt_page_valid,
    kvf_page_ready,
    bt_page,
    bt_fault_valid,
    bt_fault_code,
    bt_ar_tag,
    bt_ar_done,
    bt_r_done,
    bt_flight_valid,
    bt_flight_room,
    bt_flight_tag,
    bt_outst_q,
    bt_stage_room,
    bt_stage_err_room,
    bt_stage_valid,
    bt_stage_err_valid,
    bt_entry_valid,
    bt_entry,
    bt_buf_room_low,
    bt_buf_room_high,
    bt_buf_valid_low,
    bt_buf_valid_high,
    bt_slot_avail_q,
    bt_stage_avail_q,
    bt_unpack_take,
    bt_entry_drop,
    bt_buf_pop
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  localparam STAGE_BEATS = 16;
  localparam SLOT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam STAGE_W = $clog2(STAGE_BEATS + 1);
  localparam OUTST_W = STAGE_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_TAGS-1:0] cmd_abort;
  input logic [PAGE_W-1:0] cmd_pool_pages;
  input logic seq_walk_valid;
  input logic bt_walk_ready;
  input logic bt_m_arvalid;
  input logic mp_bt_arready;
  input logic [ADDR_W-1:0] bt_m_araddr;
  input logic [AXI_LEN_W-1:0] bt_m_arlen;
  input logic mp_bt_rvalid;
  input logic mp_bt_rlast;
  input logic bt_page_valid;
  input logic kvf_page_ready;
  input logic [PAGE_ENTRY_W-1:0] bt_page;
  input logic bt_fault_valid;
  input logic [CODE_W-1:0] bt_fault_code;
  input logic [TAG_W-1:0] bt_ar_tag;
  input logic bt_ar_done;
  input logic bt_r_done;
  input logic bt_flight_valid;
  input logic bt_flight_room;
  input logic [TAG_W-1:0] bt_flight_tag;
  input logic [NUM_TAGS*OUTST_W-1:0] bt_outst_q;
  input logic bt_stage_room;
  input logic bt_stage_err_room;
  input logic bt_stage_valid;
  input logic bt_stage_err_valid;
  input logic bt_entry_valid;
  input logic [PAGE_ENTRY_W-1:0] bt_entry;
  input logic bt_buf_room_low;
  input logic bt_buf_room_high;
  input logic bt_buf_valid_low;
  input logic bt_buf_valid_high;
  input logic [SLOT_W-1:0] bt_slot_avail_q;
  input logic [STAGE_W-1:0] bt_stage_avail_q;
  input logic bt_unpack_take;
  input logic bt_entry_drop;
  input logic bt_buf_pop;

  wire [KIND_W-1:0] page_kind = bt_page[PG_KIND_LSB+:KIND_W];
  wire [TAG_W-1:0] page_tag = bt_page[PG_TAG_LSB+:TAG_W];
  wire [KIND_W-1:0] entry_kind = bt_entry[PG_KIND_LSB+:KIND_W];
  wire [TAG_W-1:0] entry_tag = bt_entry[PG_TAG_LSB+:TAG_W];
  wire page_take = bt_page_valid && kvf_page_ready;

  // POOL BOUNDS
  a_page_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_DATA) |-> bt_page[PG_PAGE_LSB+:PAGE_W] < cmd_pool_pages);

  a_entry_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_entry_valid && (entry_kind == KIND_DATA) |->
      bt_entry[PG_PAGE_LSB+:PAGE_W] < cmd_pool_pages);

  a_token_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_DATA) |->
      (bt_page[PG_TFIRST_LSB+:TOFF_W] <= bt_page[PG_TLAST_LSB+:TOFF_W]) &&
      (bt_page[PG_KPOS_LSB+:4] == bt_page[PG_TFIRST_LSB+:4]));

  // HANDSHAKES
  a_page_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && !kvf_page_ready |=> bt_page_valid && $stable(
      bt_page
  ));

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_m_arvalid && !mp_bt_arready |=>
      bt_m_arvalid && $stable(
      bt_m_araddr
  ) && $stable(
      bt_m_arlen
  ) && $stable(
      bt_ar_tag
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_m_arvalid |-> (bt_m_arlen < 8) && (bt_m_araddr[4:0] == 5'd0) &&
      ({1'b0, bt_m_araddr[11:0]} + ({5'd0, bt_m_arlen} + 13'd1) * 13'd32 <= 13'd4096));

  // MARKER FRAMING
  // START, data, END per pass and JOB_END between passes, at the output.
  logic in_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass_q <= 1'b0;
    end else if (page_take && (page_kind == KIND_START)) begin
      in_pass_q <= 1'b1;
    end else if (page_take && (page_kind == KIND_END)) begin
      in_pass_q <= 1'b0;
    end
  end

  a_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_START) |-> !in_pass_q);
  a_data_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_DATA) |-> in_pass_q);
  a_end_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_END) |-> in_pass_q);
  a_job_end_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_JOB_END) |-> !in_pass_q);

  // ABORT
  // A new AR never starts for a tag that was aborted in the cycle it was decided.
  logic [NUM_TAGS-1:0] abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) abort_q <= '0;
    else abort_q <= cmd_abort;
  end

  a_no_read_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(bt_m_arvalid) |-> !abort_q[bt_ar_tag]);

  // A page is never loaded for presentation once its job is aborted.
  a_no_page_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_page_valid && (page_kind == KIND_DATA) && (!$past(
      bt_page_valid
  ) || $past(
      kvf_page_ready
  )) |-> !abort_q[page_tag]);

  // OUTSTANDING READS
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mp_bt_rvalid |-> bt_flight_valid);

  a_flight_room :
  assert property (@(posedge clk) disable iff (!rst_n) bt_ar_done |-> bt_flight_room);

  generate
    for (genvar t = 0; t < NUM_TAGS; t++) begin : g_tag
      wire [OUTST_W-1:0] outst = bt_outst_q[t*OUTST_W+:OUTST_W];

      a_no_underflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        bt_r_done && (bt_flight_tag == t) |-> outst != '0);

      a_job_end_drained :
      assert property (@(posedge clk) disable iff (!rst_n)
        bt_entry_valid && (entry_kind == KIND_JOB_END) && (entry_tag == t) |-> outst == '0);
    end
  endgenerate

  // RESERVATIONS
  a_stage_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    mp_bt_rvalid |-> bt_stage_room && bt_stage_err_room);

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_entry_valid |-> bt_buf_room_low && bt_buf_room_high);

  a_lockstep :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bt_buf_valid_low == bt_buf_valid_high) && (bt_buf_room_low == bt_buf_room_high) &&
      (bt_stage_valid == bt_stage_err_valid));

  a_slot_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    (bt_slot_avail_q <= PREFETCH_DEPTH) && (!bt_unpack_take || (bt_slot_avail_q != 0)));

  a_stage_bound :
  assert property (@(posedge clk) disable iff (!rst_n) bt_stage_avail_q <= STAGE_BEATS);

  // Free slots, buffered entries and the item in the check stage add up to the buffer.
  int buffered;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) buffered <= 0;
    else buffered <= buffered + int'(bt_entry_valid) - int'(bt_buf_pop);
  end

  a_slots_cover_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
    buffered + int'(bt_entry_valid || bt_entry_drop) + int'(bt_slot_avail_q) == PREFETCH_DEPTH);

  // FAULTS
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    bt_fault_valid |-> (bt_fault_code == ERR_BT_OUT_OF_POOL) || (bt_fault_code == ERR_BT_READ));

  // COVERAGE
  c_ar_waits :
  cover property (@(posedge clk) disable iff (!rst_n) bt_m_arvalid && !mp_bt_arready);
  c_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) bt_slot_avail_q == 0);
  c_out_of_pool :
  cover property (@(posedge clk) disable iff (!rst_n)
    bt_fault_valid && (bt_fault_code == ERR_BT_OUT_OF_POOL));

endmodule

bind hh_bt hh_bt_chk #(.NUM_ROWS(NUM_ROWS)) u_chk (.*);
