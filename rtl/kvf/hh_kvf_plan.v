// K/V burst planner.
module hh_kvf_plan #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    abort_vec,
    page_stride,
    scale_stride,
    seq_kvf_rec_valid,
    kvf_rec_pop,
    seq_kvf_rec,
    bt_page_valid,
    kvf_page_ready,
    bt_page,
    kburst_push,
    vburst_push,
    burst_room,
    burst,
    item_push,
    item_room,
    item,
    sreq_push,
    sreq_room,
    sreq,
    rob_free,
    sring_free_k,
    sring_free_v
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_kvf_item.vh"

  // ROB AND RECORD LAYOUTS
  localparam ROB_CNT_W = ROB_ADDR_W + 1;
  localparam ROB_FREE_W = 5;
  localparam BLEN_W = KV_BURST_LOG2;
  localparam BEAT_IDX_W = 8;  // beat within a slice of up to 32 KB
  localparam B_TAG_LSB = 0;
  localparam B_LEN_LSB = B_TAG_LSB + TAG_W;
  localparam B_ROB_LSB = B_LEN_LSB + BLEN_W;
  localparam B_OFFSET_LSB = B_ROB_LSB + ROB_ADDR_W;
  localparam BURST_W = B_OFFSET_LSB + ADDR_W;
  localparam SRING_CNT_W = SRING_ADDR_W + 1;
  localparam SBEAT_IDX_W = KVH_W + SRUN_N_W;  // scale beat within a page
  localparam PAGE_STRIDE_LOG2 = 12;  // page strides are multiples of 4 KB
  localparam S_TAG_LSB = 0;
  localparam S_N_LSB = S_TAG_LSB + TAG_W;
  localparam S_RING_LSB = S_N_LSB + SRUN_N_W;
  localparam S_OFFSET_LSB = S_RING_LSB + SRING_ADDR_W;
  localparam SREQ_W = S_OFFSET_LSB + ADDR_W;
  localparam MODE_DTYPE_LSB = I_DTYPE_LSB - I_MODE_LSB;  // mode fields as in a START item
  localparam MODE_HD_LSB = I_HD_LSB - I_MODE_LSB;
  localparam MODE_SMODE_LSB = I_SMODE_LSB - I_MODE_LSB;
  localparam MODE_ROPE_BIT = I_ROPE_BIT - I_MODE_LSB;
  localparam MODE_BFMT_LSB = I_BFMT_LSB - I_MODE_LSB;
  localparam MODE_LOGIT_BIT = I_LOGIT_BIT - I_MODE_LSB;
  localparam MODE_PS_LSB = I_MODE_W;
  localparam MODE_KVH_LSB = MODE_PS_LSB + PS_W;
  localparam MODE_W = MODE_KVH_LSB + KVH_W;
  localparam PACE_W = 7;
  localparam [PACE_W-1:0] PACE_CAP = 7'd64;  // beats that may leave back to back

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  // Strides are multiples of 4 KB (pages) and 32 bytes (scales), so their low bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  input [31:0] page_stride;
  input [31:0] scale_stride;
  /* verilator lint_on UNUSEDSIGNAL */

  input seq_kvf_rec_valid;
  output kvf_rec_pop;
  // Cache layout fields only
  /* verilator lint_off UNUSEDSIGNAL */
  input [REC_W-1:0] seq_kvf_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  input bt_page_valid;
  output kvf_page_ready;
  input [PAGE_ENTRY_W-1:0] bt_page;

  output kburst_push;
  output vburst_push;
  input burst_room;
  output [BURST_W-1:0] burst;
  output item_push;
  input item_room;
  output [ITEM_W-1:0] item;
  output sreq_push;
  input sreq_room;
  output [SREQ_W-1:0] sreq;

  input [ROB_FREE_W-1:0] rob_free;  // slots handed back this cycle
  input sring_free_k;
  input sring_free_v;

  // INPUT BUFFER
  wire page_valid;
  wire page_ready;
  wire [PAGE_ENTRY_W-1:0] page;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] page_count;  // fill level, seen only by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(PAGE_ENTRY_W),
      .DEPTH(2)
  ) u_page_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bt_page_valid),
      .in_ready (kvf_page_ready),
      .in_data  (bt_page),
      .out_valid(page_valid),
      .out_ready(page_ready),
      .out_data (page),
      .count    (page_count)
  );

  // PAGE FIELDS
  wire [KIND_W-1:0] pg_kind = page[PG_KIND_LSB+:KIND_W];
  wire [TAG_W-1:0] pg_tag = page[PG_TAG_LSB+:TAG_W];
  wire pg_start = (pg_kind == KIND_START);
  wire pg_data = (pg_kind == KIND_DATA);

  // PASS MODE
  reg [MODE_W-1:0] mode_q;
  wire rec_tree_alibi = seq_kvf_rec[R_TREE_BIT] && seq_kvf_rec[R_ALIBI_BIT];
  wire [MODE_W-1:0] rec_mode;
  assign rec_mode[MODE_DTYPE_LSB+:DTYPE_W] = seq_kvf_rec[R_DTYPE_LSB+:DTYPE_W];
  assign rec_mode[MODE_HD_LSB+:HD_W] = seq_kvf_rec[R_HD_LSB+:HD_W];
  assign rec_mode[MODE_SMODE_LSB+:SMODE_W] = seq_kvf_rec[R_SMODE_LSB+:SMODE_W];
  assign rec_mode[MODE_ROPE_BIT] = (seq_kvf_rec[R_RMODE_LSB+:RMODE_W] != RMODE_NONE)
      || rec_tree_alibi;
  assign rec_mode[MODE_BFMT_LSB+:BFMT_W] = seq_kvf_rec[R_BFMT_LSB+:BFMT_W];
  assign rec_mode[MODE_LOGIT_BIT] = seq_kvf_rec[R_SOFTCAP_BIT] || seq_kvf_rec[R_ALIBI_BIT];
  assign rec_mode[MODE_PS_LSB+:PS_W] = seq_kvf_rec[R_PS_LSB+:PS_W];
  assign rec_mode[MODE_KVH_LSB+:KVH_W] = seq_kvf_rec[R_KVH_LSB+:KVH_W];

  // PIPELINE CONTROL
  wire advance;
  reg  s1_valid_q;
  reg  s2_valid_q;
  reg  s3_valid_q;
  reg  s4_valid_q;

  wire page_take = page_valid && page_ready;
  wire page_drop = pg_data && abort_vec[pg_tag];
  assign page_ready  = advance && (!pg_start || seq_kvf_rec_valid);
  assign kvf_rec_pop = page_take && pg_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= {MODE_W{1'b0}};
    end else if (kvf_rec_pop) begin
      mode_q <= rec_mode;
    end
  end

  wire [MODE_W-1:0] take_mode = pg_start ? rec_mode : mode_q;

  // STAGE 1
  reg  [KIND_W-1:0] kind_s1;
  reg  [ TAG_W-1:0] tag_s1;
  reg  [PAGE_W-1:0] page_s1;
  reg  [TOFF_W-1:0] tfirst_s1;
  reg  [TOFF_W-1:0] tlast_s1;
  reg  [ POS_W-1:0] kpos_s1;
  reg  [MODE_W-1:0] mode_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid_q <= 1'b0;
      kind_s1    <= KIND_DATA;
      tag_s1     <= {TAG_W{1'b0}};
      mode_s1    <= {MODE_W{1'b0}};
    end else if (advance) begin
      s1_valid_q <= page_take && !page_drop;
      kind_s1    <= pg_kind;
      tag_s1     <= pg_tag;
      mode_s1    <= take_mode;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      page_s1   <= page[PG_PAGE_LSB+:PAGE_W];
      tfirst_s1 <= page[PG_TFIRST_LSB+:TOFF_W];
      tlast_s1  <= page[PG_TLAST_LSB+:TOFF_W];
      kpos_s1   <= page[PG_KPOS_LSB+:POS_W];
    end
  end

  // SLICE GEOMETRY
  wire [DTYPE_W-1:0] dtype_s1 = mode_s1[MODE_DTYPE_LSB+:DTYPE_W];
  wire [HD_W-1:0] hd_s1 = mode_s1[MODE_HD_LSB+:HD_W];
  wire [BFMT_W-1:0] bfmt_s1 = mode_s1[MODE_BFMT_LSB+:BFMT_W];
  wire fp4_s1 = (dtype_s1 == DTYPE_FP4);
  wire [PS_W-1:0] ps_s1 = mode_s1[MODE_PS_LSB+:PS_W];
  wire [KVH_W-1:0] kvh_s1 = mode_s1[MODE_KVH_LSB+:KVH_W];

  // A token is 2^(6 + hd + bf16 - fp4) bytes and a beat 2^7 bytes.
  wire [3:0] token_log2_s1 = 4'd6 + {2'b00, hd_s1} + {3'b000, dtype_s1 == DTYPE_BF16}
      - {3'b000, fp4_s1};
  wire [3:0] slice_log2_s1 = token_log2_s1 + 4'd4 + {2'b00, ps_s1};
  reg [BEAT_IDX_W-1:0] beat_first;
  reg [BEAT_IDX_W-1:0] beat_last;

  always @(*) begin
    case (token_log2_s1)
      4'd5: begin
        beat_first = {4'b0000, tfirst_s1[TOFF_W-1:2]};
        beat_last  = {4'b0000, tlast_s1[TOFF_W-1:2]};
      end
      4'd6: begin
        beat_first = {3'b000, tfirst_s1[TOFF_W-1:1]};
        beat_last  = {3'b000, tlast_s1[TOFF_W-1:1]};
      end
      4'd7: begin
        beat_first = {2'b00, tfirst_s1};
        beat_last  = {2'b00, tlast_s1};
      end
      4'd8: begin
        beat_first = {1'b0, tfirst_s1, 1'b0};
        beat_last  = {1'b0, tlast_s1, 1'b1};
      end
      default: begin
        beat_first = {tfirst_s1, 2'b00};
        beat_last  = {tlast_s1, 2'b11};
      end
    endcase
  end

  wire [ADDR_W-1:0] kvh_offset = {{(ADDR_W - KVH_W) {1'b0}}, kvh_s1} << slice_log2_s1;

  // SCALE RUN
  // A token has 2^sb bytes of scales: 4 per-token, d / 32 (MX) or d / 16 (NV) for FP4.
  // A 32-byte scale beat holds 2^(5 - sb) tokens, and a run of scales starts on a beat.
  reg [2:0] sb_log2_s1;

  always @(*) begin
    if (!fp4_s1) begin
      sb_log2_s1 = 3'd2;
    end else begin
      sb_log2_s1 = {1'b0, hd_s1} + ((bfmt_s1 == BFMT_NV) ? 3'd2 : 3'd1);
    end
  end

  wire [2:0] beat_shift_s1 = M_BEAT_LOG2[2:0] - sb_log2_s1;
  wire [2:0] kvh_shift_s1 = {1'b0, ps_s1} + sb_log2_s1 - 3'd1;
  wire [SRUN_N_W-1:0] scale_first = tfirst_s1[TOFF_W-1:1] >> (beat_shift_s1 - 3'd1);
  wire [SRUN_N_W-1:0] scale_last = tlast_s1[TOFF_W-1:1] >> (beat_shift_s1 - 3'd1);
  wire [SBEAT_IDX_W-1:0] scale_beat = ({{SRUN_N_W{1'b0}}, kvh_s1} << kvh_shift_s1)
      + {{(SBEAT_IDX_W - SRUN_N_W) {1'b0}}, scale_first};
  wire [SRUN_N_W-1:0] scale_n = scale_last - scale_first;

  // MULTIPLIERS
  // Upper product bits unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] page_product;
  wire [47:0] scale_product;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_kvf_mul u_page_mul (
      .clk    (clk),
      .enable (advance),
      .a      (page_s1),
      .b      ({{PAGE_STRIDE_LOG2{1'b0}}, page_stride[31:PAGE_STRIDE_LOG2]}),
      .product(page_product)
  );

  hh_kvf_mul u_scale_mul (
      .clk    (clk),
      .enable (advance),
      .a      (page_s1),
      .b      ({{M_BEAT_LOG2{1'b0}}, scale_stride[31:M_BEAT_LOG2]}),
      .product(scale_product)
  );

  // STAGES 2 AND 3
  localparam CARRY_W = KIND_W + TAG_W + 2 * TOFF_W + POS_W + I_MODE_W + 2 * BEAT_IDX_W + ADDR_W
      + SBEAT_IDX_W + SRUN_N_W;

  wire [CARRY_W-1:0] carry_s1 = {
    kind_s1,
    tag_s1,
    tfirst_s1,
    tlast_s1,
    kpos_s1,
    mode_s1[0+:I_MODE_W],
    beat_first,
    beat_last,
    kvh_offset,
    scale_beat,
    scale_n
  };
  reg [CARRY_W-1:0] carry_s2;
  reg [CARRY_W-1:0] carry_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_q <= 1'b0;
      s3_valid_q <= 1'b0;
    end else if (advance) begin
      s2_valid_q <= s1_valid_q;
      s3_valid_q <= s2_valid_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      carry_s2 <= carry_s1;
      carry_s3 <= carry_s2;
    end
  end

  // STAGE 4: ADDRESSES
  wire [SRUN_N_W-1:0] scale_n_s3 = carry_s3[0+:SRUN_N_W];
  wire [SBEAT_IDX_W-1:0] scale_beat_s3 = carry_s3[SRUN_N_W+:SBEAT_IDX_W];
  wire [ADDR_W-1:0] kvh_offset_s3 = carry_s3[SRUN_N_W+SBEAT_IDX_W+:ADDR_W];
  localparam CARRY4_W = CARRY_W - ADDR_W - SBEAT_IDX_W;

  reg [CARRY4_W-1:0] carry_s4;
  reg [  ADDR_W-1:0] slice_base_s4;
  reg [  ADDR_W-1:0] scale_offset_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid_q <= 1'b0;
    end else if (advance) begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      carry_s4 <= {carry_s3[CARRY_W-1:SRUN_N_W+SBEAT_IDX_W+ADDR_W], scale_n_s3};
      slice_base_s4 <= {page_product[ADDR_W-PAGE_STRIDE_LOG2-1:0], {PAGE_STRIDE_LOG2{1'b0}}}
          + kvh_offset_s3;
      scale_offset_s4 <= {scale_product[ADDR_W-M_BEAT_LOG2-1:0], {M_BEAT_LOG2{1'b0}}}
          + {{(ADDR_W - SBEAT_IDX_W - M_BEAT_LOG2) {1'b0}}, scale_beat_s3, {M_BEAT_LOG2{1'b0}}};
    end
  end

  wire [SRUN_N_W-1:0] scale_n_s4 = carry_s4[0+:SRUN_N_W];
  wire [BEAT_IDX_W-1:0] beat_last_s4 = carry_s4[SRUN_N_W+:BEAT_IDX_W];
  wire [BEAT_IDX_W-1:0] beat_first_s4 = carry_s4[SRUN_N_W+BEAT_IDX_W+:BEAT_IDX_W];
  wire [I_MODE_W-1:0] mode_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+:I_MODE_W];
  wire [POS_W-1:0] kpos_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+I_MODE_W+:POS_W];
  wire [TOFF_W-1:0] tlast_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+I_MODE_W+POS_W+:TOFF_W];
  wire [TOFF_W-1:0] tfirst_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+I_MODE_W+POS_W+TOFF_W+:TOFF_W];
  wire [TAG_W-1:0] tag_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+I_MODE_W+POS_W+2*TOFF_W+:TAG_W];
  wire [KIND_W-1:0] kind_s4 = carry_s4[SRUN_N_W+2*BEAT_IDX_W+I_MODE_W+POS_W+2*TOFF_W+TAG_W+:KIND_W];

  // STAGE 5: EMIT
  // The first burst of a page goes out with its item and scale request so that all
  // three see the same reservation pointers.
  reg s5_valid_q;
  reg s5_first_q;
  reg [KIND_W-1:0] kind_s5;
  reg [TAG_W-1:0] tag_s5;
  reg [TOFF_W-1:0] tfirst_s5;
  reg [TOFF_W-1:0] tlast_s5;
  reg [POS_W-1:0] kpos_s5;
  reg [I_MODE_W-1:0] mode_s5;
  reg [BEAT_IDX_W-1:0] beat_s5;
  reg [BEAT_IDX_W-1:0] beat_last_s5;
  reg [ADDR_W-1:0] slice_base_s5;
  reg [ADDR_W-1:0] scale_offset_s5;
  reg [SRUN_N_W-1:0] scale_n_s5;

  reg [ROB_ADDR_W-1:0] rob_alloc_q;
  reg [ROB_CNT_W-1:0] rob_used_q;
  reg [SRING_ADDR_W-1:0] sring_alloc_q;
  reg [SRING_CNT_W-1:0] sring_used_k_q;
  reg [SRING_CNT_W-1:0] sring_used_v_q;

  wire s5_data = (kind_s5 == KIND_DATA);
  wire s5_ring_scales = (mode_s5[MODE_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4)
      || (mode_s5[MODE_SMODE_LSB+:SMODE_W] == SMODE_TOKEN);

  // BURST SPLIT AT 2 KB
  // Slices are aligned to their size, or to 4 KB above it, so a cut at every 16th
  // beat of a slice is a cut at every 2 KB boundary. Short bursts fill the buffer
  // with one per ID, and they are whole sooner when the memory interleaves their
  // beats, which the gate needs because it reads in order.
  wire [BEAT_IDX_W-1:0] burst_end_cut = beat_s5 | {{(BEAT_IDX_W - BLEN_W) {1'b0}}, {BLEN_W{1'b1}}};
  wire burst_ends_page = (beat_last_s5 <= burst_end_cut);
  wire [BEAT_IDX_W-1:0] burst_end = burst_ends_page ? beat_last_s5 : burst_end_cut;
  wire [BLEN_W-1:0] burst_len = burst_end[BLEN_W-1:0] - beat_s5[BLEN_W-1:0];
  wire [ROB_CNT_W-1:0] burst_beats = {{(ROB_CNT_W - BLEN_W) {1'b0}}, burst_len} + 1'b1;
  wire [ADDR_W-1:0] burst_offset = slice_base_s5
      + {{(ADDR_W - BEAT_IDX_W - KV_BEAT_LOG2) {1'b0}}, beat_s5, {KV_BEAT_LOG2{1'b0}}};

  wire [SRING_CNT_W-1:0] scale_beats = {{(SRING_CNT_W - SRUN_N_W) {1'b0}}, scale_n_s5} + 1'b1;
  wire rob_room = ({1'b0, rob_used_q} + {1'b0, burst_beats}) <= ROB_BEATS;
  wire sring_room = (({1'b0, sring_used_k_q} + {1'b0, scale_beats}) <= SRING_BEATS)
      && (({1'b0, sring_used_v_q} + {1'b0, scale_beats}) <= SRING_BEATS);

  // ISSUE PACING
  // Bursts are paced at one beat per cycle on average, the rate a port can return.
  // A whole buffer issued at once returns in random order and delays the oldest
  // burst, which the gate waits for.
  reg [PACE_W-1:0] pace_q;
  wire pace_room = {{(ROB_CNT_W - PACE_W) {1'b0}}, pace_q} >= burst_beats;

  // Drop pages of aborted jobs
  wire s5_drop = s5_valid_q && s5_data && s5_first_q && abort_vec[tag_s5];
  wire s5_need_item = s5_valid_q && (!s5_data || s5_first_q) && !s5_drop;
  wire s5_need_sreq = s5_need_item && s5_data && s5_ring_scales;
  wire s5_burst = s5_valid_q && s5_data && !s5_drop;

  wire s5_go = s5_valid_q && !s5_drop
      && (!s5_need_item || item_room)
      && (!s5_need_sreq || (sreq_room && sring_room))
      && (!s5_burst || (burst_room && rob_room && pace_room));
  wire s5_done = s5_drop || (s5_go && (!s5_data || burst_ends_page));
  assign advance = !s5_valid_q || s5_done;

  assign kburst_push = s5_go && s5_burst;
  assign vburst_push = s5_go && s5_burst;
  assign burst = {burst_offset, rob_alloc_q, burst_len, tag_s5};

  assign item_push = s5_go && s5_need_item;
  assign item[I_KIND_LSB+:KIND_W] = kind_s5;
  assign item[I_TAG_LSB+:TAG_W] = tag_s5;
  assign item[I_TFIRST_LSB+:TOFF_W] = tfirst_s5;
  assign item[I_TLAST_LSB+:TOFF_W] = tlast_s5;
  assign item[I_ROB_LSB+:ROB_ADDR_W] = rob_alloc_q;
  assign item[I_KPOS_LSB+:POS_W] = s5_data ? kpos_s5 : {{(POS_W - I_MODE_W) {1'b0}}, mode_s5};

  assign sreq_push = s5_go && s5_need_sreq;
  assign sreq = {scale_offset_s5, sring_alloc_q, scale_n_s5, tag_s5};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s5_valid_q <= 1'b0;
      s5_first_q <= 1'b0;
      kind_s5    <= KIND_DATA;
      tag_s5     <= {TAG_W{1'b0}};
      mode_s5    <= {I_MODE_W{1'b0}};
      beat_s5    <= {BEAT_IDX_W{1'b0}};
    end else if (advance) begin
      s5_valid_q <= s4_valid_q;
      s5_first_q <= 1'b1;
      kind_s5    <= kind_s4;
      tag_s5     <= tag_s4;
      mode_s5    <= mode_s4;
      beat_s5    <= beat_first_s4;
    end else if (s5_go) begin
      s5_first_q <= 1'b0;
      beat_s5    <= burst_end + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      tfirst_s5       <= tfirst_s4;
      tlast_s5        <= tlast_s4;
      kpos_s5         <= kpos_s4;
      beat_last_s5    <= beat_last_s4;
      slice_base_s5   <= slice_base_s4;
      scale_offset_s5 <= scale_offset_s4;
      scale_n_s5      <= scale_n_s4;
    end
  end

  // RESERVATIONS
  wire [  ROB_CNT_W-1:0] rob_add = kburst_push ? burst_beats : {ROB_CNT_W{1'b0}};
  wire [     PACE_W-1:0] pace_next = pace_q - rob_add[PACE_W-1:0];
  wire [SRING_CNT_W-1:0] sring_add = sreq_push ? scale_beats : {SRING_CNT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_alloc_q    <= {ROB_ADDR_W{1'b0}};
      rob_used_q     <= {ROB_CNT_W{1'b0}};
      pace_q         <= PACE_CAP;
      sring_alloc_q  <= {SRING_ADDR_W{1'b0}};
      sring_used_k_q <= {SRING_CNT_W{1'b0}};
      sring_used_v_q <= {SRING_CNT_W{1'b0}};
    end else begin
      rob_alloc_q <= rob_alloc_q + rob_add[ROB_ADDR_W-1:0];
      rob_used_q <= rob_used_q + rob_add - {{(ROB_CNT_W - ROB_FREE_W) {1'b0}}, rob_free};
      pace_q <= (pace_next == PACE_CAP) ? PACE_CAP : pace_next + 1'b1;
      sring_alloc_q <= sring_alloc_q + sring_add[SRING_ADDR_W-1:0];
      sring_used_k_q <= sring_used_k_q + sring_add - {{(SRING_CNT_W - 1) {1'b0}}, sring_free_k};
      sring_used_v_q <= sring_used_v_q + sring_add - {{(SRING_CNT_W - 1) {1'b0}}, sring_free_v};
    end
  end

endmodule
