// Row writer for outputs and partial states.
module hh_mrg_wr #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    wq_valid,
    wq_job_end,
    wq_type,
    wq_hd,
    wq_rows,
    wq_tag,
    wq_oaddr,
    wq_pop,
    slot_full,
    slot_skip,
    slot_s,
    slot_lnw,
    slot_empty,
    slot_poison,
    wr_slot_free,
    wr_slot_row,
    in_write_banks,
    wr_rd_bank,
    wr_rd_addr,
    buf_rdata,
    mrg_m_awvalid,
    mp_mrg_awready,
    mrg_m_awaddr,
    mrg_m_awlen,
    mrg_m_wvalid,
    mp_mrg_wready,
    mrg_m_wdata,
    mrg_m_wstrb,
    mrg_m_wlast,
    mp_mrg_bvalid,
    mp_mrg_bresp,
    wr_job_end_valid,
    done_q_ready,
    wr_job_end_tag,
    wr_idle_tags,
    wr_err_valid,
    wr_err_tag
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  localparam BANKS = 4;
  localparam BUF_ADDR_W = 6;
  localparam BEAT_W = 6;  // record beat index, 33 beats at most
  localparam BURST_W = 1 + ROW_W + BEAT_W + BEAT_W + 1 + 1;
  localparam BURST_DEPTH = 2;
  localparam WBUF_DEPTH = 4;
  localparam BTAG_DEPTH = 16;  // write bursts awaiting their response
  localparam CNT_W = 5;
  localparam [ROW_W-1:0] LAST_ROW = NUM_ROWS[ROW_W-1:0] - 1'b1;

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;

  // WRITER QUEUE HEAD
  input wq_valid;
  input wq_job_end;
  input [JOB_TYPE_W-1:0] wq_type;
  input [HD_W-1:0] wq_hd;
  input [NUM_ROWS-1:0] wq_rows;
  input [TAG_W-1:0] wq_tag;
  input [ADDR_W-1:0] wq_oaddr;
  output wq_pop;

  // ROW SLOTS
  input [NUM_ROWS-1:0] slot_full;
  input [NUM_ROWS-1:0] slot_skip;
  input [NUM_ROWS*FP32_W-1:0] slot_s;
  input [NUM_ROWS*FP32_W-1:0] slot_lnw;
  input [NUM_ROWS-1:0] slot_empty;
  input [NUM_ROWS-1:0] slot_poison;
  output wr_slot_free;
  output [ROW_W-1:0] wr_slot_row;

  // ROW BUFFER
  input [BANKS-1:0] in_write_banks;  // banks the read-out intake writes
  output [BANKS-1:0] wr_rd_bank;
  output [BUF_ADDR_W-1:0] wr_rd_addr;
  input [BANKS*M_DATA_W-1:0] buf_rdata;

  // M PORT WRITES
  output mrg_m_awvalid;
  input mp_mrg_awready;
  output [ADDR_W-1:0] mrg_m_awaddr;
  output [AXI_LEN_W-1:0] mrg_m_awlen;
  output mrg_m_wvalid;
  input mp_mrg_wready;
  output [M_DATA_W-1:0] mrg_m_wdata;
  output [M_STRB_W-1:0] mrg_m_wstrb;
  output mrg_m_wlast;
  input mp_mrg_bvalid;
  /* verilator lint_off UNUSEDSIGNAL */
  // SLVERR and DECERR share bit 1, and EXOKAY never answers a plain write.
  input [1:0] mp_mrg_bresp;
  /* verilator lint_on UNUSEDSIGNAL */

  // JOB ENDS AND RESPONSES
  output wr_job_end_valid;
  input done_q_ready;
  output [TAG_W-1:0] wr_job_end_tag;
  output [NUM_TAGS-1:0] wr_idle_tags;
  output wr_err_valid;
  output [TAG_W-1:0] wr_err_tag;

  integer i;

  // ROW PLANNER
  reg [ROW_W-1:0] row_q;
  reg busy_q;  // a row of the head pass is being cut into bursts
  reg [ADDR_W-1:0] addr_q;
  reg [BEAT_W-1:0] beat_q;  // record beat at which the next burst starts
  reg [BEAT_W-1:0] left_q;  // record beats not yet planned

  // A slot handed to the W side is marked taken, because it stays full until its last
  // beat is read, possibly after the planner has moved to the next pass.
  reg [NUM_ROWS-1:0] taken_q;

  wire head_fp32 = (wq_type == JOB_PARTITION);
  wire head_pass = wq_valid && !wq_job_end;
  wire row_active = wq_rows[row_q];
  wire row_ready = head_pass && row_active && slot_full[row_q] && !taken_q[row_q];
  wire row_last = (row_q == LAST_ROW);

  // Row and record offsets
  wire [ADDR_W-1:0] row_wide = {{(ADDR_W - ROW_W) {1'b0}}, row_q};
  reg [BEAT_W-1:0] row_beats;
  reg [ADDR_W-1:0] row_offset;
  always @(*) begin
    case (wq_hd)
      HD_64: begin
        row_beats  = head_fp32 ? 6'd9 : 6'd4;
        row_offset = head_fp32 ? (row_wide << 8) + (row_wide << 5) : (row_wide << 7);
      end
      HD_256: begin
        row_beats  = head_fp32 ? 6'd33 : 6'd16;
        row_offset = head_fp32 ? (row_wide << 10) + (row_wide << 5) : (row_wide << 9);
      end
      default: begin
        row_beats  = head_fp32 ? 6'd17 : 6'd8;
        row_offset = head_fp32 ? (row_wide << 9) + (row_wide << 5) : (row_wide << 8);
      end
    endcase
  end

  // Length to 4 KB boundary
  wire [ADDR_W-1:0] cur_addr = busy_q ? addr_q : wq_oaddr + row_offset;
  wire [BEAT_W-1:0] cur_left = busy_q ? left_q : row_beats;
  wire [BEAT_W-1:0] cur_beat = busy_q ? beat_q : {BEAT_W{1'b0}};
  wire [7:0] to_boundary = 8'd128 - {1'b0, cur_addr[11:5]};
  wire [BEAT_W-1:0] cur_len = ({2'b00, cur_left} <= to_boundary) ? cur_left :
                              to_boundary[BEAT_W-1:0];
  wire cur_final = (cur_len == cur_left);
  wire row_skip = slot_skip[row_q] || cmd_abort[wq_tag];

  // AW REGISTER
  reg aw_valid_q;
  reg [ADDR_W-1:0] aw_addr_q;
  reg [AXI_LEN_W-1:0] aw_len_q;
  wire burst_ready;
  wire btag_ready;
  wire aw_free = !aw_valid_q || mp_mrg_awready;

  wire plan_go = row_ready && burst_ready && (row_skip || (aw_free && btag_ready));
  wire plan_write = plan_go && !row_skip;
  wire plan_done = plan_go && (row_skip || cur_final);
  wire row_pass = head_pass && !busy_q && !row_active;
  wire row_next = plan_done || row_pass;

  assign wr_job_end_valid = wq_valid && wq_job_end;
  assign wr_job_end_tag = wq_tag;
  assign wq_pop = (wr_job_end_valid && done_q_ready) || (row_next && row_last);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_q  <= {ROW_W{1'b0}};
      busy_q <= 1'b0;
      beat_q <= {BEAT_W{1'b0}};
      left_q <= {BEAT_W{1'b0}};
    end else begin
      if (row_next) begin
        row_q  <= row_last ? {ROW_W{1'b0}} : row_q + 1'b1;
        busy_q <= 1'b0;
      end else if (plan_write) begin
        busy_q <= 1'b1;
        beat_q <= cur_beat + cur_len;
        left_q <= cur_left - cur_len;
      end
    end
  end

  always @(posedge clk) begin
    if (plan_write) begin
      addr_q <= cur_addr + {{(ADDR_W - BEAT_W - 5) {1'b0}}, cur_len, 5'd0};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken_q <= {NUM_ROWS{1'b0}};
    end else begin
      for (i = 0; i < NUM_ROWS; i = i + 1) begin
        if (plan_done && (row_q == i[ROW_W-1:0])) begin
          taken_q[i] <= 1'b1;
        end else if (wr_slot_free && (wr_slot_row == i[ROW_W-1:0])) begin
          taken_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_addr_q  <= {ADDR_W{1'b0}};
      aw_len_q   <= {AXI_LEN_W{1'b0}};
    end else if (plan_write) begin
      aw_valid_q <= 1'b1;
      aw_addr_q  <= cur_addr;
      aw_len_q   <= {2'b00, cur_len} - 1'b1;
    end else if (mp_mrg_awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  assign mrg_m_awvalid = aw_valid_q;
  assign mrg_m_awaddr  = aw_addr_q;
  assign mrg_m_awlen   = aw_len_q;

  // BURST QUEUE
  // {skip, row, first beat, length, last of row, partial state}
  wire burst_valid;
  wire burst_pop;
  wire [BURST_W-1:0] burst_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bound checker only
  wire [$clog2(BURST_DEPTH+1)-1:0] burst_count;
  wire wbuf_ready;
  wire btag_valid;
  wire [$clog2(BTAG_DEPTH+1)-1:0] btag_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_go),
      .in_ready (burst_ready),
      .in_data  ({row_skip, row_q, cur_beat, cur_len, plan_done, head_fp32}),
      .out_valid(burst_valid),
      .out_ready(burst_pop),
      .out_data (burst_head),
      .count    (burst_count)
  );

  wire b_skip = burst_head[BURST_W-1];
  wire [ROW_W-1:0] b_row = burst_head[BURST_W-2-:ROW_W];
  wire [BEAT_W-1:0] b_first = burst_head[2+BEAT_W+:BEAT_W];
  wire [BEAT_W-1:0] b_len = burst_head[2+:BEAT_W];
  wire b_row_end = burst_head[1];
  wire b_fp32 = burst_head[0];

  // W BEAT ISSUE
  reg [BEAT_W-1:0] w_beat_q;  // beat within the burst
  reg w_inflight_q;
  wire [$clog2(WBUF_DEPTH+1)-1:0] wbuf_count;
  wire wbuf_room = ({1'b0, wbuf_count} + {{($clog2(
      WBUF_DEPTH + 1
  )) {1'b0}}, w_inflight_q}) < WBUF_DEPTH;

  wire [BEAT_W-1:0] rec_beat = b_first + w_beat_q;
  wire is_header = b_fp32 && (rec_beat == {BEAT_W{1'b0}});
  wire [4:0] data_beat = b_fp32 ? rec_beat[4:0] - 1'b1 : rec_beat[4:0];  // 32 data beats at most
  wire w_last = (w_beat_q == b_len - 1'b1);
  wire [BANKS-1:0] w_bank = 4'b0001 << data_beat[1:0];
  wire w_bank_free = is_header || ((w_bank & in_write_banks) == {BANKS{1'b0}});
  wire w_issue = burst_valid && !b_skip && wbuf_room && w_bank_free;

  assign burst_pop = burst_valid && (b_skip || (w_issue && w_last));
  assign wr_slot_free = burst_valid && b_row_end && (b_skip || (w_issue && w_last));
  assign wr_slot_row = b_row;

  assign wr_rd_bank = (w_issue && !is_header) ? w_bank : {BANKS{1'b0}};
  assign wr_rd_addr = {b_row, data_beat[4:2]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q <= {BEAT_W{1'b0}};
    end else if (w_issue) begin
      w_beat_q <= w_last ? {BEAT_W{1'b0}} : w_beat_q + 1'b1;
    end
  end

  // HEADER BEAT
  // Empty and poisoned records carry s = 0 and ln w = 0, and poison clears empty.
  wire hdr_plain = !slot_empty[b_row] && !slot_poison[b_row];
  reg [M_DATA_W-1:0] header;
  always @(*) begin
    header                  = {M_DATA_W{1'b0}};
    header[PSH_S_LSB+:32]   = hdr_plain ? slot_s[b_row*FP32_W+:FP32_W] : 32'd0;
    header[PSH_LNW_LSB+:32] = hdr_plain ? slot_lnw[b_row*FP32_W+:FP32_W] : 32'd0;
    header[PSH_EMPTY_BIT]   = slot_empty[b_row] && !slot_poison[b_row];
    header[PSH_POISON_BIT]  = slot_poison[b_row];
  end

  // Stage alongside the buffer read
  reg w_header_s1;
  reg w_last_s1;
  reg [1:0] w_bank_s1;
  reg [M_DATA_W-1:0] w_header_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_inflight_q <= 1'b0;
      w_header_s1  <= 1'b0;
      w_last_s1    <= 1'b0;
      w_bank_s1    <= 2'd0;
    end else begin
      w_inflight_q <= w_issue;
      if (w_issue) begin
        w_header_s1 <= is_header;
        w_last_s1   <= w_last;
        w_bank_s1   <= data_beat[1:0];
      end
    end
  end

  always @(posedge clk) begin
    if (w_issue && is_header) begin
      w_header_data_s1 <= header;
    end
  end

  wire [M_DATA_W-1:0] w_data_s1 = w_header_s1 ? w_header_data_s1 :
                                  buf_rdata[w_bank_s1*M_DATA_W+:M_DATA_W];
  wire wbuf_valid;
  wire [M_DATA_W:0] wbuf_head;

  hh_fifo #(
      .WIDTH(M_DATA_W + 1),
      .DEPTH(WBUF_DEPTH)
  ) u_wbuf (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_inflight_q),
      .in_ready (wbuf_ready),
      .in_data  ({w_last_s1, w_data_s1}),
      .out_valid(wbuf_valid),
      .out_ready(mp_mrg_wready),
      .out_data (wbuf_head),
      .count    (wbuf_count)
  );

  assign mrg_m_wvalid = wbuf_valid;
  assign mrg_m_wdata  = wbuf_head[M_DATA_W-1:0];
  assign mrg_m_wlast  = wbuf_head[M_DATA_W];
  assign mrg_m_wstrb  = {M_STRB_W{1'b1}};

  // WRITE RESPONSES
  wire [TAG_W-1:0] btag_head;
  reg [CNT_W-1:0] outst_q[0:NUM_TAGS-1];

  hh_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(BTAG_DEPTH)
  ) u_btags (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (plan_write),
      .in_ready (btag_ready),
      .in_data  (wq_tag),
      .out_valid(btag_valid),
      .out_ready(mp_mrg_bvalid),
      .out_data (btag_head),
      .count    (btag_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        outst_q[i] <= {CNT_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        case ({
          plan_write && (wq_tag == i[TAG_W-1:0]), mp_mrg_bvalid && (btag_head == i[TAG_W-1:0])
        })
          2'b10:   outst_q[i] <= outst_q[i] + 1'b1;
          2'b01:   outst_q[i] <= outst_q[i] - 1'b1;
          default: outst_q[i] <= outst_q[i];
        endcase
      end
    end
  end

  genvar t;
  generate
    for (t = 0; t < NUM_TAGS; t = t + 1) begin : g_idle
      assign wr_idle_tags[t] = (outst_q[t] == {CNT_W{1'b0}});
    end
  endgenerate

  assign wr_err_valid = mp_mrg_bvalid && mp_mrg_bresp[1];
  assign wr_err_tag   = btag_head;

endmodule
