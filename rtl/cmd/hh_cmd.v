// Command unit with the registers, job tags and completion ring.
module hh_cmd #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,

    axl_awvalid,
    axl_awready,
    axl_awaddr,
    axl_wvalid,
    axl_wready,
    axl_wdata,
    axl_wstrb,
    axl_bvalid,
    axl_bready,
    axl_bresp,
    axl_arvalid,
    axl_arready,
    axl_araddr,
    axl_rvalid,
    axl_rready,
    axl_rdata,
    axl_rresp,
    irq,

    cmd_port_mode,

    cmd_m_arvalid,
    mp_cmd_arready,
    cmd_m_araddr,
    cmd_m_arlen,
    mp_cmd_rvalid,
    mp_cmd_rdata,
    mp_cmd_rresp,
    mp_cmd_rlast,
    cmd_m_awvalid,
    mp_cmd_awready,
    cmd_m_awaddr,
    cmd_m_awlen,
    cmd_m_wvalid,
    mp_cmd_wready,
    cmd_m_wdata,
    cmd_m_wstrb,
    cmd_m_wlast,
    mp_cmd_bvalid,
    mp_cmd_bresp,

    cmd_job_valid,
    seq_job_ready,
    cmd_job,
    cmd_abort,

    cmd_kpool_base,
    cmd_vpool_base,
    cmd_pool_pages,
    cmd_page_stride,
    cmd_kscale_base,
    cmd_vscale_base,
    cmd_scale_stride,

    bt_fault_valid,
    bt_fault_tag,
    bt_fault_code,
    kvf_fault_valid,
    kvf_fault_tag,
    kvf_fault_code,
    deq_fault_valid,
    deq_fault_tag,
    deq_fault_code,
    mrg_fault_valid,
    mrg_fault_tag,
    mrg_fault_code,

    mrg_done_valid,
    cmd_done_ready,
    mrg_done_tag,
    mrg_done_nonfinite,

    kvf_outst_k,
    kvf_outst_v,
    mp_outst_rd,
    mp_outst_wr
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"
  `include "hh_stream.vh"

  localparam RING_SIZE_W = 4;
  localparam JOBS_W = 3;
  localparam QUIET_W = 13;
  localparam [QUIET_W-1:0] QUIET_LAST = QUIET_CYCLES - 1;

  input clk;
  input rst_n;

  // REGISTER PORT
  input axl_awvalid;
  output axl_awready;
  input [AXL_ADDR_W-1:0] axl_awaddr;
  input axl_wvalid;
  output axl_wready;
  input [AXL_DATA_W-1:0] axl_wdata;
  // Whole-word writes only
  /* verilator lint_off UNUSEDSIGNAL */
  input [AXL_DATA_W/8-1:0] axl_wstrb;
  /* verilator lint_on UNUSEDSIGNAL */
  output axl_bvalid;
  input axl_bready;
  output [1:0] axl_bresp;
  input axl_arvalid;
  output axl_arready;
  input [AXL_ADDR_W-1:0] axl_araddr;
  output axl_rvalid;
  input axl_rready;
  output [AXL_DATA_W-1:0] axl_rdata;
  output [1:0] axl_rresp;
  output irq;

  output [1:0] cmd_port_mode;

  // M PORT
  output cmd_m_arvalid;
  input mp_cmd_arready;
  output [ADDR_W-1:0] cmd_m_araddr;
  output [AXI_LEN_W-1:0] cmd_m_arlen;
  input mp_cmd_rvalid;
  input [M_DATA_W-1:0] mp_cmd_rdata;
  input [1:0] mp_cmd_rresp;
  input mp_cmd_rlast;
  output cmd_m_awvalid;
  input mp_cmd_awready;
  output [ADDR_W-1:0] cmd_m_awaddr;
  output [AXI_LEN_W-1:0] cmd_m_awlen;
  output cmd_m_wvalid;
  input mp_cmd_wready;
  output [M_DATA_W-1:0] cmd_m_wdata;
  output [M_STRB_W-1:0] cmd_m_wstrb;
  output cmd_m_wlast;
  input mp_cmd_bvalid;
  input [1:0] mp_cmd_bresp;

  // JOBS
  output cmd_job_valid;
  input seq_job_ready;
  output [JOB_W-1:0] cmd_job;
  output [NUM_TAGS-1:0] cmd_abort;

  // POOL CONFIGURATION
  output [ADDR_W-1:0] cmd_kpool_base;
  output [ADDR_W-1:0] cmd_vpool_base;
  output [PAGE_W-1:0] cmd_pool_pages;
  output [31:0] cmd_page_stride;
  output [ADDR_W-1:0] cmd_kscale_base;
  output [ADDR_W-1:0] cmd_vscale_base;
  output [31:0] cmd_scale_stride;

  // FAULT REPORTS
  input bt_fault_valid;
  input [TAG_W-1:0] bt_fault_tag;
  input [CODE_W-1:0] bt_fault_code;
  input kvf_fault_valid;
  input [TAG_W-1:0] kvf_fault_tag;
  input [CODE_W-1:0] kvf_fault_code;
  input deq_fault_valid;
  input [TAG_W-1:0] deq_fault_tag;
  input [CODE_W-1:0] deq_fault_code;
  input mrg_fault_valid;
  input [TAG_W-1:0] mrg_fault_tag;
  input [CODE_W-1:0] mrg_fault_code;

  // JOB DONE
  input mrg_done_valid;
  output cmd_done_ready;
  input [TAG_W-1:0] mrg_done_tag;
  input mrg_done_nonfinite;

  // OUTSTANDING COUNTS
  input [5:0] kvf_outst_k;
  input [5:0] kvf_outst_v;
  input [15:0] mp_outst_rd;
  input [15:0] mp_outst_wr;

  // PORT MODES
  // The mode is gated by the synchronized reset itself so that the ports are quiet
  // from the first cycle out of reset.
  reg live_q;
  reg [QUIET_W-1:0] quiet_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q        <= 1'b0;
      quiet_count_q <= {QUIET_W{1'b0}};
    end else if (!live_q) begin
      quiet_count_q <= quiet_count_q + 1'b1;
      if (quiet_count_q == QUIET_LAST) begin
        live_q <= 1'b1;
      end
    end
  end

  assign cmd_port_mode = !rst_n ? PORT_OFF : (live_q ? PORT_LIVE : PORT_QUIET);
  wire live = live_q;

  // INTERNAL WIRES
  wire regs_enable;
  wire regs_quiesce;
  wire [ADDR_W-1:0] regs_dring_base;
  wire [RING_SIZE_W-1:0] regs_dring_size;
  wire [RING_IDX_W-1:0] regs_dring_head;
  wire [ADDR_W-1:0] regs_cring_base;
  wire [RING_SIZE_W-1:0] regs_cring_size;
  wire [RING_IDX_W-1:0] regs_cring_cons;
  wire [31:0] regs_wdog_limit;
  wire [ADDR_W-1:0] regs_mask_base;
  wire [ADDR_W-1:0] regs_rope_base;
  wire [ADDR_W-1:0] regs_logit_base;

  wire fetch_valid;
  wire parse_ready;
  wire [DESC_W-1:0] fetch_desc;
  wire fetch_rderr;
  wire [RING_IDX_W-1:0] fetch_index;
  wire [RING_IDX_W-1:0] fetch_tail;
  wire fetch_busy;

  wire parse_valid;
  wire jobs_ready;
  wire [JOB_W-1:0] parse_job;
  wire parse_fence;
  wire [CODE_W-1:0] parse_code;
  wire [SUBCODE_W-1:0] parse_subcode;
  wire [D_USER_TAG_W-1:0] parse_user_tag;
  wire [RING_IDX_W-1:0] parse_index;
  wire parse_busy;

  wire [NUM_TAGS-1:0] jobs_busy;
  wire [NUM_TAGS-1:0] jobs_done;
  wire [NUM_TAGS-1:0] jobs_nonfinite;
  wire [NUM_TAGS*CODE_W-1:0] jobs_code;
  wire [NUM_TAGS*SUBCODE_W-1:0] jobs_subcode;
  wire [NUM_TAGS*D_USER_TAG_W-1:0] jobs_user_tag;
  wire [NUM_TAGS*RING_IDX_W-1:0] jobs_index;
  wire [TAG_W-1:0] jobs_oldest;
  wire [JOBS_W-1:0] jobs_count;
  wire jobs_draining;

  wire cmpl_room;
  wire cmpl_retire;
  wire [RING_IDX_W-1:0] cmpl_prod;
  wire [IRQ_BITS-1:0] cmpl_irq_set;
  wire [RING_IDX_W-1:0] cmpl_cwerr_index;
  wire [31:0] cmpl_cwerr_word0;
  wire [31:0] cmpl_cwerr_word1;
  wire [31:0] cmpl_jobs_done;
  wire [31:0] cmpl_jobs_failed;

  // ENGINE STATUS
  wire ports_quiet = (kvf_outst_k == 6'd0) && (kvf_outst_v == 6'd0) &&
      (mp_outst_rd == 16'd0) && (mp_outst_wr == 16'd0);
  wire sts_idle = (jobs_busy == {NUM_TAGS{1'b0}}) && !fetch_busy && !parse_busy && ports_quiet;
  wire sts_quiet = !live_q;

  // REGISTERS
  hh_cmd_regs u_regs (
      .clk              (clk),
      .rst_n            (rst_n),
      .axl_awvalid      (axl_awvalid),
      .axl_awready      (axl_awready),
      .axl_awaddr       (axl_awaddr),
      .axl_wvalid       (axl_wvalid),
      .axl_wready       (axl_wready),
      .axl_wdata        (axl_wdata),
      .axl_bvalid       (axl_bvalid),
      .axl_bready       (axl_bready),
      .axl_bresp        (axl_bresp),
      .axl_arvalid      (axl_arvalid),
      .axl_arready      (axl_arready),
      .axl_araddr       (axl_araddr),
      .axl_rvalid       (axl_rvalid),
      .axl_rready       (axl_rready),
      .axl_rdata        (axl_rdata),
      .axl_rresp        (axl_rresp),
      .irq              (irq),
      .regs_enable      (regs_enable),
      .regs_quiesce     (regs_quiesce),
      .regs_dring_base  (regs_dring_base),
      .regs_dring_size  (regs_dring_size),
      .regs_dring_head  (regs_dring_head),
      .regs_cring_base  (regs_cring_base),
      .regs_cring_size  (regs_cring_size),
      .regs_cring_cons  (regs_cring_cons),
      .regs_kpool_base  (cmd_kpool_base),
      .regs_vpool_base  (cmd_vpool_base),
      .regs_pool_pages  (cmd_pool_pages),
      .regs_page_stride (cmd_page_stride),
      .regs_kscale_base (cmd_kscale_base),
      .regs_vscale_base (cmd_vscale_base),
      .regs_scale_stride(cmd_scale_stride),
      .regs_wdog_limit  (regs_wdog_limit),
      .regs_mask_base   (regs_mask_base),
      .regs_rope_base   (regs_rope_base),
      .regs_logit_base  (regs_logit_base),
      .sts_idle         (sts_idle),
      .sts_draining     (jobs_draining),
      .sts_quiet        (sts_quiet),
      .sts_jobs         (jobs_count),
      .fetch_tail       (fetch_tail),
      .cmpl_prod        (cmpl_prod),
      .cmpl_irq_set     (cmpl_irq_set),
      .cmpl_cwerr_index (cmpl_cwerr_index),
      .cmpl_cwerr_word0 (cmpl_cwerr_word0),
      .cmpl_cwerr_word1 (cmpl_cwerr_word1),
      .cmpl_jobs_done   (cmpl_jobs_done),
      .cmpl_jobs_failed (cmpl_jobs_failed),
      .kvf_outst_k      (kvf_outst_k),
      .kvf_outst_v      (kvf_outst_v),
      .mp_outst_rd      (mp_outst_rd),
      .mp_outst_wr      (mp_outst_wr)
  );

  // DESCRIPTOR FETCH
  hh_cmd_fetch u_fetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .regs_enable    (regs_enable),
      .regs_quiesce   (regs_quiesce),
      .regs_dring_base(regs_dring_base),
      .regs_dring_size(regs_dring_size),
      .regs_dring_head(regs_dring_head),
      .regs_cring_size(regs_cring_size),
      .cmd_m_arvalid  (cmd_m_arvalid),
      .mp_cmd_arready (mp_cmd_arready),
      .cmd_m_araddr   (cmd_m_araddr),
      .cmd_m_arlen    (cmd_m_arlen),
      .mp_cmd_rvalid  (mp_cmd_rvalid),
      .mp_cmd_rdata   (mp_cmd_rdata),
      .mp_cmd_rresp   (mp_cmd_rresp),
      .mp_cmd_rlast   (mp_cmd_rlast),
      .fetch_valid    (fetch_valid),
      .parse_ready    (parse_ready),
      .fetch_desc     (fetch_desc),
      .fetch_rderr    (fetch_rderr),
      .fetch_index    (fetch_index),
      .fetch_tail     (fetch_tail),
      .fetch_busy     (fetch_busy)
  );

  // PARSE
  hh_cmd_parse #(
      .NUM_ROWS(NUM_ROWS)
  ) u_parse (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_page_stride (cmd_page_stride),
      .regs_scale_stride(cmd_scale_stride),
      .regs_mask_base   (regs_mask_base),
      .regs_rope_base   (regs_rope_base),
      .regs_logit_base  (regs_logit_base),
      .fetch_valid      (fetch_valid),
      .parse_ready      (parse_ready),
      .fetch_desc       (fetch_desc),
      .fetch_rderr      (fetch_rderr),
      .fetch_index      (fetch_index),
      .parse_valid      (parse_valid),
      .jobs_ready       (jobs_ready),
      .parse_job        (parse_job),
      .parse_fence      (parse_fence),
      .parse_code       (parse_code),
      .parse_subcode    (parse_subcode),
      .parse_user_tag   (parse_user_tag),
      .parse_index      (parse_index),
      .parse_busy       (parse_busy)
  );

  // JOB TAGS
  hh_cmd_jobs #(
      .NUM_ROWS(NUM_ROWS)
  ) u_jobs (
      .clk               (clk),
      .rst_n             (rst_n),
      .parse_valid       (parse_valid),
      .jobs_ready        (jobs_ready),
      .parse_job         (parse_job),
      .parse_fence       (parse_fence),
      .parse_code        (parse_code),
      .parse_subcode     (parse_subcode),
      .parse_user_tag    (parse_user_tag),
      .parse_index       (parse_index),
      .cmd_job_valid     (cmd_job_valid),
      .seq_job_ready     (seq_job_ready),
      .cmd_job           (cmd_job),
      .cmd_abort         (cmd_abort),
      .bt_fault_valid    (bt_fault_valid),
      .bt_fault_tag      (bt_fault_tag),
      .bt_fault_code     (bt_fault_code),
      .kvf_fault_valid   (kvf_fault_valid),
      .kvf_fault_tag     (kvf_fault_tag),
      .kvf_fault_code    (kvf_fault_code),
      .deq_fault_valid   (deq_fault_valid),
      .deq_fault_tag     (deq_fault_tag),
      .deq_fault_code    (deq_fault_code),
      .mrg_fault_valid   (mrg_fault_valid),
      .mrg_fault_tag     (mrg_fault_tag),
      .mrg_fault_code    (mrg_fault_code),
      .mrg_done_valid    (mrg_done_valid),
      .cmd_done_ready    (cmd_done_ready),
      .mrg_done_tag      (mrg_done_tag),
      .mrg_done_nonfinite(mrg_done_nonfinite),
      .regs_wdog_limit   (regs_wdog_limit),
      .cmpl_room         (cmpl_room),
      .cmpl_retire       (cmpl_retire),
      .jobs_busy         (jobs_busy),
      .jobs_done         (jobs_done),
      .jobs_nonfinite    (jobs_nonfinite),
      .jobs_code         (jobs_code),
      .jobs_subcode      (jobs_subcode),
      .jobs_user_tag     (jobs_user_tag),
      .jobs_index        (jobs_index),
      .jobs_oldest       (jobs_oldest),
      .jobs_count        (jobs_count),
      .jobs_draining     (jobs_draining)
  );

  // COMPLETIONS
  hh_cmd_cmpl u_cmpl (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_cring_base (regs_cring_base),
      .regs_cring_size (regs_cring_size),
      .regs_cring_cons (regs_cring_cons),
      .jobs_busy       (jobs_busy),
      .jobs_done       (jobs_done),
      .jobs_nonfinite  (jobs_nonfinite),
      .jobs_code       (jobs_code),
      .jobs_subcode    (jobs_subcode),
      .jobs_user_tag   (jobs_user_tag),
      .jobs_index      (jobs_index),
      .jobs_oldest     (jobs_oldest),
      .cmd_m_awvalid   (cmd_m_awvalid),
      .mp_cmd_awready  (mp_cmd_awready),
      .cmd_m_awaddr    (cmd_m_awaddr),
      .cmd_m_awlen     (cmd_m_awlen),
      .cmd_m_wvalid    (cmd_m_wvalid),
      .mp_cmd_wready   (mp_cmd_wready),
      .cmd_m_wdata     (cmd_m_wdata),
      .cmd_m_wstrb     (cmd_m_wstrb),
      .cmd_m_wlast     (cmd_m_wlast),
      .mp_cmd_bvalid   (mp_cmd_bvalid),
      .mp_cmd_bresp    (mp_cmd_bresp),
      .cmpl_room       (cmpl_room),
      .cmpl_retire     (cmpl_retire),
      .cmpl_prod       (cmpl_prod),
      .cmpl_irq_set    (cmpl_irq_set),
      .cmpl_cwerr_index(cmpl_cwerr_index),
      .cmpl_cwerr_word0(cmpl_cwerr_word0),
      .cmpl_cwerr_word1(cmpl_cwerr_word1),
      .cmpl_jobs_done  (cmpl_jobs_done),
      .cmpl_jobs_failed(cmpl_jobs_failed)
  );

endmodule
