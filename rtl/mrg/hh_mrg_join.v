// Partition merge of a merge job.
module hh_mrg_join #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    join_start,
    seq_mrg_rec,
    join_busy,
    slot_full,
    join_slot_set,
    join_slot_row,
    join_slot_skip,
    join_banks,
    join_addr,
    join_data,
    wr_rd_bank,
    mrg_m_arvalid,
    mp_mrg_arready,
    mrg_m_araddr,
    mrg_m_arlen,
    mp_mrg_rvalid,
    mp_mrg_rdata,
    mp_mrg_rresp,
    mp_mrg_rlast,
    join_idle_tags,
    join_err_valid,
    join_err_tag,
    join_nf_valid,
    join_nf_tag
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  localparam BANKS = 4;
  localparam BUF_ADDR_W = 6;
  localparam LANES = 8;  // FP32 words per M beat
  localparam HDR_DEPTH = 4;  // headers requested ahead of the merge chain
  localparam OPQ_DEPTH = 4;  // merge decisions waiting for their data
  localparam KIND_DEPTH = 16;  // read bursts outstanding
  localparam PIPE_LAT = 7;  // data beat to accumulator write
  localparam OP_W2 = 2;
  localparam [OP_W2-1:0] JOP_HOLD = 2'd0;
  localparam [OP_W2-1:0] JOP_COPY = 2'd1;
  localparam [OP_W2-1:0] JOP_MERGE = 2'd2;
  localparam [ROW_W-1:0] LAST_ROW = NUM_ROWS[ROW_W-1:0] - 1'b1;

  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_FIND = 3'd1;
  localparam [ST_W-1:0] ST_RUN = 3'd2;
  localparam [ST_W-1:0] ST_FINAL = 3'd3;
  localparam [ST_W-1:0] ST_DRAIN = 3'd4;
  localparam [ST_W-1:0] ST_SKIP = 3'd5;

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;

  // PASS
  input join_start;
  /* verilator lint_off UNUSEDSIGNAL */
  // Merge fields only
  input [REC_W-1:0] seq_mrg_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output join_busy;

  // ROW SLOTS AND BUFFER
  input [NUM_ROWS-1:0] slot_full;
  output join_slot_set;
  output [ROW_W-1:0] join_slot_row;
  output join_slot_skip;
  output [BANKS-1:0] join_banks;
  output [BUF_ADDR_W-1:0] join_addr;
  output [BANKS*M_DATA_W-1:0] join_data;
  input [BANKS-1:0] wr_rd_bank;

  // M PORT READS
  output mrg_m_arvalid;
  input mp_mrg_arready;
  output [ADDR_W-1:0] mrg_m_araddr;
  output [AXI_LEN_W-1:0] mrg_m_arlen;
  input mp_mrg_rvalid;
  input [M_DATA_W-1:0] mp_mrg_rdata;
  input [1:0] mp_mrg_rresp;
  input mp_mrg_rlast;

  // STATUS
  output [NUM_TAGS-1:0] join_idle_tags;
  output join_err_valid;
  output [TAG_W-1:0] join_err_tag;
  output join_nf_valid;
  output [TAG_W-1:0] join_nf_tag;

  genvar g;
  integer i;

  // PASS PARAMETERS
  reg [ST_W-1:0] state_q;
  reg [TAG_W-1:0] tag_q;
  reg [HD_W-1:0] hd_q;
  reg [NUM_ROWS-1:0] rows_q;
  reg [ADDR_W-1:0] aux_q;
  reg [R_PSTRIDE_W-1:0] pstride_q;
  reg [PART_W-1:0] npart_q;
  reg [ROW_W-1:0] row_q;
  reg err_q;

  wire stop = cmd_abort[tag_q] || err_q;
  wire row_active = rows_q[row_q];
  wire row_last = (row_q == LAST_ROW);

  // Data and output beats
  wire [5:0] data_beats = (hd_q == HD_64) ? 6'd8 : (hd_q == HD_256) ? 6'd32 : 6'd16;
  wire [4:0] out_beats = (hd_q == HD_64) ? 5'd4 : (hd_q == HD_256) ? 5'd16 : 5'd8;
  wire [ADDR_W-1:0] row_wide = {{(ADDR_W - ROW_W) {1'b0}}, row_q};
  wire [ADDR_W-1:0] row_offset = (hd_q == HD_64) ? (row_wide << 8) + (row_wide << 5) :
                                 (hd_q == HD_256) ? (row_wide << 10) + (row_wide << 5) :
                                 (row_wide << 9) + (row_wide << 5);

  assign join_busy = (state_q != ST_IDLE);

  // ROW COUNTERS
  reg [PART_W-1:0] hdr_iss_q;  // header reads issued
  reg [PART_W-1:0] step_cnt_q;  // headers merged into the chain
  reg [PART_W-1:0] op_cnt_q;  // decisions made
  reg [PART_W-1:0] dat_iss_q;  // partitions whose data reads are issued
  reg [PART_W-1:0] dat_app_q;  // partitions whose data is applied
  reg [ADDR_W-1:0] hdr_addr_q;
  reg [ADDR_W-1:0] dat_base_q;  // record of the partition whose data is issued next
  reg [5:0] dat_off_q;  // data beats of that partition already requested
  reg [2:0] hdr_res_q;  // header slots reserved

  // ACCUMULATED STATE
  reg [31:0] acc_s_q;
  reg [31:0] acc_lnw_q;
  reg acc_empty_q;
  reg acc_poison_q;

  // READ REQUESTS
  // Data reads go first so that the chain's decisions are used up.
  reg ar_valid_q;
  reg [ADDR_W-1:0] ar_addr_q;
  reg [AXI_LEN_W-1:0] ar_len_q;
  wire kind_ready;
  wire [$clog2(KIND_DEPTH+1)-1:0] kind_count;
  wire ar_free = !ar_valid_q || mp_mrg_arready;
  wire can_issue = (state_q == ST_RUN) && !stop && ar_free && kind_ready;

  wire [ADDR_W-1:0] dat_addr = dat_base_q + {{(ADDR_W - 11) {1'b0}}, dat_off_q, 5'd0} +
                               {{(ADDR_W - 6) {1'b0}}, 6'd32};
  wire [5:0] dat_left = data_beats - dat_off_q;
  wire [7:0] dat_room = 8'd128 - {1'b0, dat_addr[11:5]};
  wire [5:0] dat_len = ({2'b00, dat_left} <= dat_room) ? dat_left : dat_room[5:0];
  wire dat_want = (dat_iss_q != op_cnt_q);
  wire hdr_want = (hdr_iss_q != npart_q) && (hdr_res_q != HDR_DEPTH[2:0]);
  wire issue_dat = can_issue && dat_want;
  wire issue_hdr = can_issue && !dat_want && hdr_want;
  wire dat_part_done = issue_dat && (dat_len == dat_left);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= {ADDR_W{1'b0}};
      ar_len_q   <= {AXI_LEN_W{1'b0}};
    end else if (issue_dat) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= dat_addr;
      ar_len_q   <= {2'b00, dat_len} - 1'b1;
    end else if (issue_hdr) begin
      ar_valid_q <= 1'b1;
      ar_addr_q  <= hdr_addr_q;
      ar_len_q   <= {AXI_LEN_W{1'b0}};
    end else if (mp_mrg_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  assign mrg_m_arvalid = ar_valid_q;
  assign mrg_m_araddr  = ar_addr_q;
  assign mrg_m_arlen   = ar_len_q;

  // BURST KINDS IN FLIGHT
  wire kind_hdr;
  // Bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire kind_valid;
  wire [$clog2(HDR_DEPTH+1)-1:0] hdr_count;
  wire hdr_in_ready;
  wire opq_valid;
  wire opq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(1),
      .DEPTH(KIND_DEPTH)
  ) u_kinds (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_dat || issue_hdr),
      .in_ready (kind_ready),
      .in_data  (issue_hdr),
      .out_valid(kind_valid),
      .out_ready(mp_mrg_rvalid && mp_mrg_rlast),
      .out_data (kind_hdr),
      .count    (kind_count)
  );

  // A response is dropped once the job has stopped.
  wire r_err = mp_mrg_rvalid && (mp_mrg_rresp != AXI_RESP_OKAY);
  wire r_hdr = mp_mrg_rvalid && kind_hdr && !stop;
  wire r_dat = mp_mrg_rvalid && !kind_hdr && !stop;

  assign join_err_valid = r_err && !err_q;
  assign join_err_tag   = tag_q;

  genvar t;
  generate
    for (t = 0; t < NUM_TAGS; t = t + 1) begin : g_idle
      assign join_idle_tags[t] = !((tag_q == t) && (kind_count != 0));
    end
  endgenerate

  // HEADERS
  localparam HDR_W = 32 + 32 + 2;
  wire hdr_valid;
  wire hdr_pop;
  wire [HDR_W-1:0] hdr_head;
  wire s_bad = (mp_mrg_rdata[PSH_S_LSB+23+:8] == 8'hFF);

  hh_fifo #(
      .WIDTH(HDR_W),
      .DEPTH(HDR_DEPTH)
  ) u_headers (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(r_hdr),
      .in_ready(hdr_in_ready),
      .in_data({
        mp_mrg_rdata[PSH_POISON_BIT] || s_bad,
        mp_mrg_rdata[PSH_EMPTY_BIT],
        mp_mrg_rdata[PSH_LNW_LSB+:32],
        mp_mrg_rdata[PSH_S_LSB+:32]
      }),
      .out_valid(hdr_valid),
      .out_ready(hdr_pop),
      .out_data(hdr_head),
      .count(hdr_count)
  );

  wire [31:0] b_s = hdr_head[31:0];
  wire [31:0] b_lnw = hdr_head[63:32];
  wire b_empty = hdr_head[64];
  wire b_poison = hdr_head[65];

  // MERGE CHAIN
  wire opq_ready;
  reg step_wait_q;
  wire step_done;
  wire res_copy;
  wire res_hold;
  wire [31:0] res_lnw;
  wire [31:0] res_w;
  wire [31:0] res_omw;

  wire chain_first = (step_cnt_q == {PART_W{1'b0}});
  wire chain_direct = chain_first || b_empty || acc_empty_q;
  wire chain_go = (state_q == ST_RUN) && hdr_valid && opq_ready && !step_wait_q;
  wire step_start = chain_go && !chain_direct;
  wire direct_push = chain_go && chain_direct;
  wire step_push = step_wait_q && step_done;

  // A stopped job leaves its queued headers and decisions behind, which the drain discards.
  wire draining = (state_q == ST_DRAIN);
  assign hdr_pop = chain_go || (draining && hdr_valid);

  wire [OP_W2-1:0] direct_op = (!chain_first && b_empty) ? JOP_HOLD : JOP_COPY;
  wire [OP_W2-1:0] step_op = res_copy ? JOP_COPY : res_hold ? JOP_HOLD : JOP_MERGE;

  reg [31:0] step_b_s_q;
  reg [31:0] step_b_lnw_q;

  hh_mrg_step u_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .step_start(step_start),
      .a_s       (acc_s_q),
      .a_lnw     (acc_lnw_q),
      .b_s       (b_s),
      .b_lnw     (b_lnw),
      .step_done (step_done),
      .res_copy  (res_copy),
      .res_hold  (res_hold),
      .res_lnw   (res_lnw),
      .res_w     (res_w),
      .res_omw   (res_omw)
  );

  always @(posedge clk) begin
    if (step_start) begin
      step_b_s_q   <= b_s;
      step_b_lnw_q <= b_lnw;
    end
  end

  // DECISIONS WAITING FOR DATA
  localparam OPQ_W = OP_W2 + 32 + 32;
  wire opq_push = direct_push || step_push;
  wire [OPQ_W-1:0] opq_in = direct_push ? {direct_op, FP32_ONE, 32'd0} :
                            (step_op == JOP_MERGE) ? {step_op, res_w, res_omw} :
                            {step_op, FP32_ONE, 32'd0};
  wire opq_pop;
  wire [OPQ_W-1:0] opq_head;
  wire [$clog2(OPQ_DEPTH+1)-1:0] opq_count;

  // Room is checked when a header enters the chain, for the decision it will make.
  wire opq_room = ({1'b0, opq_count} + {{$clog2(OPQ_DEPTH + 1) {1'b0}}, step_wait_q}) < OPQ_DEPTH;
  assign opq_ready = opq_room;

  hh_fifo #(
      .WIDTH(OPQ_W),
      .DEPTH(OPQ_DEPTH)
  ) u_ops (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (opq_push),
      .in_ready (opq_in_ready),
      .in_data  (opq_in),
      .out_valid(opq_valid),
      .out_ready(opq_pop),
      .out_data (opq_head),
      .count    (opq_count)
  );

  wire [OP_W2-1:0] app_op = opq_head[64+:OP_W2];
  wire [31:0] app_w = opq_head[32+:32];
  wire [31:0] app_omw = opq_head[0+:32];

  // DATA BEATS
  reg [5:0] app_beat_q;
  wire app_last = (app_beat_q == data_beats - 1'b1);
  assign opq_pop = (r_dat && app_last) || (draining && opq_valid);

  reg data_bad;
  always @(*) begin
    data_bad = 1'b0;
    for (i = 0; i < LANES; i = i + 1) begin
      if (mp_mrg_rdata[i*32+23+:8] == 8'hFF) begin
        data_bad = 1'b1;
      end
    end
  end

  // Scale and merge pipeline
  reg [PIPE_LAT-1:0] pipe_valid_q;
  reg [OP_W2-1:0] pipe_op_q[0:PIPE_LAT-1];
  reg [4:0] pipe_beat_q[0:PIPE_LAT-1];
  reg [31:0] pipe_omw_q[0:3];
  reg [LANES*32-1:0] scaled_q;
  wire [LANES*32-1:0] scaled;
  wire [LANES*32-1:0] merged;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= {PIPE_LAT{1'b0}};
    end else begin
      pipe_valid_q <= {pipe_valid_q[PIPE_LAT-2:0], r_dat && (app_op != JOP_HOLD)};
    end
  end

  always @(posedge clk) begin
    pipe_op_q[0]   <= app_op;
    pipe_beat_q[0] <= app_beat_q[4:0];
    pipe_omw_q[0]  <= app_omw;
    for (i = 1; i < PIPE_LAT; i = i + 1) begin
      pipe_op_q[i]   <= pipe_op_q[i-1];
      pipe_beat_q[i] <= pipe_beat_q[i-1];
    end
    for (i = 1; i < 4; i = i + 1) begin
      pipe_omw_q[i] <= pipe_omw_q[i-1];
    end
    scaled_q <= scaled;
  end

  // ACCUMULATOR WORDS
  // Two arrays of sixteen beats each keep every array at 4,096 bits.
  reg [LANES*32-1:0] acc_lo_q[0:15];
  reg [LANES*32-1:0] acc_hi_q[0:15];
  wire [4:0] rd_beat = pipe_beat_q[3];
  wire [LANES*32-1:0] acc_rd = rd_beat[4] ? acc_hi_q[rd_beat[3:0]] : acc_lo_q[rd_beat[3:0]];
  wire [4:0] wr_beat = pipe_beat_q[PIPE_LAT-1];
  wire acc_we = pipe_valid_q[PIPE_LAT-1];

  always @(posedge clk) begin
    if (acc_we && !wr_beat[4]) begin
      acc_lo_q[wr_beat[3:0]] <= merged;
    end
    if (acc_we && wr_beat[4]) begin
      acc_hi_q[wr_beat[3:0]] <= merged;
    end
  end

  generate
    for (g = 0; g < LANES; g = g + 1) begin : g_lane
      wire [31:0] word_b = mp_mrg_rdata[g*32+:32];
      wire [31:0] word_t = scaled_q[g*32+:32];
      wire t_zero = (word_t[30:23] == 8'd0);

      hh_out_fma u_scale (
          .clk       (clk),
          .a_s1      (word_b),
          .b_s1      (app_w),
          .prod_on_s1(1'b1),
          .c_on_s1   (1'b0),
          .c_sign_s1 (1'b0),
          .c_nan_s1  (1'b0),
          .c_sig_s1  (32'd0),
          .c_exp_s1  (11'd0),
          .result_s4 (scaled[g*32+:32])
      );

      hh_out_fma u_merge (
          .clk       (clk),
          .a_s1      (acc_rd[g*32+:32]),
          .b_s1      (pipe_omw_q[3]),
          .prod_on_s1(pipe_op_q[3] == JOP_MERGE),
          .c_on_s1   (1'b1),
          .c_sign_s1 (word_t[31]),
          .c_nan_s1  (word_t[30:23] == 8'hFF),
          .c_sig_s1  (t_zero ? 32'd0 : {1'b1, word_t[22:0], 8'd0}),
          .c_exp_s1  ({3'd0, word_t[30:23]}),
          .result_s4 (merged[g*32+:32])
      );
    end
  endgenerate

  wire pipe_busy = |pipe_valid_q;

  // FINAL ROW
  reg [4:0] fin_beat_q;
  wire [LANES*32-1:0] fin_lo = fin_beat_q[3] ? acc_hi_q[{fin_beat_q[2:0], 1'b0}] :
                                               acc_lo_q[{fin_beat_q[2:0], 1'b0}];
  wire [LANES*32-1:0] fin_hi = fin_beat_q[3] ? acc_hi_q[{fin_beat_q[2:0], 1'b1}] :
                                               acc_lo_q[{fin_beat_q[2:0], 1'b1}];
  wire [2*LANES*32-1:0] fin_words = {fin_hi, fin_lo};
  wire [M_DATA_W-1:0] fin_bf16;

  generate
    for (g = 0; g < 2 * LANES; g = g + 1) begin : g_bf16
      hh_mrg_bf16 u_bf16 (
          .value  (fin_words[g*32+:32]),
          .rounded(fin_bf16[g*16+:16])
      );
    end
  endgenerate

  wire [M_DATA_W-1:0] fin_data = acc_poison_q ? {LANES * 2{BF16_CANON_NAN}} :
                                 acc_empty_q ? {M_DATA_W{1'b0}} : fin_bf16;
  wire fin_clash = wr_rd_bank[fin_beat_q[1:0]];
  wire fin_room = !slot_full[row_q];
  wire fin_write = (state_q == ST_FINAL) && fin_room && !fin_clash;
  wire fin_last = (fin_beat_q == out_beats - 1'b1);

  assign join_banks = fin_write ? (4'b0001 << fin_beat_q[1:0]) : {BANKS{1'b0}};
  assign join_addr  = {row_q, 1'b0, fin_beat_q[3:2]};
  assign join_data  = {BANKS{fin_data}};

  wire skip_set = (state_q == ST_SKIP) && row_active && !slot_full[row_q];
  assign join_slot_set  = (fin_write && fin_last) || skip_set;
  assign join_slot_row  = row_q;
  assign join_slot_skip = (state_q == ST_SKIP);
  assign join_nf_valid  = fin_write && fin_last && acc_poison_q;
  assign join_nf_tag    = tag_q;

  // ROW SEQUENCE
  wire row_complete = (op_cnt_q == npart_q) && (dat_app_q == npart_q) && !pipe_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      tag_q        <= {TAG_W{1'b0}};
      hd_q         <= HD_128;
      rows_q       <= {NUM_ROWS{1'b0}};
      npart_q      <= {PART_W{1'b0}};
      row_q        <= {ROW_W{1'b0}};
      err_q        <= 1'b0;
      hdr_iss_q    <= {PART_W{1'b0}};
      step_cnt_q   <= {PART_W{1'b0}};
      op_cnt_q     <= {PART_W{1'b0}};
      dat_iss_q    <= {PART_W{1'b0}};
      dat_app_q    <= {PART_W{1'b0}};
      dat_off_q    <= 6'd0;
      hdr_res_q    <= 3'd0;
      app_beat_q   <= 6'd0;
      fin_beat_q   <= 5'd0;
      step_wait_q  <= 1'b0;
      acc_empty_q  <= 1'b1;
      acc_poison_q <= 1'b0;
    end else begin
      if (r_err) begin
        err_q <= 1'b1;
      end

      // header reservations
      case ({
        issue_hdr, hdr_pop
      })
        2'b10:   hdr_res_q <= hdr_res_q + 1'b1;
        2'b01:   hdr_res_q <= hdr_res_q - 1'b1;
        default: hdr_res_q <= hdr_res_q;
      endcase
      if (issue_hdr) begin
        hdr_iss_q <= hdr_iss_q + 1'b1;
      end

      // data reads
      if (issue_dat) begin
        dat_off_q <= dat_part_done ? 6'd0 : dat_off_q + dat_len;
        if (dat_part_done) begin
          dat_iss_q <= dat_iss_q + 1'b1;
        end
      end

      // data beats
      if (r_dat) begin
        app_beat_q <= app_last ? 6'd0 : app_beat_q + 1'b1;
        if (data_bad) begin
          acc_poison_q <= 1'b1;
        end
        if (app_last) begin
          dat_app_q <= dat_app_q + 1'b1;
        end
      end

      // merge chain
      if (step_start) begin
        step_wait_q <= 1'b1;
      end else if (step_push) begin
        step_wait_q <= 1'b0;
      end
      if (opq_push) begin
        op_cnt_q <= op_cnt_q + 1'b1;
      end
      if (hdr_pop) begin
        step_cnt_q <= step_cnt_q + 1'b1;
        if (b_poison) begin
          acc_poison_q <= 1'b1;
        end
      end
      if (direct_push && (direct_op == JOP_COPY)) begin
        acc_empty_q <= b_empty;
      end
      if (step_push && (step_op != JOP_HOLD)) begin
        acc_empty_q <= 1'b0;
      end

      case (state_q)
        ST_FIND: begin
          if (stop) begin
            state_q <= ST_DRAIN;
          end else if (row_active) begin
            state_q      <= ST_RUN;
            hdr_iss_q    <= {PART_W{1'b0}};
            step_cnt_q   <= {PART_W{1'b0}};
            op_cnt_q     <= {PART_W{1'b0}};
            dat_iss_q    <= {PART_W{1'b0}};
            dat_app_q    <= {PART_W{1'b0}};
            dat_off_q    <= 6'd0;
            hdr_res_q    <= 3'd0;
            app_beat_q   <= 6'd0;
            acc_empty_q  <= 1'b1;
            acc_poison_q <= 1'b0;
          end else if (row_last) begin
            state_q <= ST_IDLE;
            row_q   <= {ROW_W{1'b0}};
          end else begin
            row_q <= row_q + 1'b1;
          end
        end
        ST_RUN: begin
          if (stop) begin
            state_q <= ST_DRAIN;
          end else if (row_complete) begin
            state_q    <= ST_FINAL;
            fin_beat_q <= 5'd0;
          end
        end
        ST_FINAL: begin
          if (fin_write) begin
            fin_beat_q <= fin_last ? 5'd0 : fin_beat_q + 1'b1;
            if (fin_last) begin
              state_q <= row_last ? ST_IDLE : ST_FIND;
              row_q   <= row_last ? {ROW_W{1'b0}} : row_q + 1'b1;
            end
          end
        end
        ST_DRAIN: begin
          if ((kind_count == 0) && !pipe_busy && !step_wait_q && !ar_valid_q && !hdr_valid &&
              !opq_valid) begin
            state_q <= ST_SKIP;
          end
        end
        ST_SKIP: begin
          if (!row_active || !slot_full[row_q]) begin
            state_q <= row_last ? ST_IDLE : ST_SKIP;
            row_q   <= row_last ? {ROW_W{1'b0}} : row_q + 1'b1;
          end
        end
        default: begin
          if (join_start) begin
            state_q <= ST_FIND;
            row_q   <= {ROW_W{1'b0}};
            err_q   <= 1'b0;
            tag_q   <= seq_mrg_rec[R_TAG_LSB+:TAG_W];
            hd_q    <= seq_mrg_rec[R_HD_LSB+:HD_W];
            rows_q  <= seq_mrg_rec[R_ROWS_LSB+:NUM_ROWS];
            npart_q <= seq_mrg_rec[R_NPART_LSB+:PART_W];
          end
        end
      endcase
    end
  end

  // ADDRESSES
  always @(posedge clk) begin
    if (join_start) begin
      aux_q     <= seq_mrg_rec[R_AUX_LSB+:ADDR_W];
      pstride_q <= seq_mrg_rec[R_PSTRIDE_LSB+:R_PSTRIDE_W];
    end
    if ((state_q == ST_FIND) && row_active) begin
      hdr_addr_q <= aux_q + row_offset;
      dat_base_q <= aux_q + row_offset;
    end else begin
      if (issue_hdr) begin
        hdr_addr_q <= hdr_addr_q + {{(ADDR_W - R_PSTRIDE_W) {1'b0}}, pstride_q};
      end
      if (dat_part_done) begin
        dat_base_q <= dat_base_q + {{(ADDR_W - R_PSTRIDE_W) {1'b0}}, pstride_q};
      end
    end
  end

  // CHAIN STATE
  always @(posedge clk) begin
    if (direct_push && (direct_op == JOP_COPY)) begin
      acc_s_q   <= b_s;
      acc_lnw_q <= b_lnw;
    end else if (step_push && (step_op == JOP_COPY)) begin
      acc_s_q   <= step_b_s_q;
      acc_lnw_q <= step_b_lnw_q;
    end else if (step_push && (step_op == JOP_MERGE)) begin
      acc_s_q   <= step_b_s_q;
      acc_lnw_q <= res_lnw;
    end
  end

endmodule
