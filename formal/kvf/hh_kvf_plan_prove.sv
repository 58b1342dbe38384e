// Proof harness of the reorder-buffer and scale-ring reservations of hh_kvf_plan at full size.
module hh_kvf_plan_prove (
    clk,
    rst_n,
    abort_vec,
    page_stride,
    scale_stride,
    seq_kvf_rec_valid,
    seq_kvf_rec,
    bt_page_valid,
    bt_page,
    burst_room,
    item_room,
    sreq_room,
    rob_free,
    sring_free_k,
    sring_free_v,
    follow_pick
);

  localparam NUM_ROWS = 8;
  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_kvf_item.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  input [31:0] page_stride;
  input [31:0] scale_stride;
  input seq_kvf_rec_valid;
  input [REC_W-1:0] seq_kvf_rec;
  input bt_page_valid;
  input [PAGE_ENTRY_W-1:0] bt_page;
  input burst_room;
  input item_room;
  input sreq_room;
  input [4:0] rob_free;
  input sring_free_k;
  input sring_free_v;
  input follow_pick;

  localparam BEATS = 512;
  localparam RING_BEATS = 256;

  wire kvf_rec_pop;
  wire kvf_page_ready;
  wire kburst_push;
  wire vburst_push;
  wire [62:0] burst;
  wire item_push;
  wire [ITEM_W-1:0] item;
  wire sreq_push;
  wire [62:0] sreq;

  hh_kvf_plan dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .abort_vec        (abort_vec),
      .page_stride      (page_stride),
      .scale_stride     (scale_stride),
      .seq_kvf_rec_valid(seq_kvf_rec_valid),
      .kvf_rec_pop      (kvf_rec_pop),
      .seq_kvf_rec      (seq_kvf_rec),
      .bt_page_valid    (bt_page_valid),
      .kvf_page_ready   (kvf_page_ready),
      .bt_page          (bt_page),
      .kburst_push      (kburst_push),
      .vburst_push      (vburst_push),
      .burst_room       (burst_room),
      .burst            (burst),
      .item_push        (item_push),
      .item_room        (item_room),
      .item             (item),
      .sreq_push        (sreq_push),
      .sreq_room        (sreq_room),
      .sreq             (sreq),
      .rob_free         (rob_free),
      .sring_free_k     (sring_free_k),
      .sring_free_v     (sring_free_v)
  );

  // BURST FIELDS
  wire [47:0] burst_offset = burst[62:15];
  wire [ 8:0] burst_rob = burst[14:6];
  wire [ 3:0] burst_len = burst[5:2];

  // LEDGER
  // Slots are reserved from the allocation pointer on and handed back in the
  // same order, so a count and a pointer hold the whole ledger.
  reg  [ 8:0] alloc_q;
  reg  [ 9:0] used_q;
  wire [ 9:0] burst_beats = {6'd0, burst_len} + 10'd1;
  wire [ 9:0] added = kburst_push ? burst_beats : 10'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_q <= 9'd0;
      used_q  <= 10'd0;
    end else begin
      alloc_q <= alloc_q + added[8:0];
      used_q  <= used_q + added - {5'd0, rob_free};
    end
  end

  // SCALE-RING LEDGER
  // A run reserves the same slots in both rings from one pointer, and each
  // ring hands them back in order.
  reg  [7:0] salloc_q;
  reg  [8:0] sused_k_q;
  reg  [8:0] sused_v_q;
  wire [8:0] run_beats = {4'd0, sreq[6:2]} + 9'd1;
  wire [8:0] sadded = sreq_push ? run_beats : 9'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      salloc_q  <= 8'd0;
      sused_k_q <= 9'd0;
      sused_v_q <= 9'd0;
    end else begin
      salloc_q  <= salloc_q + sadded[7:0];
      sused_k_q <= sused_k_q + sadded - {8'd0, sring_free_k};
      sused_v_q <= sused_v_q + sadded - {8'd0, sring_free_v};
    end
  end

  // PASS SCALES
  // A START item must carry the mode of the record popped with its START page.
  // One popped record, picked freely, is followed to its START item, which
  // covers every record. Each DATA item is then checked against the mode of
  // the last START item.
  wire rec_ring_scales = (seq_kvf_rec[R_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4)
      || (seq_kvf_rec[R_SMODE_LSB+:SMODE_W] == SMODE_TOKEN);
  wire item_ring_scales = (item[I_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4)
      || (item[I_SMODE_LSB+:SMODE_W] == SMODE_TOKEN);
  wire start_item = item_push && (item[I_KIND_LSB+:KIND_W] == KIND_START);
  wire data_item = item_push && (item[I_KIND_LSB+:KIND_W] == KIND_DATA);
  reg [2:0] starts_q;  // START pages popped whose items have not left
  reg follow_q;
  reg follow_ring_q;
  reg [2:0] follow_ahead_q;  // START items still to leave before the followed one
  reg pass_open_q;  // a START item has left
  reg pass_ring_q;
  wire follow_leaves = follow_q && start_item && (follow_ahead_q == 3'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      starts_q    <= 3'd0;
      follow_q    <= 1'b0;
      pass_open_q <= 1'b0;
      pass_ring_q <= 1'b0;
    end else begin
      starts_q <= starts_q + {2'd0, kvf_rec_pop} - {2'd0, start_item};
      if (kvf_rec_pop && follow_pick && !follow_q) begin
        follow_q <= 1'b1;
        follow_ring_q <= rec_ring_scales;
        follow_ahead_q <= starts_q - {2'd0, start_item};
      end else if (follow_q && start_item) begin
        follow_q <= !follow_leaves;
        follow_ahead_q <= follow_ahead_q - 3'd1;
      end
      if (start_item) begin
        pass_open_q <= 1'b1;
        pass_ring_q <= item_ring_scales;
      end
    end
  end

  // PAGE SIZE OF THE PASS
  // A page's tokens lie within the page, so its token range is bounded by the
  // page size of the record popped with its START.
  reg [PS_W-1:0] pass_ps_q;
  wire [PAGE_ENTRY_W-1:0] head_page = dut.page;
  wire head_data = dut.page_valid && (head_page[PG_KIND_LSB+:KIND_W] == KIND_DATA);
  wire [TOFF_W-1:0] head_tfirst = head_page[PG_TFIRST_LSB+:TOFF_W];
  wire [TOFF_W-1:0] head_tlast = head_page[PG_TLAST_LSB+:TOFF_W];
  wire [7:0] page_tokens = 8'd16 << pass_ps_q;

  always @(posedge clk) begin
    if (!rst_n) pass_ps_q <= PS_16;
    else if (kvf_rec_pop) pass_ps_q <= seq_kvf_rec[R_PS_LSB+:PS_W];
  end

  // PROPERTIES
  reg started_q;
  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    assume (rst_n == started_q);
    if (started_q && rst_n) begin
      // the early free hands back at most what is reserved, at most 16 slots a cycle
      assume ({5'd0, rob_free} <= used_q && rob_free <= 5'd16);
      // a ring hands back only slots it holds
      assume (!sring_free_k || sused_k_q != 9'd0);
      assume (!sring_free_v || sused_v_q != 9'd0);
`ifndef SHAPE
      // both ports take the same bursts
      assert (kburst_push == vburst_push);
      // a burst is reserved at the allocation pointer and only when it fits
      if (kburst_push) begin
        assert (burst_rob == alloc_q);
        assert (used_q + burst_beats <= BEATS);
      end
      // the gate starts every item where its reservation starts
      if (item_push) assert (item[I_ROB_LSB+:ROB_ADDR_W] == alloc_q);
      // the planner's own count is exact
      assert (dut.rob_used_q == used_q);
      // a scale run of 1 to 32 beats is reserved with its page's item and first
      // burst, at the ring pointer, and only when it fits in both rings
      if (sreq_push) begin
        assert (item_push && kburst_push);
        assert (sreq[14:7] == salloc_q);
        assert (sused_k_q + run_beats <= RING_BEATS && sused_v_q + run_beats <= RING_BEATS);
      end
      assert (dut.sring_used_k_q == sused_k_q && dut.sring_used_v_q == sused_v_q);
      // every START item has its popped record, and the followed one its mode
      if (start_item) assert (starts_q != 3'd0);
      if (kvf_rec_pop && !start_item) assert (starts_q != 3'd7);
      if (follow_leaves) assert (item_ring_scales == follow_ring_q);
      // a page pushes a scale run exactly when its pass reads ring scales (FP4
      // or scale mode 2)
      if (data_item && pass_open_q) assert (sreq_push == pass_ring_q);
`else
      // records pass the parse checks, and a page covers tokens first to last
      // of its own page
      if (kvf_rec_pop) begin
        assume (seq_kvf_rec[R_HD_LSB+:HD_W] != 2'd3 && seq_kvf_rec[R_PS_LSB+:PS_W] != 2'd3);
      end
      if (head_data) assume (head_tfirst <= head_tlast && {2'd0, head_tlast} < page_tokens);
      // a K/V burst is beat aligned and stays within one 2 KB block
      if (kburst_push) begin
        assert (burst_offset[6:0] == 7'd0);
        assert ({1'b0, burst_offset[10:7]} + {1'b0, burst_len} <= 5'd15);
      end
`endif
    end
  end

endmodule
