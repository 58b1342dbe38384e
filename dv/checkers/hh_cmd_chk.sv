// Bound checker of the hh_cmd handshakes, port modes, tag order, faults, ring bounds and parse.
module hh_cmd_chk #(
    parameter NUM_ROWS = 8,
    parameter JOB_BITS = 1  // JOB_W of the bound unit
) (
    input logic clk,
    input logic rst_n,

    input logic axl_awvalid,
    input logic axl_awready,
    input logic axl_wvalid,
    input logic axl_wready,
    input logic axl_bvalid,
    input logic axl_bready,
    input logic [1:0] axl_bresp,
    input logic axl_arvalid,
    input logic axl_arready,
    input logic axl_rvalid,
    input logic axl_rready,
    input logic [31:0] axl_rdata,

    input logic [1:0] cmd_port_mode,
    input logic cmd_m_arvalid,
    input logic mp_cmd_arready,
    input logic [47:0] cmd_m_araddr,
    input logic [7:0] cmd_m_arlen,
    input logic mp_cmd_rvalid,
    input logic mp_cmd_rlast,
    input logic cmd_m_awvalid,
    input logic mp_cmd_awready,
    input logic [47:0] cmd_m_awaddr,
    input logic cmd_m_wvalid,
    input logic mp_cmd_wready,
    input logic [255:0] cmd_m_wdata,
    input logic mp_cmd_bvalid,

    input logic cmd_job_valid,
    input logic seq_job_ready,
    input logic [3:0] cmd_abort,

    input logic bt_fault_valid,
    input logic [1:0] bt_fault_tag,
    input logic kvf_fault_valid,
    input logic [1:0] kvf_fault_tag,
    input logic deq_fault_valid,
    input logic [1:0] deq_fault_tag,
    input logic [7:0] deq_fault_code,
    input logic mrg_fault_valid,
    input logic [1:0] mrg_fault_tag,
    input logic mrg_done_valid,
    input logic cmd_done_ready,
    input logic [1:0] mrg_done_tag,

    input logic [3:0] jobs_busy,
    input logic [3:0] jobs_done,
    input logic [1:0] jobs_oldest,
    input logic cmpl_retire,
    input logic [15:0] cmpl_prod,
    input logic [15:0] regs_cring_cons,
    input logic [3:0] regs_cring_size,
    input logic [15:0] fetch_tail,
    input logic [15:0] regs_dring_head,
    input logic [3:0] regs_dring_size,
    input logic sts_idle,
    input logic regs_quiesce,
    input logic irq,
    input logic [3:0] cmpl_irq_set,
    input logic [3:0] irq_status,
    input logic [3:0] irq_enable,
    input logic irq_clear,
    input logic desc_push,
    input logic desc_room,
    input logic [2:0] desc_count,
    input logic [47:0] regs_dring_base,
    input logic [47:0] regs_cring_base,
    input logic regs_enable,
    input logic [47:0] regs_mask_base,
    input logic [47:0] regs_rope_base,
    input logic [47:0] regs_logit_base,
    input logic [31:0] regs_page_stride,
    input logic [31:0] regs_scale_stride,
    input logic dispatch,
    input logic [JOB_BITS-1:0] parse_job,
    input logic [7:0] parse_code,
    input logic [7:0] parse_subcode
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_stream.vh"

  if (JOB_BITS != JOB_W) begin : g_job_width
    $error("hh_cmd_chk: job record width differs from hh_stream.vh");
  end

  // NOTHING ACCEPTED IN RESET
  // Sampled on the clock while reset is held, so no disable here.
  a_lite_closed_in_reset :
  assert property (@(posedge clk) !rst_n |-> !axl_awready && !axl_wready && !axl_arready &&
                   !axl_bvalid && !axl_rvalid);
  a_mode_off_in_reset :
  assert property (@(posedge clk) !rst_n |-> cmd_port_mode == PORT_OFF);
  a_m_idle_in_reset :
  assert property (@(posedge clk) !rst_n |-> !cmd_m_arvalid && !cmd_m_awvalid && !cmd_m_wvalid &&
                   !cmd_job_valid);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REGISTER PORT READIES
  // A transfer is seen a cycle late, so no READY is high in two cycles in a
  // row, and none is high while its response or holding register is full.
  a_awready_pulse :
  assert property (axl_awready |=> !axl_awready);
  a_wready_pulse :
  assert property (axl_wready |=> !axl_wready);
  a_arready_pulse :
  assert property (axl_arready |=> !axl_arready);
  a_arready_room :
  assert property (axl_rvalid |-> !axl_arready);

  // REGISTER PORT RESPONSES HELD
  a_b_hold :
  assert property (axl_bvalid && !axl_bready |=> axl_bvalid && $stable(axl_bresp));
  a_r_hold :
  assert property (axl_rvalid && !axl_rready |=> axl_rvalid && $stable(axl_rdata));

  // PORT MODES
  a_mode_legal :
  assert property (cmd_port_mode != 2'd3);
  a_mode_forward :
  assert property (cmd_port_mode == PORT_LIVE |=> cmd_port_mode == PORT_LIVE);
  a_mode_quiet_first :
  assert property ($rose(rst_n) |-> cmd_port_mode == PORT_QUIET);
  a_mode_on_out_of_reset :
  assert property (rst_n |-> cmd_port_mode != PORT_OFF);
  a_issue_live :
  assert property ($rose(cmd_m_arvalid) || $rose(cmd_m_awvalid) |-> cmd_port_mode == PORT_LIVE);

  // M PORT REQUESTS HELD
  a_ar_hold :
  assert property (cmd_m_arvalid && !mp_cmd_arready |=> cmd_m_arvalid && $stable(
      cmd_m_araddr
  ) && $stable(
      cmd_m_arlen
  ));
  a_aw_hold :
  assert property (cmd_m_awvalid && !mp_cmd_awready |=> cmd_m_awvalid && $stable(cmd_m_awaddr));
  a_w_hold :
  assert property (cmd_m_wvalid && !mp_cmd_wready |=> cmd_m_wvalid && $stable(cmd_m_wdata));
  a_ar_aligned :
  assert property (cmd_m_arvalid |-> cmd_m_araddr[5:0] == 6'd0 && cmd_m_arlen == 8'd1);
  a_aw_aligned :
  assert property (cmd_m_awvalid |-> cmd_m_awaddr[4:0] == 5'd0);

  // JOB HANDSHAKE
  a_job_hold :
  assert property (cmd_job_valid && !seq_job_ready |=> cmd_job_valid);

  // TAGS
  a_abort_busy :
  assert property ((cmd_abort & ~jobs_busy) == 4'd0);
  a_done_ready :
  assert property (cmd_done_ready);
  a_fault_bt_busy :
  assert property (bt_fault_valid |-> jobs_busy[bt_fault_tag]);
  a_fault_kvf_busy :
  assert property (kvf_fault_valid |-> jobs_busy[kvf_fault_tag]);
  a_fault_deq_busy :
  assert property (deq_fault_valid |-> jobs_busy[deq_fault_tag]);
  // hh_deq reports only errors of its M reads: queries, bitmaps, frequency and logit records.
  a_fault_deq_code :
  assert property (deq_fault_valid |-> deq_fault_code inside {ERR_Q_READ, ERR_MASK_READ,
                   ERR_ROPE_READ, ERR_LOGIT_READ});
  c_fault_deq_logit :
  cover property (deq_fault_valid && (deq_fault_code == ERR_LOGIT_READ));
  a_fault_mrg_busy :
  assert property (mrg_fault_valid |-> jobs_busy[mrg_fault_tag]);
  a_retire_oldest :
  assert property (cmpl_retire |-> jobs_busy[jobs_oldest] && jobs_done[jobs_oldest]);

  // Job-done reports come in tag allocation order.
  logic [1:0] done_expect;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_expect <= 2'd0;
    end else if (mrg_done_valid && cmd_done_ready) begin
      done_expect <= done_expect + 2'd1;
    end
  end

  a_done_order :
  assert property (mrg_done_valid |-> mrg_done_tag == done_expect);
  a_done_tag_busy :
  assert property (mrg_done_valid |-> jobs_busy[mrg_done_tag] && !jobs_done[mrg_done_tag]);

  // RINGS
  a_no_fetch_when_off :
  assert property ($rose(cmd_m_arvalid) |-> $past(regs_dring_size != 4'd0 && !regs_quiesce));

  // ONE COMPLETION PER DESCRIPTOR, IN ORDER
  // Descriptors are read from consecutive slots, and each completion entry
  // names the next descriptor index and goes to the next completion slot.
  logic [15:0] desc_next;
  logic [15:0] cmpl_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_next <= 16'd0;
      cmpl_next <= 16'd0;
    end else begin
      if (cmd_m_arvalid && mp_cmd_arready) desc_next <= desc_next + 16'd1;
      if (cmd_m_awvalid && mp_cmd_awready) cmpl_next <= cmpl_next + 16'd1;
    end
  end

  function automatic logic [15:0] slot(input logic [15:0] index, input logic [3:0] size);
    return index & ~(16'hFFFF << size);
  endfunction

  a_desc_slot :
  assert property (cmd_m_arvalid |-> cmd_m_araddr == regs_dring_base + 48'(slot(
      desc_next, regs_dring_size
  )) * 64);
  a_cmpl_slot :
  assert property (cmd_m_awvalid |-> cmd_m_awaddr == regs_cring_base + 48'(slot(
      cmpl_next, regs_cring_size
  )) * 32);
  a_cmpl_index :
  assert property (cmd_m_awvalid |-> cmd_m_wdata[63:48] == cmpl_next);
  a_cmpl_after_desc :
  assert property (cmd_m_awvalid |-> 16'(desc_next - cmpl_next) != 16'd0);

  // COMPLETION RING ROOM
  // A write response retires an issued entry whose slot was free under CRING_CONS
  // as it stood when the entry was issued, in the cycle before its AW first shows.
  // Software may write CONS anywhere while the entry is in flight, so its value at
  // the response says nothing.
  logic [15:0] cons_last;
  logic aw_held;
  logic [3:0] entry_open;  // issued and not answered, by index mod 4
  logic [15:0] entry_cons[4];  // CONS at the issue of that entry

  wire aw_issue = cmd_m_awvalid && !aw_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_last  <= '0;
      aw_held    <= 1'b0;
      entry_open <= '0;
    end else begin
      cons_last <= regs_cring_cons;
      aw_held   <= cmd_m_awvalid && !mp_cmd_awready;
      if (cmpl_retire) entry_open[cmpl_prod[1:0]] <= 1'b0;
      if (aw_issue) begin
        entry_open[cmpl_next[1:0]] <= 1'b1;
        entry_cons[cmpl_next[1:0]] <= cons_last;
      end
    end
  end

  a_cring_bound :
  assert property (cmpl_retire |->
                   regs_cring_size != 4'd0 && entry_open[cmpl_prod[1:0]] &&
                   ((cmpl_prod - entry_cons[cmpl_prod[1:0]]) >> regs_cring_size) == 16'd0);

  // INTERRUPTS
  // A cause raised in the cycle of its write-one-to-clear stays set.
  logic [3:0] raised;
  always_ff @(posedge clk) raised <= cmpl_irq_set;

  a_irq_raise :
  assert property ((irq_status & raised) == raised);
  // irq is a flop of its own and must equal the level of the two registers.
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));
  c_irq_raise_on_clear :
  cover property (cmpl_irq_set[0] && irq_clear);

  // DESCRIPTOR FIFO
  a_desc_room :
  assert property (desc_push |-> desc_room);
  a_desc_depth :
  assert property (desc_count <= 3'd4);

  // IDLE
  // Every descriptor taken yields one completion, so idle means the two indices meet.
  a_idle_drained :
  assert property (sts_idle |-> fetch_tail == cmpl_prod);

  // QUIESCE
  a_quiesce_no_fetch :
  assert property (regs_quiesce && !cmd_m_arvalid |=> !cmd_m_arvalid);

  // TREE-MASK TABLE BASE
  // MASK_BASE changes only by a write taken while idle and disabled, so it is
  // stable under every job in flight.
  a_mask_base_idle_only :
  assert property (regs_mask_base != $past(regs_mask_base) |->
                   $past(sts_idle) && $past(!regs_enable));

  // FREQUENCY TABLE BASE
  a_rope_base_idle_only :
  assert property (regs_rope_base != $past(regs_rope_base) |->
                   $past(sts_idle) && $past(!regs_enable));

  // LOGIT TABLE BASE
  a_logit_base_idle_only :
  assert property (regs_logit_base != $past(regs_logit_base) |->
                   $past(sts_idle) && $past(!regs_enable));
  a_logit_base_aligned :
  assert property (regs_logit_base[LOGIT_REC_LOG2-1:0] == '0);

  // PARSED JOBS
  localparam [RMODE_W-1:0] RMODE_RESERVED = 2'd3;
  localparam [RDIM_W-1:0] RDIM_RESERVED = 2'd3;
  localparam [ADDR_W:0] ROPE_REC_BYTES = 1 << ROPE_REC_LOG2;

  wire [TSIZE_W-1:0] job_tsize = parse_job[J_TSIZE_LSB+:TSIZE_W];
  wire [JOB_TYPE_W-1:0] job_type = parse_job[J_TYPE_LSB+:JOB_TYPE_W];
  wire [ADDR_W:0] job_mrec = {1'b0, parse_job[J_MADDR_LSB+:ADDR_W]} - {1'b0, regs_mask_base};
  wire [RMODE_W-1:0] job_rmode = parse_job[J_RMODE_LSB+:RMODE_W];
  wire [RDIM_W-1:0] job_rdim = parse_job[J_RDIM_LSB+:RDIM_W];
  wire [ADDR_W-1:0] job_raddr = parse_job[J_RADDR_LSB+:ADDR_W];
  wire [ADDR_W:0] job_rrec = {1'b0, job_raddr} - {1'b0, regs_rope_base};

  a_reject_has_code :
  assert property (dispatch |-> parse_job[J_REJECT_BIT] == (parse_code != ERR_NONE));
  a_subcode_malformed :
  assert property (dispatch |-> (parse_subcode != MAL_NONE) == (parse_code == ERR_DESC_MALFORMED));
  a_subcode_known :
  assert property (dispatch |-> parse_subcode <= MAL_LOGIT_RANGE);
  a_tree_job_type :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_tsize != '0) |->
                   ((job_type == JOB_PREFILL) || (job_type == JOB_PARTITION)) &&
                   (job_tsize <= TSIZE_W'(TREE_MAX)));
  a_tree_job_record :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_tsize != '0) |->
                   !job_mrec[ADDR_W] && (job_mrec[MASK_REC_LOG2-1:0] == '0) &&
                   (job_mrec[ADDR_W-1:MASK_REC_LOG2] < (1 << D_TINDEX_W)));
  a_merge_job_qpos :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_type == JOB_MERGE) |->
                   parse_job[J_QPOS_LSB+:POS_W] == '0);
  a_last_job_qpos :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_tsize == '0) &&
                   ((job_type == JOB_DECODE) || (job_type == JOB_PARTITION)) |->
                   parse_job[J_QPOS_LSB+:POS_W] == ((parse_job[J_LEN_LSB+:POS_W] == '0) ?
                   '0 : parse_job[J_LEN_LSB+:POS_W] - 1'b1));
  a_plain_job_record :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_tsize == '0) |->
                   parse_job[J_MADDR_LSB+:ADDR_W] == '0);

  // A RoPE job is a decode, prefill or partition job with a defined mode and
  // width, and its frequency record lies whole below 2^48.
  a_rope_job_type :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_rmode != RMODE_NONE) |->
                   (job_type != JOB_MERGE) && (job_rmode != RMODE_RESERVED) &&
                   (job_rdim != RDIM_RESERVED));
  a_rope_job_record :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_rmode != RMODE_NONE) |->
                   !job_rrec[ADDR_W] && (job_rrec[ROPE_REC_LOG2-1:0] == '0) &&
                   (job_rrec[ADDR_W-1:ROPE_REC_LOG2] < (1 << D_ROPE_INDEX_W)) &&
                   ({1'b0, job_raddr} + ROPE_REC_BYTES <= {1'b1, {ADDR_W{1'b0}}}));
  a_plain_job_rope :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && (job_rmode == RMODE_NONE) |->
                   (job_rdim == RDIM_FULL) && (job_raddr == '0));
  c_rope_dispatch :
  cover property (dispatch && !parse_job[J_REJECT_BIT] && (job_rmode == RMODE_HALF));
  c_rope_tree_dispatch :
  cover property (dispatch && !parse_job[J_REJECT_BIT] && (job_rmode != RMODE_NONE) &&
                  (job_tsize != '0));
  c_rope_rejected :
  cover property (dispatch && (parse_subcode >= MAL_ROPE_MODE));

  // A logit job is a decode, prefill or partition job whose 4 KB record lies
  // whole below 2^48. Every other job carries no logit field.
  localparam [ADDR_W:0] LOGIT_REC_BYTES = 1 << LOGIT_REC_LOG2;

  wire job_softcap = parse_job[J_SOFTCAP_BIT];
  wire job_alibi = parse_job[J_ALIBI_BIT];
  wire job_logit = job_softcap || job_alibi;
  wire [ADDR_W-1:0] job_laddr = parse_job[J_LADDR_LSB+:ADDR_W];
  wire [ADDR_W:0] job_lrec = {1'b0, job_laddr} - {1'b0, regs_logit_base};

  a_logit_job_type :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && job_logit |->
                   (job_type == JOB_DECODE) || (job_type == JOB_PREFILL) ||
                   (job_type == JOB_PARTITION));
  a_logit_job_record :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && job_logit |->
                   !job_lrec[ADDR_W] && (job_lrec[LOGIT_REC_LOG2-1:0] == '0) &&
                   (job_lrec[ADDR_W-1:LOGIT_REC_LOG2] < (1 << D_LOGIT_INDEX_W)) &&
                   ({1'b0, job_laddr} + LOGIT_REC_BYTES <= {1'b1, {ADDR_W{1'b0}}}));
  a_plain_job_logit :
  assert property (dispatch && !parse_job[J_REJECT_BIT] && !job_logit |-> job_laddr == '0);
  a_merge_job_logit :
  assert property (dispatch && (job_type == JOB_MERGE) && !parse_job[J_REJECT_BIT] |->
                   !job_logit);
  c_logit_both_dispatch :
  cover property (dispatch && !parse_job[J_REJECT_BIT] && job_softcap && job_alibi);
  c_logit_tree_dispatch :
  cover property (dispatch && !parse_job[J_REJECT_BIT] && job_alibi && (job_tsize != '0));
  c_logit_job_rejected :
  cover property (dispatch && (parse_subcode == MAL_LOGIT_JOB));
  c_logit_range_rejected :
  cover property (dispatch && (parse_subcode == MAL_LOGIT_RANGE));

  // CACHE TYPES AND STRIDES
  // An accepted job meets checks 14 and 15 as the interface specification
  // states them, recomputed here in bytes.
  wire job_accepted = dispatch && !parse_job[J_REJECT_BIT];
  wire [DTYPE_W-1:0] job_dtype = parse_job[J_DTYPE_LSB+:DTYPE_W];
  wire [SMODE_W-1:0] job_smode = parse_job[J_SMODE_LSB+:SMODE_W];
  wire [BFMT_W-1:0] job_bfmt = parse_job[J_BFMT_LSB+:BFMT_W];
  wire job_fp4 = (job_type != JOB_MERGE) && (job_dtype == DTYPE_FP4);

  longint unsigned job_heads;
  longint unsigned job_tokens;
  longint unsigned job_dim;
  longint unsigned job_slice_bytes;
  longint unsigned job_scale_bytes;
  always_comb begin
    job_heads = longint'(parse_job[J_KVFIRST_LSB+:KVH_W]) +
        longint'(parse_job[J_KVHEADS_LSB+:J_KVHEADS_W]);
    job_tokens = job_heads * (longint'(16) << parse_job[J_PS_LSB+:PS_W]);
    job_dim = longint'(64) << parse_job[J_HD_LSB+:HD_W];
    case (job_dtype)
      DTYPE_BF16: job_slice_bytes = job_tokens * job_dim * 2;
      DTYPE_FP4:  job_slice_bytes = job_tokens * job_dim / 2;
      default:    job_slice_bytes = job_tokens * job_dim;
    endcase
    job_scale_bytes = job_fp4 ? job_tokens * job_dim / ((job_bfmt == BFMT_NV) ? 16 : 32) :
        job_tokens * 4;
  end

  a_fp4_job_modes :
  assert property (job_accepted && job_fp4 |->
                   ((job_bfmt == BFMT_MX) || (job_bfmt == BFMT_NV)) &&
                   ((job_smode == SMODE_NONE) || (job_smode == SMODE_HEAD)));
  a_plain_job_bfmt :
  assert property (job_accepted && !job_fp4 |-> job_bfmt == BFMT_MX);
  a_slice_stride :
  assert property (job_accepted && (job_type != JOB_MERGE) |->
                   job_slice_bytes <= longint'(regs_page_stride));
  a_scale_stride :
  assert property (job_accepted && (job_type != JOB_MERGE) &&
                   (job_fp4 || (job_smode == SMODE_TOKEN)) |->
                   job_scale_bytes <= longint'(regs_scale_stride));
  c_fp4_nv_dispatch :
  cover property (job_accepted && job_fp4 && (job_bfmt == BFMT_NV) && (job_smode == SMODE_HEAD));
  c_fp4_rejected_format :
  cover property (dispatch && (parse_subcode == MAL_DTYPE));

endmodule

bind hh_cmd hh_cmd_chk #(
    .NUM_ROWS(NUM_ROWS),
    .JOB_BITS(JOB_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .axl_awvalid    (axl_awvalid),
    .axl_awready    (axl_awready),
    .axl_wvalid     (axl_wvalid),
    .axl_wready     (axl_wready),
    .axl_bvalid     (axl_bvalid),
    .axl_bready     (axl_bready),
    .axl_bresp      (axl_bresp),
    .axl_arvalid    (axl_arvalid),
    .axl_arready    (axl_arready),
    .axl_rvalid     (axl_rvalid),
    .axl_rready     (axl_rready),
    .axl_rdata      (axl_rdata),
    .cmd_port_mode  (cmd_port_mode),
    .cmd_m_arvalid  (cmd_m_arvalid),
    .mp_cmd_arready (mp_cmd_arready),
    .cmd_m_araddr   (cmd_m_araddr),
    .cmd_m_arlen    (cmd_m_arlen),
    .mp_cmd_rvalid  (mp_cmd_rvalid),
    .mp_cmd_rlast   (mp_cmd_rlast),
    .cmd_m_awvalid  (cmd_m_awvalid),
    .mp_cmd_awready (mp_cmd_awready),
    .cmd_m_awaddr   (cmd_m_awaddr),
    .cmd_m_wvalid   (cmd_m_wvalid),
    .mp_cmd_wready  (mp_cmd_wready),
    .cmd_m_wdata    (cmd_m_wdata),
    .mp_cmd_bvalid  (mp_cmd_bvalid),
    .cmd_job_valid  (cmd_job_valid),
    .seq_job_ready  (seq_job_ready),
    .cmd_abort      (cmd_abort),
    .bt_fault_valid (bt_fault_valid),
    .bt_fault_tag   (bt_fault_tag),
    .kvf_fault_valid(kvf_fault_valid),
    .kvf_fault_tag  (kvf_fault_tag),
    .deq_fault_valid(deq_fault_valid),
    .deq_fault_tag  (deq_fault_tag),
    .deq_fault_code (deq_fault_code),
    .mrg_fault_valid(mrg_fault_valid),
    .mrg_fault_tag  (mrg_fault_tag),
    .mrg_done_valid (mrg_done_valid),
    .cmd_done_ready (cmd_done_ready),
    .mrg_done_tag   (mrg_done_tag),
    .jobs_busy      (jobs_busy),
    .jobs_done      (jobs_done),
    .jobs_oldest    (jobs_oldest),
    .cmpl_retire    (cmpl_retire),
    .cmpl_prod      (cmpl_prod),
    .regs_cring_cons(regs_cring_cons),
    .regs_cring_size(regs_cring_size),
    .fetch_tail     (fetch_tail),
    .regs_dring_head(regs_dring_head),
    .regs_dring_size(regs_dring_size),
    .sts_idle       (sts_idle),
    .regs_quiesce   (regs_quiesce),
    .irq            (irq),
    .cmpl_irq_set   (cmpl_irq_set),
    .irq_status     (u_regs.irq_status_q),
    .irq_enable     (u_regs.irq_enable_q),
    .irq_clear      (u_regs.irq_clear),
    .desc_push      (u_fetch.r_done),
    .desc_room      (u_fetch.fifo_in_ready),
    .desc_count     (u_fetch.fifo_count),
    .regs_dring_base(regs_dring_base),
    .regs_cring_base(regs_cring_base),
    .regs_enable    (regs_enable),
    .regs_mask_base (regs_mask_base),
    .regs_rope_base (regs_rope_base),
    .regs_logit_base(regs_logit_base),
    .regs_page_stride(cmd_page_stride),
    .regs_scale_stride(cmd_scale_stride),
    .dispatch       (u_jobs.dispatch),
    .parse_job      (parse_job),
    .parse_code     (parse_code),
    .parse_subcode  (parse_subcode)
);
