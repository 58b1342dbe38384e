// Merge and write-back unit.
module hh_mrg #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    seq_mrg_rec_valid,
    mrg_rec_pop,
    seq_mrg_rec,
    out_rd_valid,
    mrg_rd_ready,
    out_rd_kind,
    out_rd_tag,
    out_rd_row,
    out_rd_slice,
    out_rd_last,
    out_rd_data,
    out_rd_s,
    out_rd_lnw,
    out_rd_empty,
    out_rd_poison,
    mrg_m_arvalid,
    mp_mrg_arready,
    mrg_m_araddr,
    mrg_m_arlen,
    mp_mrg_rvalid,
    mp_mrg_rdata,
    mp_mrg_rresp,
    mp_mrg_rlast,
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
    mrg_done_valid,
    cmd_done_ready,
    mrg_done_tag,
    mrg_done_nonfinite,
    mrg_fault_valid,
    mrg_fault_tag,
    mrg_fault_code
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;

  // PASS RECORD
  input seq_mrg_rec_valid;
  output mrg_rec_pop;
  input [REC_W-1:0] seq_mrg_rec;

  // STATE READ-OUT
  input out_rd_valid;
  output mrg_rd_ready;
  input [KIND_W-1:0] out_rd_kind;
  input [TAG_W-1:0] out_rd_tag;
  input [ROW_W-1:0] out_rd_row;
  input [SLICE_W-1:0] out_rd_slice;
  /* verilator lint_off UNUSEDSIGNAL */
  // A row is complete at its last slice, so the end of the read-out is not needed.
  input out_rd_last;
  /* verilator lint_on UNUSEDSIGNAL */
  input [RD_LANES*FP32_W-1:0] out_rd_data;
  input [FP32_W-1:0] out_rd_s;
  input [FP32_W-1:0] out_rd_lnw;
  input out_rd_empty;
  input out_rd_poison;

  // M PORT
  output mrg_m_arvalid;
  input mp_mrg_arready;
  output [ADDR_W-1:0] mrg_m_araddr;
  output [AXI_LEN_W-1:0] mrg_m_arlen;
  input mp_mrg_rvalid;
  input [M_DATA_W-1:0] mp_mrg_rdata;
  input [1:0] mp_mrg_rresp;
  input mp_mrg_rlast;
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
  input [1:0] mp_mrg_bresp;

  // JOB DONE AND FAULTS
  output mrg_done_valid;
  input cmd_done_ready;
  output [TAG_W-1:0] mrg_done_tag;
  output mrg_done_nonfinite;
  output mrg_fault_valid;
  output [TAG_W-1:0] mrg_fault_tag;
  output [CODE_W-1:0] mrg_fault_code;

  localparam [FP32_W-1:0] FP32_QNAN = 32'h7FC0_0000;
  localparam BANKS = 4;
  localparam BUF_DEPTH = 64;  // eight rows of eight beats per bank
  localparam BUF_ADDR_W = 6;
  localparam WQ_W = 1 + JOB_TYPE_W + HD_W + NUM_ROWS + TAG_W + ADDR_W;
  localparam WQ_DEPTH = 4;

  genvar b;
  integer i;

  // CURRENT PASS
  wire rd_beat = out_rd_valid && mrg_rd_ready;
  wire rd_start = out_rd_valid && (out_rd_kind == KIND_START);
  wire rd_end = out_rd_valid && (out_rd_kind == KIND_END);
  wire rd_job_end = out_rd_valid && (out_rd_kind == KIND_JOB_END);

  reg [JOB_TYPE_W-1:0] pass_type_q;
  reg [HD_W-1:0] pass_hd_q;
  reg [NUM_ROWS-1:0] pass_rows_q;
  reg [TAG_W-1:0] pass_tag_q;

  wire [JOB_TYPE_W-1:0] rec_type = seq_mrg_rec[R_TYPE_LSB+:JOB_TYPE_W];
  wire [HD_W-1:0] rec_hd = seq_mrg_rec[R_HD_LSB+:HD_W];
  wire [NUM_ROWS-1:0] rec_rows = seq_mrg_rec[R_ROWS_LSB+:NUM_ROWS];
  wire [ADDR_W-1:0] rec_oaddr = seq_mrg_rec[R_OADDR_LSB+:ADDR_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_type_q <= JOB_DECODE;
      pass_hd_q   <= HD_128;
      pass_rows_q <= {NUM_ROWS{1'b0}};
      pass_tag_q  <= {TAG_W{1'b0}};
    end else if (rd_beat && rd_start) begin
      pass_type_q <= rec_type;
      pass_hd_q   <= rec_hd;
      pass_rows_q <= rec_rows;
      pass_tag_q  <= out_rd_tag;
    end
  end

  wire pass_merge = (pass_type_q == JOB_MERGE);
  wire pass_fp32 = (pass_type_q == JOB_PARTITION);

  // WRITER QUEUE
  wire wq_push;
  wire wq_ready;
  wire wq_valid;
  wire wq_pop;
  wire [WQ_W-1:0] wq_in;
  wire [WQ_W-1:0] wq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Bound checker only
  wire [$clog2(WQ_DEPTH+1)-1:0] wq_count;
  wire [$clog2(NUM_TAGS+1)-1:0] dq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign wq_in = rd_job_end ? {1'b1, JOB_DECODE, HD_128, {NUM_ROWS{1'b0}}, out_rd_tag,
                               {ADDR_W{1'b0}}} :
                 {1'b0, rec_type, rec_hd, rec_rows, out_rd_tag, rec_oaddr};

  hh_fifo #(
      .WIDTH(WQ_W),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_push),
      .in_ready (wq_ready),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  // ROW SLOTS
  reg [NUM_ROWS-1:0] slot_full_q;
  reg [NUM_ROWS-1:0] slot_skip_q;
  reg [NUM_ROWS*FP32_W-1:0] slot_s_q;
  reg [NUM_ROWS*FP32_W-1:0] slot_lnw_q;
  reg [NUM_ROWS-1:0] slot_empty_q;
  reg [NUM_ROWS-1:0] slot_poison_q;

  wire in_slot_set;
  wire in_slot_skip;
  wire join_slot_set;
  wire [ROW_W-1:0] join_slot_row;
  wire join_slot_skip;
  wire wr_slot_free;
  wire [ROW_W-1:0] wr_slot_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q   <= {NUM_ROWS{1'b0}};
      slot_skip_q   <= {NUM_ROWS{1'b0}};
      slot_empty_q  <= {NUM_ROWS{1'b0}};
      slot_poison_q <= {NUM_ROWS{1'b0}};
    end else begin
      for (i = 0; i < NUM_ROWS; i = i + 1) begin
        if (wr_slot_free && (wr_slot_row == i[ROW_W-1:0])) begin
          slot_full_q[i] <= 1'b0;
        end else if (in_slot_set && (out_rd_row == i[ROW_W-1:0])) begin
          slot_full_q[i]   <= 1'b1;
          slot_skip_q[i]   <= in_slot_skip;
          slot_empty_q[i]  <= out_rd_empty;
          slot_poison_q[i] <= out_rd_poison;
        end else if (join_slot_set && (join_slot_row == i[ROW_W-1:0])) begin
          slot_full_q[i]   <= 1'b1;
          slot_skip_q[i]   <= join_slot_skip;
          slot_empty_q[i]  <= 1'b0;
          slot_poison_q[i] <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < NUM_ROWS; i = i + 1) begin
      if (in_slot_set && (out_rd_row == i[ROW_W-1:0])) begin
        slot_s_q[i*FP32_W+:FP32_W]   <= out_rd_s;
        slot_lnw_q[i*FP32_W+:FP32_W] <= out_rd_lnw;
      end
    end
  end

  // READ-OUT INTAKE
  wire join_busy;
  wire row_active = pass_rows_q[out_rd_row];
  wire row_kept = rd_end && !pass_merge && row_active;
  wire row_room = !slot_full_q[out_rd_row];
  wire [BANKS-1:0] in_banks = pass_fp32 ? {BANKS{1'b1}} : (out_rd_slice[0] ? 4'b1100 : 4'b0011);
  wire [BUF_ADDR_W-1:0] in_addr = pass_fp32 ? {out_rd_row, out_rd_slice} :
                                  {out_rd_row, 1'b0, out_rd_slice[SLICE_W-1:1]};

  wire [RD_LANES*BF16_W-1:0] in_bf16;
  wire [RD_LANES*BF16_W-1:0] in_bf16_row = out_rd_poison ? {RD_LANES{BF16_CANON_NAN}} :
                                           out_rd_empty ? {RD_LANES * BF16_W{1'b0}} : in_bf16;

  generate
    for (b = 0; b < RD_LANES; b = b + 1) begin : g_bf16
      hh_mrg_bf16 u_bf16 (
          .value  (out_rd_data[b*FP32_W+:FP32_W]),
          .rounded(in_bf16[b*BF16_W+:BF16_W])
      );
    end
  endgenerate

  // Partial states of poisoned rows hold NaN words and those of empty rows zeros.
  wire [RD_LANES*FP32_W-1:0] in_fp32_row = out_rd_poison ? {RD_LANES{FP32_QNAN}} :
                                           out_rd_empty ? {RD_LANES * FP32_W{1'b0}} : out_rd_data;
  wire [BANKS*M_DATA_W-1:0] in_data = pass_fp32 ? in_fp32_row : {in_bf16_row, in_bf16_row};

  assign mrg_rd_ready = rd_start ? (wq_ready && seq_mrg_rec_valid && !join_busy) :
                        rd_job_end ? (wq_ready && !join_busy) :
                        row_kept ? row_room : 1'b1;
  assign mrg_rec_pop = rd_beat && rd_start;
  assign wq_push = rd_beat && (rd_start || rd_job_end);

  wire [SLICE_W-1:0] slice_last = (pass_hd_q == HD_64) ? 3'd1 : (pass_hd_q == HD_256) ? 3'd7 : 3'd3;
  wire row_last_beat = (out_rd_slice == slice_last);
  wire in_write = rd_beat && row_kept;

  // The intake wins a bank over the writer's read, because the read-out sits on the
  // critical path of every pass switch. The writer catches up between read-outs.
  wire [BANKS-1:0] in_write_banks = in_write ? in_banks : {BANKS{1'b0}};

  assign in_slot_set  = in_write && row_last_beat;
  assign in_slot_skip = cmd_abort[pass_tag_q];

  // ROW BUFFER
  wire [BANKS-1:0] join_banks;
  wire [BUF_ADDR_W-1:0] join_addr;
  wire [BANKS*M_DATA_W-1:0] join_data;
  wire [BANKS-1:0] wr_rd_bank;
  wire [BUF_ADDR_W-1:0] wr_rd_addr;
  wire [BANKS*M_DATA_W-1:0] buf_rdata;

  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      wire bank_read = wr_rd_bank[b];
      wire bank_in = in_write && in_banks[b];
      wire bank_join = join_banks[b];
      wire bank_we = !bank_read && (bank_in || bank_join);
      wire [BUF_ADDR_W-1:0] bank_addr = bank_read ? wr_rd_addr : bank_join ? join_addr : in_addr;
      wire [M_DATA_W-1:0] bank_wdata = bank_join ? join_data[b*M_DATA_W+:M_DATA_W] :
                                       in_data[b*M_DATA_W+:M_DATA_W];

      hh_ram_sp #(
          .DEPTH(BUF_DEPTH),
          .WIDTH(M_DATA_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_read || bank_we),
          .we   (bank_we),
          .addr (bank_addr),
          .wdata(bank_wdata),
          .rdata(buf_rdata[b*M_DATA_W+:M_DATA_W])
      );
    end
  endgenerate

  // WRITER
  wire wr_job_end_valid;
  wire done_q_ready;
  wire [TAG_W-1:0] wr_job_end_tag;
  wire [NUM_TAGS-1:0] wr_idle_tags;
  wire wr_err_valid;
  wire [TAG_W-1:0] wr_err_tag;

  hh_mrg_wr #(
      .NUM_ROWS(NUM_ROWS)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_abort       (cmd_abort),
      .wq_valid        (wq_valid),
      .wq_job_end      (wq_head[WQ_W-1]),
      .wq_type         (wq_head[WQ_W-2-:JOB_TYPE_W]),
      .wq_hd           (wq_head[WQ_W-2-JOB_TYPE_W-:HD_W]),
      .wq_rows         (wq_head[ADDR_W+TAG_W+:NUM_ROWS]),
      .wq_tag          (wq_head[ADDR_W+:TAG_W]),
      .wq_oaddr        (wq_head[0+:ADDR_W]),
      .wq_pop          (wq_pop),
      .slot_full       (slot_full_q),
      .slot_skip       (slot_skip_q),
      .slot_s          (slot_s_q),
      .slot_lnw        (slot_lnw_q),
      .slot_empty      (slot_empty_q),
      .slot_poison     (slot_poison_q),
      .wr_slot_free    (wr_slot_free),
      .wr_slot_row     (wr_slot_row),
      .in_write_banks  (in_write_banks),
      .wr_rd_bank      (wr_rd_bank),
      .wr_rd_addr      (wr_rd_addr),
      .buf_rdata       (buf_rdata),
      .mrg_m_awvalid   (mrg_m_awvalid),
      .mp_mrg_awready  (mp_mrg_awready),
      .mrg_m_awaddr    (mrg_m_awaddr),
      .mrg_m_awlen     (mrg_m_awlen),
      .mrg_m_wvalid    (mrg_m_wvalid),
      .mp_mrg_wready   (mp_mrg_wready),
      .mrg_m_wdata     (mrg_m_wdata),
      .mrg_m_wstrb     (mrg_m_wstrb),
      .mrg_m_wlast     (mrg_m_wlast),
      .mp_mrg_bvalid   (mp_mrg_bvalid),
      .mp_mrg_bresp    (mp_mrg_bresp),
      .wr_job_end_valid(wr_job_end_valid),
      .done_q_ready    (done_q_ready),
      .wr_job_end_tag  (wr_job_end_tag),
      .wr_idle_tags    (wr_idle_tags),
      .wr_err_valid    (wr_err_valid),
      .wr_err_tag      (wr_err_tag)
  );

  // MERGE JOBS
  wire join_start = rd_beat && rd_start && (rec_type == JOB_MERGE);
  wire [NUM_TAGS-1:0] join_idle_tags;
  wire join_err_valid;
  wire [TAG_W-1:0] join_err_tag;
  wire join_nf_valid;
  wire [TAG_W-1:0] join_nf_tag;

  hh_mrg_join #(
      .NUM_ROWS(NUM_ROWS)
  ) u_join (
      .clk           (clk),
      .rst_n         (rst_n),
      .cmd_abort     (cmd_abort),
      .join_start    (join_start),
      .seq_mrg_rec   (seq_mrg_rec),
      .join_busy     (join_busy),
      .slot_full     (slot_full_q),
      .join_slot_set (join_slot_set),
      .join_slot_row (join_slot_row),
      .join_slot_skip(join_slot_skip),
      .join_banks    (join_banks),
      .join_addr     (join_addr),
      .join_data     (join_data),
      .wr_rd_bank    (wr_rd_bank),
      .mrg_m_arvalid (mrg_m_arvalid),
      .mp_mrg_arready(mp_mrg_arready),
      .mrg_m_araddr  (mrg_m_araddr),
      .mrg_m_arlen   (mrg_m_arlen),
      .mp_mrg_rvalid (mp_mrg_rvalid),
      .mp_mrg_rdata  (mp_mrg_rdata),
      .mp_mrg_rresp  (mp_mrg_rresp),
      .mp_mrg_rlast  (mp_mrg_rlast),
      .join_idle_tags(join_idle_tags),
      .join_err_valid(join_err_valid),
      .join_err_tag  (join_err_tag),
      .join_nf_valid (join_nf_valid),
      .join_nf_tag   (join_nf_tag)
  );

  // NON-FINITE ROWS PER JOB
  reg [NUM_TAGS-1:0] nonfinite_q;
  wire done_take;
  wire done_pop;
  reg done_valid_q;
  reg [TAG_W-1:0] done_tag_q;
  reg done_nonfinite_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nonfinite_q <= {NUM_TAGS{1'b0}};
    end else begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (done_take && (done_tag_q == i[TAG_W-1:0])) begin
          nonfinite_q[i] <= 1'b0;
        end else if ((in_slot_set && out_rd_poison && (pass_tag_q == i[TAG_W-1:0])) ||
                     (join_nf_valid && (join_nf_tag == i[TAG_W-1:0]))) begin
          nonfinite_q[i] <= 1'b1;
        end
      end
    end
  end

  // FAULT REPORTS
  // A job reports one fault, and a waiting read error goes before a write error.
  reg [NUM_TAGS-1:0] fault_rd_q;
  reg [NUM_TAGS-1:0] fault_wr_q;
  reg [NUM_TAGS-1:0] fault_sent_q;
  reg fault_valid_q;
  reg [TAG_W-1:0] fault_tag_q;
  reg [CODE_W-1:0] fault_code_q;
  reg [TAG_W-1:0] fault_pick;
  reg fault_pick_rd;
  reg fault_any;

  always @(*) begin
    fault_pick    = {TAG_W{1'b0}};
    fault_pick_rd = 1'b0;
    fault_any     = 1'b0;
    for (i = NUM_TAGS - 1; i >= 0; i = i - 1) begin
      if (fault_rd_q[i] || fault_wr_q[i]) begin
        fault_pick    = i[TAG_W-1:0];
        fault_pick_rd = fault_rd_q[i];
        fault_any     = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_rd_q    <= {NUM_TAGS{1'b0}};
      fault_wr_q    <= {NUM_TAGS{1'b0}};
      fault_sent_q  <= {NUM_TAGS{1'b0}};
      fault_valid_q <= 1'b0;
      fault_tag_q   <= {TAG_W{1'b0}};
      fault_code_q  <= ERR_NONE;
    end else begin
      fault_valid_q <= fault_any;
      if (fault_any) begin
        fault_tag_q  <= fault_pick;
        fault_code_q <= fault_pick_rd ? ERR_PS_READ : ERR_OUT_WRITE;
      end
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        if (fault_any && (fault_pick == i[TAG_W-1:0])) begin
          fault_rd_q[i]   <= 1'b0;
          fault_wr_q[i]   <= 1'b0;
          fault_sent_q[i] <= 1'b1;
        end else begin
          if (join_err_valid && (join_err_tag == i[TAG_W-1:0]) && !fault_sent_q[i]) begin
            fault_rd_q[i] <= 1'b1;
          end
          if (wr_err_valid && (wr_err_tag == i[TAG_W-1:0]) && !fault_sent_q[i]) begin
            fault_wr_q[i] <= 1'b1;
          end
        end
        if (done_take && (done_tag_q == i[TAG_W-1:0])) begin
          fault_sent_q[i] <= 1'b0;
        end
      end
    end
  end

  assign mrg_fault_valid = fault_valid_q;
  assign mrg_fault_tag   = fault_tag_q;
  assign mrg_fault_code  = fault_code_q;

  // JOB DONE
  // A job is done once its job end has passed the writer, every read and write of
  // its tag is answered and its fault is reported.
  wire dq_valid;
  wire [TAG_W-1:0] dq_tag;

  hh_fifo #(
      .WIDTH(TAG_W),
      .DEPTH(NUM_TAGS)
  ) u_dq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wr_job_end_valid),
      .in_ready (done_q_ready),
      .in_data  (wr_job_end_tag),
      .out_valid(dq_valid),
      .out_ready(done_pop),
      .out_data (dq_tag),
      .count    (dq_count)
  );

  wire dq_settled = wr_idle_tags[dq_tag] && join_idle_tags[dq_tag] && !fault_rd_q[dq_tag] &&
                    !fault_wr_q[dq_tag] && !(fault_valid_q && (fault_tag_q == dq_tag));
  assign done_pop  = dq_valid && dq_settled && (!done_valid_q || done_take);
  assign done_take = done_valid_q && cmd_done_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q     <= 1'b0;
      done_tag_q       <= {TAG_W{1'b0}};
      done_nonfinite_q <= 1'b0;
    end else if (done_pop) begin
      done_valid_q     <= 1'b1;
      done_tag_q       <= dq_tag;
      done_nonfinite_q <= nonfinite_q[dq_tag];
    end else if (done_take) begin
      done_valid_q <= 1'b0;
    end
  end

  assign mrg_done_valid     = done_valid_q;
  assign mrg_done_tag       = done_tag_q;
  assign mrg_done_nonfinite = done_nonfinite_q;

endmodule
