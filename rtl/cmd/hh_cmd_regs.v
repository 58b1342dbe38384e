// AXI4-Lite register block.
module hh_cmd_regs (
    clk,
    rst_n,

    axl_awvalid,
    axl_awready,
    axl_awaddr,
    axl_wvalid,
    axl_wready,
    axl_wdata,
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

    regs_enable,
    regs_quiesce,
    regs_dring_base,
    regs_dring_size,
    regs_dring_head,
    regs_cring_base,
    regs_cring_size,
    regs_cring_cons,
    regs_kpool_base,
    regs_vpool_base,
    regs_pool_pages,
    regs_page_stride,
    regs_kscale_base,
    regs_vscale_base,
    regs_scale_stride,
    regs_wdog_limit,
    regs_mask_base,
    regs_rope_base,
    regs_logit_base,

    sts_idle,
    sts_draining,
    sts_quiet,
    sts_jobs,
    fetch_tail,
    cmpl_prod,
    cmpl_irq_set,
    cmpl_cwerr_index,
    cmpl_cwerr_word0,
    cmpl_cwerr_word1,
    cmpl_jobs_done,
    cmpl_jobs_failed,
    kvf_outst_k,
    kvf_outst_v,
    mp_outst_rd,
    mp_outst_wr
);

  `include "hh_defs.vh"
  `include "hh_regs.vh"

  localparam RING_SIZE_W = 4;
  localparam JOBS_W = 3;
  localparam HI_W = ADDR_W - 32;

  input clk;
  input rst_n;

  // REGISTER PORT
  input axl_awvalid;
  output axl_awready;
  // Word-aligned registers
  /* verilator lint_off UNUSEDSIGNAL */
  input [AXL_ADDR_W-1:0] axl_awaddr;
  input [AXL_ADDR_W-1:0] axl_araddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input axl_wvalid;
  output axl_wready;
  input [AXL_DATA_W-1:0] axl_wdata;
  output axl_bvalid;
  input axl_bready;
  output [1:0] axl_bresp;
  input axl_arvalid;
  output axl_arready;
  output axl_rvalid;
  input axl_rready;
  output [AXL_DATA_W-1:0] axl_rdata;
  output [1:0] axl_rresp;
  output irq;

  // CONFIGURATION
  output regs_enable;
  output regs_quiesce;
  output [ADDR_W-1:0] regs_dring_base;
  output [RING_SIZE_W-1:0] regs_dring_size;
  output [RING_IDX_W-1:0] regs_dring_head;
  output [ADDR_W-1:0] regs_cring_base;
  output [RING_SIZE_W-1:0] regs_cring_size;
  output [RING_IDX_W-1:0] regs_cring_cons;
  output [ADDR_W-1:0] regs_kpool_base;
  output [ADDR_W-1:0] regs_vpool_base;
  output [PAGE_W-1:0] regs_pool_pages;
  output [31:0] regs_page_stride;
  output [ADDR_W-1:0] regs_kscale_base;
  output [ADDR_W-1:0] regs_vscale_base;
  output [31:0] regs_scale_stride;
  output [31:0] regs_wdog_limit;
  output [ADDR_W-1:0] regs_mask_base;
  output [ADDR_W-1:0] regs_rope_base;
  output [ADDR_W-1:0] regs_logit_base;

  // ENGINE STATE
  input sts_idle;
  input sts_draining;
  input sts_quiet;
  input [JOBS_W-1:0] sts_jobs;
  input [RING_IDX_W-1:0] fetch_tail;
  input [RING_IDX_W-1:0] cmpl_prod;
  input [IRQ_BITS-1:0] cmpl_irq_set;
  input [RING_IDX_W-1:0] cmpl_cwerr_index;
  input [31:0] cmpl_cwerr_word0;
  input [31:0] cmpl_cwerr_word1;
  input [31:0] cmpl_jobs_done;
  input [31:0] cmpl_jobs_failed;
  input [5:0] kvf_outst_k;
  input [5:0] kvf_outst_v;
  input [15:0] mp_outst_rd;
  input [15:0] mp_outst_wr;

  // STORAGE
  reg ctrl_enable_q;
  reg ctrl_quiesce_q;
  reg [IRQ_BITS-1:0] irq_status_q;
  reg [IRQ_BITS-1:0] irq_enable_q;
  reg [ADDR_W-1:6] dring_base_q;  // 64-byte aligned
  reg [RING_SIZE_W-1:0] dring_size_q;
  reg [RING_IDX_W-1:0] dring_head_q;
  reg [ADDR_W-1:5] cring_base_q;  // 32-byte aligned
  reg [RING_SIZE_W-1:0] cring_size_q;
  reg [RING_IDX_W-1:0] cring_cons_q;
  reg [ADDR_W-1:12] kpool_base_q;  // 4 KB aligned
  reg [ADDR_W-1:12] vpool_base_q;
  reg [PAGE_W-1:0] pool_pages_q;
  reg [31:12] page_stride_q;  // multiple of 4 KB
  reg [ADDR_W-1:12] kscale_base_q;
  reg [ADDR_W-1:12] vscale_base_q;
  reg [31:8] scale_stride_q;  // multiple of 256
  reg [31:0] wdog_limit_q;
  reg [ADDR_W-1:12] mask_base_q;  // 4 KB aligned
  reg [ADDR_W-1:12] rope_base_q;  // 4 KB aligned
  reg [ADDR_W-1:12] logit_base_q;  // 4 KB aligned
  reg quiesced_q;

  // PORT CAPTURE
  // Every request input lands in a register without an enable, and the
  // transfer is taken a cycle later from the captured VALID and a copy of the
  // READY that the host saw with it.
  reg cap_aw_valid_q;
  reg [AXL_ADDR_W-1:2] cap_aw_addr_q;  // word-aligned registers
  reg cap_w_valid_q;
  reg [AXL_DATA_W-1:0] cap_w_data_q;
  reg cap_ar_valid_q;
  reg [AXL_ADDR_W-1:2] cap_ar_addr_q;
  reg aw_ready_q;
  reg w_ready_q;
  reg ar_ready_q;
  reg aw_ready_s1;
  reg w_ready_s1;
  reg ar_ready_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_aw_valid_q <= 1'b0;
      cap_w_valid_q  <= 1'b0;
      cap_ar_valid_q <= 1'b0;
      aw_ready_s1    <= 1'b0;
      w_ready_s1     <= 1'b0;
      ar_ready_s1    <= 1'b0;
    end else begin
      cap_aw_valid_q <= axl_awvalid;
      cap_w_valid_q  <= axl_wvalid;
      cap_ar_valid_q <= axl_arvalid;
      aw_ready_s1    <= aw_ready_q;
      w_ready_s1     <= w_ready_q;
      ar_ready_s1    <= ar_ready_q;
    end
  end

  always @(posedge clk) begin
    cap_aw_addr_q <= axl_awaddr[AXL_ADDR_W-1:2];
    cap_w_data_q  <= axl_wdata;
    cap_ar_addr_q <= axl_araddr[AXL_ADDR_W-1:2];
  end

  wire aw_take = cap_aw_valid_q && aw_ready_s1;
  wire w_take = cap_w_valid_q && w_ready_s1;
  wire ar_take = cap_ar_valid_q && ar_ready_s1;

  assign axl_awready = aw_ready_q;
  assign axl_wready  = w_ready_q;
  assign axl_arready = ar_ready_q;

  // WRITE CHANNELS
  reg aw_have_q;
  reg [AXL_ADDR_W-1:0] aw_addr_q;
  reg w_have_q;
  reg [AXL_DATA_W-1:0] w_data_q;
  reg b_valid_q;
  reg [1:0] b_resp_q;

  wire write_fire = aw_have_q && w_have_q && !b_valid_q;
  wire aw_have_next = aw_take || (aw_have_q && !write_fire);
  wire w_have_next = w_take || (w_have_q && !write_fire);
  wire [AXL_DATA_W-1:0] wd = w_data_q;

  // Each READY is high for at most one cycle in two, because a transfer is
  // seen only a cycle after it happens. It stays low while its holding
  // register is or will be full.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_ready_q <= 1'b0;
      w_ready_q  <= 1'b0;
    end else begin
      aw_ready_q <= !aw_ready_q && !aw_have_next;
      w_ready_q  <= !w_ready_q && !w_have_next;
    end
  end

  // IDLE-ONLY REGISTERS
  reg idle_only;
  always @(*) begin
    case (aw_addr_q)
      REG_DRING_BASE_LO, REG_DRING_BASE_HI, REG_DRING_SIZE: idle_only = 1'b1;
      REG_CRING_BASE_LO, REG_CRING_BASE_HI, REG_CRING_SIZE: idle_only = 1'b1;
      REG_KPOOL_BASE_LO, REG_KPOOL_BASE_HI: idle_only = 1'b1;
      REG_VPOOL_BASE_LO, REG_VPOOL_BASE_HI: idle_only = 1'b1;
      REG_POOL_PAGES, REG_PAGE_STRIDE: idle_only = 1'b1;
      REG_KSCALE_BASE_LO, REG_KSCALE_BASE_HI: idle_only = 1'b1;
      REG_VSCALE_BASE_LO, REG_VSCALE_BASE_HI: idle_only = 1'b1;
      REG_SCALE_STRIDE, REG_WDOG_LIMIT: idle_only = 1'b1;
      REG_MASK_BASE_LO, REG_MASK_BASE_HI: idle_only = 1'b1;
      REG_ROPE_BASE_LO, REG_ROPE_BASE_HI: idle_only = 1'b1;
      REG_LOGIT_BASE_LO, REG_LOGIT_BASE_HI: idle_only = 1'b1;
      default: idle_only = 1'b0;
    endcase
  end

  wire config_open = sts_idle && !ctrl_enable_q;
  wire write_refused = idle_only && !config_open;
  wire write_apply = write_fire && !write_refused;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_have_q <= 1'b0;
      aw_addr_q <= {AXL_ADDR_W{1'b0}};
      w_have_q  <= 1'b0;
      w_data_q  <= {AXL_DATA_W{1'b0}};
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else begin
      aw_have_q <= aw_have_next;
      if (aw_take) begin
        aw_addr_q <= {cap_aw_addr_q, 2'b00};
      end

      w_have_q <= w_have_next;
      if (w_take) begin
        w_data_q <= cap_w_data_q;
      end

      if (write_fire) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_refused ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end else if (axl_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  assign axl_bvalid = b_valid_q;
  assign axl_bresp  = b_resp_q;

  // REGISTER WRITES
  wire irq_clear = write_apply && (aw_addr_q == REG_IRQ_STATUS);
  wire quiesced = ctrl_quiesce_q && sts_idle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q  <= 1'b0;
      ctrl_quiesce_q <= 1'b0;
      irq_enable_q   <= {IRQ_BITS{1'b0}};
      dring_base_q   <= {(ADDR_W - 6) {1'b0}};
      dring_size_q   <= {RING_SIZE_W{1'b0}};
      dring_head_q   <= {RING_IDX_W{1'b0}};
      cring_base_q   <= {(ADDR_W - 5) {1'b0}};
      cring_size_q   <= {RING_SIZE_W{1'b0}};
      cring_cons_q   <= {RING_IDX_W{1'b0}};
      kpool_base_q   <= {(ADDR_W - 12) {1'b0}};
      vpool_base_q   <= {(ADDR_W - 12) {1'b0}};
      pool_pages_q   <= {PAGE_W{1'b0}};
      page_stride_q  <= {20{1'b0}};
      kscale_base_q  <= {(ADDR_W - 12) {1'b0}};
      vscale_base_q  <= {(ADDR_W - 12) {1'b0}};
      scale_stride_q <= {24{1'b0}};
      wdog_limit_q   <= 32'd0;
      mask_base_q    <= {(ADDR_W - 12) {1'b0}};
      rope_base_q    <= {(ADDR_W - 12) {1'b0}};
      logit_base_q   <= {(ADDR_W - 12) {1'b0}};
    end else if (write_apply) begin
      case (aw_addr_q)
        REG_CTRL: begin
          ctrl_enable_q  <= wd[CTRL_ENABLE_BIT];
          ctrl_quiesce_q <= wd[CTRL_QUIESCE_BIT];
        end
        REG_IRQ_ENABLE:     irq_enable_q <= wd[IRQ_BITS-1:0];
        REG_DRING_BASE_LO:  dring_base_q[31:6] <= wd[31:6];
        REG_DRING_BASE_HI:  dring_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_DRING_SIZE:     dring_size_q <= wd[RING_SIZE_W-1:0];
        REG_DRING_HEAD:     dring_head_q <= wd[RING_IDX_W-1:0];
        REG_CRING_BASE_LO:  cring_base_q[31:5] <= wd[31:5];
        REG_CRING_BASE_HI:  cring_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_CRING_SIZE:     cring_size_q <= wd[RING_SIZE_W-1:0];
        REG_CRING_CONS:     cring_cons_q <= wd[RING_IDX_W-1:0];
        REG_KPOOL_BASE_LO:  kpool_base_q[31:12] <= wd[31:12];
        REG_KPOOL_BASE_HI:  kpool_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_VPOOL_BASE_LO:  vpool_base_q[31:12] <= wd[31:12];
        REG_VPOOL_BASE_HI:  vpool_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_POOL_PAGES:     pool_pages_q <= wd[PAGE_W-1:0];
        REG_PAGE_STRIDE:    page_stride_q <= wd[31:12];
        REG_KSCALE_BASE_LO: kscale_base_q[31:12] <= wd[31:12];
        REG_KSCALE_BASE_HI: kscale_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_VSCALE_BASE_LO: vscale_base_q[31:12] <= wd[31:12];
        REG_VSCALE_BASE_HI: vscale_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_SCALE_STRIDE:   scale_stride_q <= wd[31:8];
        REG_WDOG_LIMIT:     wdog_limit_q <= wd;
        REG_MASK_BASE_LO:   mask_base_q[31:12] <= wd[31:12];
        REG_MASK_BASE_HI:   mask_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_ROPE_BASE_LO:   rope_base_q[31:12] <= wd[31:12];
        REG_ROPE_BASE_HI:   rope_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        REG_LOGIT_BASE_LO:  logit_base_q[31:12] <= wd[31:12];
        REG_LOGIT_BASE_HI:  logit_base_q[ADDR_W-1:32] <= wd[HI_W-1:0];
        default:            ;
      endcase
    end
  end

  // INTERRUPT STATUS
  wire [IRQ_BITS-1:0] irq_raise;
  assign irq_raise[IRQ_CMPL_BIT]    = cmpl_irq_set[IRQ_CMPL_BIT];
  assign irq_raise[IRQ_JOB_ERR_BIT] = cmpl_irq_set[IRQ_JOB_ERR_BIT];
  assign irq_raise[IRQ_CWERR_BIT]   = cmpl_irq_set[IRQ_CWERR_BIT];
  assign irq_raise[IRQ_IDLE_BIT]    = quiesced && !quiesced_q;

  wire [IRQ_BITS-1:0] irq_keep = irq_clear ? irq_status_q & ~wd[IRQ_BITS-1:0] : irq_status_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {IRQ_BITS{1'b0}};
      quiesced_q   <= 1'b0;
    end else begin
      irq_status_q <= irq_keep | irq_raise;
      quiesced_q   <= quiesced;
    end
  end

  // The interrupt flop loads from the next status and enables, so irq keeps
  // the timing of the two registers.
  wire irq_enable_write = write_apply && (aw_addr_q == REG_IRQ_ENABLE);
  wire [IRQ_BITS-1:0] irq_enable_next = irq_enable_write ? wd[IRQ_BITS-1:0] : irq_enable_q;
  reg irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |((irq_keep | irq_raise) & irq_enable_next);
    end
  end

  assign irq = irq_q;

  // COMPLETION-WRITE ERRORS
  // The first error is held until IRQ_STATUS.CWERR is cleared, and an error in the
  // cycle of the clear starts the next round.
  reg [RING_IDX_W-1:0] cwerr_index_q;
  reg [31:0] cwerr_word0_q;
  reg [31:0] cwerr_word1_q;
  reg [31:0] cwerr_count_q;

  wire cwerr_new = cmpl_irq_set[IRQ_CWERR_BIT];
  wire cwerr_free = !irq_keep[IRQ_CWERR_BIT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cwerr_index_q <= {RING_IDX_W{1'b0}};
      cwerr_word0_q <= 32'd0;
      cwerr_word1_q <= 32'd0;
      cwerr_count_q <= 32'd0;
    end else if (cwerr_new) begin
      cwerr_count_q <= cwerr_count_q + 1'b1;
      if (cwerr_free) begin
        cwerr_index_q <= cmpl_cwerr_index;
        cwerr_word0_q <= cmpl_cwerr_word0;
        cwerr_word1_q <= cmpl_cwerr_word1;
      end
    end
  end

  // READS
  wire [31:0] status_word;
  assign status_word = {21'd0, sts_jobs, 4'd0, quiesced, sts_quiet, sts_draining, sts_idle};

  wire [AXL_ADDR_W-1:0] read_addr = {cap_ar_addr_q, 2'b00};
  reg  [AXL_DATA_W-1:0] read_word;
  always @(*) begin
    case (read_addr)
      REG_ID:             read_word = HH_ID_VALUE;
      REG_VERSION:        read_word = HH_VERSION_VALUE;
      REG_CTRL:           read_word = {30'd0, ctrl_quiesce_q, ctrl_enable_q};
      REG_STATUS:         read_word = status_word;
      REG_IRQ_STATUS:     read_word = {{(32 - IRQ_BITS) {1'b0}}, irq_status_q};
      REG_IRQ_ENABLE:     read_word = {{(32 - IRQ_BITS) {1'b0}}, irq_enable_q};
      REG_DRING_BASE_LO:  read_word = {dring_base_q[31:6], 6'd0};
      REG_DRING_BASE_HI:  read_word = {16'd0, dring_base_q[ADDR_W-1:32]};
      REG_DRING_SIZE:     read_word = {28'd0, dring_size_q};
      REG_DRING_HEAD:     read_word = {16'd0, dring_head_q};
      REG_DRING_TAIL:     read_word = {16'd0, fetch_tail};
      REG_CRING_BASE_LO:  read_word = {cring_base_q[31:5], 5'd0};
      REG_CRING_BASE_HI:  read_word = {16'd0, cring_base_q[ADDR_W-1:32]};
      REG_CRING_SIZE:     read_word = {28'd0, cring_size_q};
      REG_CRING_PROD:     read_word = {16'd0, cmpl_prod};
      REG_CRING_CONS:     read_word = {16'd0, cring_cons_q};
      REG_KPOOL_BASE_LO:  read_word = {kpool_base_q[31:12], 12'd0};
      REG_KPOOL_BASE_HI:  read_word = {16'd0, kpool_base_q[ADDR_W-1:32]};
      REG_VPOOL_BASE_LO:  read_word = {vpool_base_q[31:12], 12'd0};
      REG_VPOOL_BASE_HI:  read_word = {16'd0, vpool_base_q[ADDR_W-1:32]};
      REG_POOL_PAGES:     read_word = pool_pages_q;
      REG_PAGE_STRIDE:    read_word = {page_stride_q, 12'd0};
      REG_KSCALE_BASE_LO: read_word = {kscale_base_q[31:12], 12'd0};
      REG_KSCALE_BASE_HI: read_word = {16'd0, kscale_base_q[ADDR_W-1:32]};
      REG_VSCALE_BASE_LO: read_word = {vscale_base_q[31:12], 12'd0};
      REG_VSCALE_BASE_HI: read_word = {16'd0, vscale_base_q[ADDR_W-1:32]};
      REG_SCALE_STRIDE:   read_word = {scale_stride_q, 8'd0};
      REG_WDOG_LIMIT:     read_word = wdog_limit_q;
      REG_MASK_BASE_LO:   read_word = {mask_base_q[31:12], 12'd0};
      REG_MASK_BASE_HI:   read_word = {16'd0, mask_base_q[ADDR_W-1:32]};
      REG_OUTST_K:        read_word = {26'd0, kvf_outst_k};
      REG_OUTST_V:        read_word = {26'd0, kvf_outst_v};
      REG_OUTST_M:        read_word = {mp_outst_wr, mp_outst_rd};
      REG_CWERR_INDEX:    read_word = {16'd0, cwerr_index_q};
      REG_CWERR_WORD0:    read_word = cwerr_word0_q;
      REG_CWERR_WORD1:    read_word = cwerr_word1_q;
      REG_CWERR_COUNT:    read_word = cwerr_count_q;
      REG_JOBS_DONE:      read_word = cmpl_jobs_done;
      REG_JOBS_FAILED:    read_word = cmpl_jobs_failed;
      REG_ROPE_BASE_LO:   read_word = {rope_base_q[31:12], 12'd0};
      REG_ROPE_BASE_HI:   read_word = {16'd0, rope_base_q[ADDR_W-1:32]};
      REG_LOGIT_BASE_LO:  read_word = {logit_base_q[31:12], 12'd0};
      REG_LOGIT_BASE_HI:  read_word = {16'd0, logit_base_q[ADDR_W-1:32]};
      default:            read_word = {AXL_DATA_W{1'b0}};
    endcase
  end

  // READ CHANNEL
  // RREADY reaches only r_valid_q, so ARREADY follows the response register
  // a cycle late.
  reg r_valid_q;
  reg [AXL_DATA_W-1:0] r_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q  <= 1'b0;
      r_data_q   <= {AXL_DATA_W{1'b0}};
      ar_ready_q <= 1'b0;
    end else begin
      if (ar_take) begin
        r_valid_q <= 1'b1;
        r_data_q  <= read_word;
      end else if (axl_rready) begin
        r_valid_q <= 1'b0;
      end
      ar_ready_q <= !ar_ready_q && !r_valid_q && !ar_take;
    end
  end

  assign axl_rvalid        = r_valid_q;
  assign axl_rdata         = r_data_q;
  assign axl_rresp         = AXI_RESP_OKAY;

  // CONFIGURATION OUTPUTS
  assign regs_enable       = ctrl_enable_q;
  assign regs_quiesce      = ctrl_quiesce_q;
  assign regs_dring_base   = {dring_base_q, 6'd0};
  assign regs_dring_size   = dring_size_q;
  assign regs_dring_head   = dring_head_q;
  assign regs_cring_base   = {cring_base_q, 5'd0};
  assign regs_cring_size   = cring_size_q;
  assign regs_cring_cons   = cring_cons_q;
  assign regs_kpool_base   = {kpool_base_q, 12'd0};
  assign regs_vpool_base   = {vpool_base_q, 12'd0};
  assign regs_pool_pages   = pool_pages_q;
  assign regs_page_stride  = {page_stride_q, 12'd0};
  assign regs_kscale_base  = {kscale_base_q, 12'd0};
  assign regs_vscale_base  = {vscale_base_q, 12'd0};
  assign regs_scale_stride = {scale_stride_q, 8'd0};
  assign regs_wdog_limit   = wdog_limit_q;
  assign regs_mask_base    = {mask_base_q, 12'd0};
  assign regs_rope_base    = {rope_base_q, 12'd0};
  assign regs_logit_base   = {logit_base_q, 12'd0};

endmodule
