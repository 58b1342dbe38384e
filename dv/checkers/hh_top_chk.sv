// Top-level checks of the engine: port protocols, pool bounds and completion order.
module hh_top_chk (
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
    axk_arvalid,
    axk_arready,
    axk_araddr,
    axk_arid,
    axk_arlen,
    axk_arsize,
    axk_arburst,
    axk_rvalid,
    axk_rready,
    axk_rid,
    axk_rdata,
    axk_rresp,
    axk_rlast,
    axv_arvalid,
    axv_arready,
    axv_araddr,
    axv_arid,
    axv_arlen,
    axv_arsize,
    axv_arburst,
    axv_rvalid,
    axv_rready,
    axv_rid,
    axv_rdata,
    axv_rresp,
    axv_rlast,
    axm_awvalid,
    axm_awready,
    axm_awaddr,
    axm_awid,
    axm_awlen,
    axm_awsize,
    axm_awburst,
    axm_wvalid,
    axm_wready,
    axm_wdata,
    axm_wstrb,
    axm_wlast,
    axm_bvalid,
    axm_bready,
    axm_bid,
    axm_bresp,
    axm_arvalid,
    axm_arready,
    axm_araddr,
    axm_arid,
    axm_arlen,
    axm_arsize,
    axm_arburst,
    axm_rvalid,
    axm_rready,
    axm_rid,
    axm_rdata,
    axm_rresp,
    axm_rlast
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  input clk;
  input rst_n;
  input axl_awvalid;
  input axl_awready;
  input [AXL_ADDR_W-1:0] axl_awaddr;
  input axl_wvalid;
  input axl_wready;
  input [AXL_DATA_W-1:0] axl_wdata;
  input [AXL_DATA_W/8-1:0] axl_wstrb;
  input axl_bvalid;
  input axl_bready;
  input [1:0] axl_bresp;
  input axl_arvalid;
  input axl_arready;
  input [AXL_ADDR_W-1:0] axl_araddr;
  input axl_rvalid;
  input axl_rready;
  input [AXL_DATA_W-1:0] axl_rdata;
  input [1:0] axl_rresp;
  input irq;
  input axk_arvalid;
  input axk_arready;
  input [ADDR_W-1:0] axk_araddr;
  input [KV_ID_W-1:0] axk_arid;
  input [AXI_LEN_W-1:0] axk_arlen;
  input [2:0] axk_arsize;
  input [1:0] axk_arburst;
  input axk_rvalid;
  input axk_rready;
  input [KV_ID_W-1:0] axk_rid;
  input [KV_DATA_W-1:0] axk_rdata;
  input [1:0] axk_rresp;
  input axk_rlast;
  input axv_arvalid;
  input axv_arready;
  input [ADDR_W-1:0] axv_araddr;
  input [KV_ID_W-1:0] axv_arid;
  input [AXI_LEN_W-1:0] axv_arlen;
  input [2:0] axv_arsize;
  input [1:0] axv_arburst;
  input axv_rvalid;
  input axv_rready;
  input [KV_ID_W-1:0] axv_rid;
  input [KV_DATA_W-1:0] axv_rdata;
  input [1:0] axv_rresp;
  input axv_rlast;
  input axm_awvalid;
  input axm_awready;
  input [ADDR_W-1:0] axm_awaddr;
  input [M_ID_W-1:0] axm_awid;
  input [AXI_LEN_W-1:0] axm_awlen;
  input [2:0] axm_awsize;
  input [1:0] axm_awburst;
  input axm_wvalid;
  input axm_wready;
  input [M_DATA_W-1:0] axm_wdata;
  input [M_STRB_W-1:0] axm_wstrb;
  input axm_wlast;
  input axm_bvalid;
  input axm_bready;
  input [M_ID_W-1:0] axm_bid;
  input [1:0] axm_bresp;
  input axm_arvalid;
  input axm_arready;
  input [ADDR_W-1:0] axm_araddr;
  input [M_ID_W-1:0] axm_arid;
  input [AXI_LEN_W-1:0] axm_arlen;
  input [2:0] axm_arsize;
  input [1:0] axm_arburst;
  input axm_rvalid;
  input axm_rready;
  input [M_ID_W-1:0] axm_rid;
  input [M_DATA_W-1:0] axm_rdata;
  input [1:0] axm_rresp;
  input axm_rlast;

  localparam int KV_SIZE = 7;
  localparam int M_SIZE = 5;
  localparam int CMPL_SPAN_LOG2 = 5;  // 32-byte entries
  localparam int LIVE_COUNT_W = 16;
  localparam int IRQ_DELAY = 2;  // cycles from a completion's B handshake to its causes

  // ENGINE RESET STATE
  // The engine leaves reset on the second rising edge after rst_n rises and then
  // stays quiet for QUIET_CYCLES cycles.
  logic [1:0] release_sync;
  logic [LIVE_COUNT_W-1:0] live_cycles;
  wire live = release_sync[1];
  wire quiet = live && (live_cycles < QUIET_CYCLES);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_sync <= 2'b00;
    end else begin
      release_sync <= {release_sync[0], 1'b1};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_cycles <= '0;
    end else if (live && live_cycles < QUIET_CYCLES) begin
      live_cycles <= live_cycles + 1'b1;
    end
  end

  // The state before the first clock edge is not checked. A two-state simulator that
  // starts from random values misses the reset of flops whose reset net already holds
  // its active value, and they only take it at that edge.
  logic powered = 1'b0;

  always @(posedge clk) powered <= 1'b1;

  a_irq_reset :
  assert property (@(posedge clk) powered && !live |-> !irq)
  else $error("irq high while the engine is in reset");

  // PORT PROTOCOLS
  hh_axi_lite_chk #(
      .ADDR_W(AXL_ADDR_W),
      .DATA_W(AXL_DATA_W)
  ) u_axl_chk (
      .clk        (clk),
      .rst_n      (rst_n),
      .powered    (powered),
      .live       (live),
      .axl_awvalid(axl_awvalid),
      .axl_awready(axl_awready),
      .axl_awaddr (axl_awaddr),
      .axl_wvalid (axl_wvalid),
      .axl_wready (axl_wready),
      .axl_wdata  (axl_wdata),
      .axl_wstrb  (axl_wstrb),
      .axl_bvalid (axl_bvalid),
      .axl_bready (axl_bready),
      .axl_bresp  (axl_bresp),
      .axl_arvalid(axl_arvalid),
      .axl_arready(axl_arready),
      .axl_araddr (axl_araddr),
      .axl_rvalid (axl_rvalid),
      .axl_rready (axl_rready),
      .axl_rdata  (axl_rdata),
      .axl_rresp  (axl_rresp)
  );

  hh_axi_rd_chk #(
      .ADDR_W          (ADDR_W),
      .ID_W            (KV_ID_W),
      .DATA_W          (KV_DATA_W),
      .SIZE            (KV_SIZE),
      .MAX_OUTSTANDING (KV_IDS),
      .ONE_BURST_PER_ID(1'b1),
      .RREADY_ALWAYS   (1'b0),
      .BOUNDARY_BYTES  (2048),
      .NAME            ("K")
  ) u_k_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .powered(powered),
      .live   (live),
      .quiet  (quiet),
      .arvalid(axk_arvalid),
      .arready(axk_arready),
      .araddr (axk_araddr),
      .arid   (axk_arid),
      .arlen  (axk_arlen),
      .arsize (axk_arsize),
      .arburst(axk_arburst),
      .rvalid (axk_rvalid),
      .rready (axk_rready),
      .rid    (axk_rid),
      .rdata  (axk_rdata),
      .rresp  (axk_rresp),
      .rlast  (axk_rlast)
  );

  hh_axi_rd_chk #(
      .ADDR_W          (ADDR_W),
      .ID_W            (KV_ID_W),
      .DATA_W          (KV_DATA_W),
      .SIZE            (KV_SIZE),
      .MAX_OUTSTANDING (KV_IDS),
      .ONE_BURST_PER_ID(1'b1),
      .RREADY_ALWAYS   (1'b0),
      .BOUNDARY_BYTES  (2048),
      .NAME            ("V")
  ) u_v_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .powered(powered),
      .live   (live),
      .quiet  (quiet),
      .arvalid(axv_arvalid),
      .arready(axv_arready),
      .araddr (axv_araddr),
      .arid   (axv_arid),
      .arlen  (axv_arlen),
      .arsize (axv_arsize),
      .arburst(axv_arburst),
      .rvalid (axv_rvalid),
      .rready (axv_rready),
      .rid    (axv_rid),
      .rdata  (axv_rdata),
      .rresp  (axv_rresp),
      .rlast  (axv_rlast)
  );

  hh_axi_rd_chk #(
      .ADDR_W          (ADDR_W),
      .ID_W            (M_ID_W),
      .DATA_W          (M_DATA_W),
      .SIZE            (M_SIZE),
      .MAX_OUTSTANDING (1 << 16),
      .ONE_BURST_PER_ID(1'b0),
      .RREADY_ALWAYS   (1'b1),
      .NAME            ("M read")
  ) u_m_rd_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .powered(powered),
      .live   (live),
      .quiet  (quiet),
      .arvalid(axm_arvalid),
      .arready(axm_arready),
      .araddr (axm_araddr),
      .arid   (axm_arid),
      .arlen  (axm_arlen),
      .arsize (axm_arsize),
      .arburst(axm_arburst),
      .rvalid (axm_rvalid),
      .rready (axm_rready),
      .rid    (axm_rid),
      .rdata  (axm_rdata),
      .rresp  (axm_rresp),
      .rlast  (axm_rlast)
  );

  hh_axi_wr_chk #(
      .ADDR_W(ADDR_W),
      .ID_W  (M_ID_W),
      .DATA_W(M_DATA_W),
      .SIZE  (M_SIZE),
      .NAME  ("M write")
  ) u_m_wr_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .powered(powered),
      .live   (live),
      .quiet  (quiet),
      .awvalid(axm_awvalid),
      .awready(axm_awready),
      .awaddr (axm_awaddr),
      .awid   (axm_awid),
      .awlen  (axm_awlen),
      .awsize (axm_awsize),
      .awburst(axm_awburst),
      .wvalid (axm_wvalid),
      .wready (axm_wready),
      .wdata  (axm_wdata),
      .wstrb  (axm_wstrb),
      .wlast  (axm_wlast),
      .bvalid (axm_bvalid),
      .bready (axm_bready),
      .bid    (axm_bid),
      .bresp  (axm_bresp)
  );

  // REGISTER SHADOW
  // Writes pair AW with W in order. Idle-only registers follow only an OKAY response,
  // the others take effect as soon as both halves are in.
  logic [AXL_ADDR_W-1:0] lite_addr[$];
  logic [AXL_DATA_W-1:0] lite_data[$];
  logic [AXL_ADDR_W-1:0] lite_b_addr[$];
  logic [AXL_DATA_W-1:0] lite_b_data[$];
  logic [ADDR_W-1:0] kpool_base;
  logic [ADDR_W-1:0] vpool_base;
  logic [31:0] pool_pages;
  logic [31:0] page_stride;
  logic [ADDR_W-1:0] cring_base;
  logic [31:0] cring_log2;
  logic [15:0] dring_head;
  logic [15:0] cring_cons;  // as the engine holds it from the next cycle on
  logic [31:0] irq_enable;
  bit irq_enable_pending;  // an IRQ_ENABLE write is accepted but not yet answered
  bit lite_b_waiting;  // the oldest unanswered write, as of the last edge
  logic [AXL_ADDR_W-1:0] lite_b_offset;
  logic [AXL_DATA_W-1:0] lite_b_value;
  bit lite_b_shown;  // its BVALID is already up
  logic [31:0] irq_enable_q;
  bit irq_enable_pending_q;

  always @(posedge clk or negedge rst_n) begin
    logic [AXL_ADDR_W-1:0] offset;
    logic [AXL_DATA_W-1:0] value;
    if (!rst_n) begin
      lite_addr.delete();
      lite_data.delete();
      lite_b_addr.delete();
      lite_b_data.delete();
      kpool_base = '0;
      vpool_base = '0;
      pool_pages = '0;
      page_stride = '0;
      cring_base = '0;
      cring_log2 = '0;
      dring_head = '0;
      cring_cons = '0;
      irq_enable = '0;
      irq_enable_pending = 1'b0;
      lite_b_waiting <= 1'b0;
      lite_b_offset <= '0;
      lite_b_value <= '0;
      lite_b_shown <= 1'b0;
      irq_enable_q <= '0;
      irq_enable_pending_q <= 1'b0;
    end else begin
      if (axl_bvalid && axl_bready && lite_b_addr.size() > 0) begin
        offset = lite_b_addr.pop_front();
        value  = lite_b_data.pop_front();
        if (axl_bresp == AXI_RESP_OKAY) begin
          case (offset)
            REG_KPOOL_BASE_LO: kpool_base[31:0] = value;
            REG_KPOOL_BASE_HI: kpool_base[ADDR_W-1:32] = value[ADDR_W-33:0];
            REG_VPOOL_BASE_LO: vpool_base[31:0] = value;
            REG_VPOOL_BASE_HI: vpool_base[ADDR_W-1:32] = value[ADDR_W-33:0];
            REG_POOL_PAGES: pool_pages = value;
            REG_PAGE_STRIDE: page_stride = value;
            REG_CRING_BASE_LO: cring_base[31:0] = value;
            REG_CRING_BASE_HI: cring_base[ADDR_W-1:32] = value[ADDR_W-33:0];
            REG_CRING_SIZE: cring_log2 = value;
            REG_IRQ_ENABLE: irq_enable = value;
            default: ;
          endcase
        end
      end
      if (axl_awvalid && axl_awready) lite_addr.push_back(axl_awaddr);
      if (axl_wvalid && axl_wready) lite_data.push_back(axl_wdata);
      while (lite_addr.size() > 0 && lite_data.size() > 0) begin
        offset = lite_addr.pop_front();
        value  = lite_data.pop_front();
        lite_b_addr.push_back(offset);
        lite_b_data.push_back(value);
        if (offset == REG_DRING_HEAD) dring_head = value[15:0];
      end
      irq_enable_pending = (REG_IRQ_ENABLE inside {lite_addr, lite_b_addr});

      // The other blocks read the shadow through these flops, so that no two blocks
      // race on one edge. A response cannot rise in the cycle of its own W handshake,
      // so the oldest unanswered write as of the last edge is the one whose BVALID
      // rises now.
      lite_b_waiting <= lite_b_addr.size() > 0;
      lite_b_offset <= lite_b_addr.size() > 0 ? lite_b_addr[0] : '0;
      lite_b_value <= lite_b_data.size() > 0 ? lite_b_data[0] : '0;
      lite_b_shown <= axl_bvalid && !axl_bready;
      irq_enable_q <= irq_enable;
      irq_enable_pending_q <= irq_enable_pending;
    end
  end

  // WRITE EFFECT
  // CRING_CONS and the clear of IRQ_STATUS take effect in the cycle in which the
  // write's BVALID rises.
  wire lite_b_rise = axl_bvalid && !lite_b_shown && lite_b_waiting;
  wire cons_lands = lite_b_rise && lite_b_offset == REG_CRING_CONS;
  wire irq_clear_lands = lite_b_rise && lite_b_offset == REG_IRQ_STATUS;
  wire [15:0] cons_now = cons_lands ? lite_b_value[15:0] : cring_cons;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cring_cons <= '0;
    else cring_cons <= cons_now;
  end

  // INTERRUPT
  // The enables are known here once their write is answered. While a write is on its
  // way the engine may already use the new value, so the check waits.
  a_irq_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      live && !irq_enable_pending && irq_enable[IRQ_BITS-1:0] == '0 |-> !irq)
  else $error("irq high with every enable clear");

  // POOL BOUNDS
  function automatic bit in_pool(logic [ADDR_W-1:0] base, logic [ADDR_W-1:0] addr, logic [7:0] len);
    longint unsigned low = longint'(base);
    longint unsigned high = low + longint'(pool_pages) * longint'(page_stride);
    longint unsigned first = longint'(addr);
    longint unsigned last = first + ((longint'(len) + 1) << KV_SIZE);
    return first >= low && last <= high;
  endfunction

  a_k_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) axk_arvalid |-> in_pool(
      kpool_base, axk_araddr, axk_arlen
  ))
  else $error("K read at %h length %0d outside the pool", axk_araddr, axk_arlen);

  a_v_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n) axv_arvalid |-> in_pool(
      vpool_base, axv_araddr, axv_arlen
  ))
  else $error("V read at %h length %0d outside the pool", axv_araddr, axv_arlen);

  // REJECTED JOBS
  // A case made only of jobs that parse rejects sets +no_job_reads: then the only
  // reads are descriptor fetches.
  bit no_job_reads;
  initial no_job_reads = $test$plusargs("no_job_reads");

  a_no_job_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
      no_job_reads |-> !axk_arvalid && !axv_arvalid && !(axm_arvalid && axm_arid != M_ID_CMD))
  else $error("read issued for a rejected job");

  // COMPLETION ORDER
  // The n-th completion entry after reset sits in slot n, names descriptor n, was
  // submitted, and finds room in the ring. The engine may issue entry n at any time
  // after the write response of entry n - 4, because at most four jobs are in flight,
  // and software may write CRING_CONS anywhere meanwhile. The entry therefore needs a
  // free slot under some CONS value in force since that response, not under the value
  // at its handshake.
  // Once a slot was free the flag stays set, so an entry issued after CONS was rewound
  // still passes. The ports give no bound on the cycles from the engine's room test
  // to AWVALID, so an AW after the rewind cannot be told from one decided before it.
  bit aw_is_cmpl[$];
  logic [ADDR_W-1:0] aw_cmpl_addr[$];
  logic [M_DATA_W-1:0] w_first[$];
  bit w_in_burst;
  logic [15:0] cmpl_count;  // entries checked
  logic [15:0] cmpl_issued;  // entry writes issued
  logic [15:0] cmpl_answered;  // their write responses after the quiet interval
  bit room_seen[4];  // by entry index mod 4
  bit cmpl_seen;  // an entry was checked at the last edge
  logic [7:0] cmpl_code;  // its code and sub-code
  logic [7:0] cmpl_subcode;
  bit cmpl_error[$];  // error bits of the entries awaiting their response
  logic [2:0] cmpl_cause;  // CWERR, JOB_ERR and CMPL raised by the response at the last edge

  function automatic bit in_cring(logic [ADDR_W-1:0] addr);
    longint unsigned low = longint'(cring_base);
    longint unsigned high = low + (longint'(1) << (cring_log2 + CMPL_SPAN_LOG2));
    return cring_log2 != 0 && longint'(addr) >= low && longint'(addr) < high;
  endfunction

  task automatic check_entry(logic [ADDR_W-1:0] addr, logic [M_DATA_W-1:0] entry);
    logic [ADDR_W-1:0] slot_addr;
    logic [15:0] dindex = entry[C_DINDEX_LSB+:C_DINDEX_W];
    logic [7:0] code = entry[C_CODE_LSB+:CODE_W];
    logic [7:0] subcode = entry[C_SUBCODE_LSB+:SUBCODE_W];
    logic [15:0] waiting = dring_head - dindex;
    slot_addr = cring_base + (ADDR_W'(cmpl_count & ((16'd1 << cring_log2) - 1)) << 5);
    a_cmpl_slot :
    assert (addr == slot_addr)
    else $error("completion %0d written at %h, slot at %h", cmpl_count, addr, slot_addr);
    a_cmpl_order :
    assert (dindex == cmpl_count)
    else $error("completion %0d names descriptor %0d", cmpl_count, dindex);
    a_cmpl_submitted :
    assert (waiting != 0 && waiting <= 16'h8000)
    else $error("completion for descriptor %0d, head at %0d", dindex, dring_head);
    a_cmpl_fields :
    assert (entry[M_DATA_W-1:64] == '0 && entry[23:18] == '0 && entry[47:40] == '0 &&
            entry[C_ERROR_BIT] == (code != ERR_NONE) && code <= ERR_LOGIT_READ &&
            (subcode == MAL_NONE || code == ERR_DESC_MALFORMED) &&
            (code != ERR_DESC_MALFORMED || (subcode >= MAL_OPCODE && subcode <= MAL_LOGIT_RANGE)))
    else $error("completion %0d has bad fields: %h", cmpl_count, entry[63:0]);
    cmpl_error.push_back(entry[C_ERROR_BIT]);
    cmpl_seen = 1'b1;
    cmpl_code = code;
    cmpl_subcode = subcode;
    cmpl_count++;
  endtask

  always @(posedge clk or negedge rst_n) begin
    logic [15:0] index;
    if (!rst_n) begin
      aw_is_cmpl.delete();
      aw_cmpl_addr.delete();
      w_first.delete();
      w_in_burst = 1'b0;
      cmpl_count = '0;
      cmpl_issued = '0;
      cmpl_answered = '0;
      room_seen = '{default: 1'b0};
      cmpl_seen = 1'b0;
      cmpl_error.delete();
      cmpl_cause <= '0;
      cmpl_code = '0;
      cmpl_subcode = '0;
    end else begin
      cmpl_seen = 1'b0;
      cmpl_cause <= '0;
      if (axm_bvalid && axm_bready && axm_bid == M_ID_CMD && live && !quiet) begin
        cmpl_answered++;
        a_cmpl_response :
        assert (cmpl_error.size() > 0)
        else $error("completion response with no entry written");
        if (cmpl_error.size() > 0) begin
          cmpl_cause <= {axm_bresp[1], cmpl_error.pop_front(), 1'b1};
        end
      end
      for (int k = 0; k < 4; k++) begin
        index = cmpl_issued + 16'(k);
        if (16'(index - cmpl_answered) < 16'd4 &&
            17'(16'(index - cons_now)) < (17'd1 << cring_log2))
          room_seen[index[1:0]] = 1'b1;
      end
      if (axm_awvalid && axm_awready) begin
        aw_is_cmpl.push_back(in_cring(axm_awaddr));
        aw_cmpl_addr.push_back(axm_awaddr);
        if (in_cring(axm_awaddr)) begin
          a_cmpl_room :
          assert (room_seen[cmpl_issued[1:0]])
          else $error("completion %0d written into a full ring", cmpl_issued);
          room_seen[cmpl_issued[1:0]] = 1'b0;
          cmpl_issued++;
          a_cmpl_single :
          assert (axm_awlen == 8'd0)
          else $error("completion write of %0d beats", axm_awlen + 1);
        end
      end
      if (axm_wvalid && axm_wready) begin
        if (!w_in_burst) w_first.push_back(axm_wdata);
        w_in_burst = !axm_wlast;
      end
      while (aw_is_cmpl.size() > 0 && w_first.size() > 0) begin
        if (aw_is_cmpl.pop_front()) check_entry(aw_cmpl_addr[0], w_first[0]);
        void'(aw_cmpl_addr.pop_front());
        void'(w_first.pop_front());
      end
    end
  end

  // INTERRUPT TIMING
  // CMPL, JOB_ERR and CWERR are set IRQ_DELAY cycles after the completion's B
  // handshake, and a write of one clears them in the cycle its BVALID rises. A cause
  // set in that same cycle stays. IDLE has no port timing, so with IDLE enabled irq
  // is only required to be high.
  logic [IRQ_BITS-1:0] irq_model;  // IRQ_STATUS in the current cycle
  logic [2:0] cause_pipe[IRQ_DELAY-1];
  bit irq_clear_met;  // a clear met the set of the same cause

  always @(posedge clk or negedge rst_n) begin
    logic [IRQ_BITS-1:0] cleared;
    logic [IRQ_BITS-1:0] shown;
    if (!rst_n) begin
      irq_model = '0;
      cause_pipe = '{default: '0};
      irq_clear_met = 1'b0;
    end else begin
      cleared = irq_clear_lands ? lite_b_value[IRQ_BITS-1:0] : '0;
      irq_clear_met = (cleared & IRQ_BITS'(cause_pipe[IRQ_DELAY-2])) != '0;
      irq_model = (irq_model & ~cleared) | IRQ_BITS'(cause_pipe[IRQ_DELAY-2]);
      for (int i = IRQ_DELAY - 2; i > 0; i--) cause_pipe[i] = cause_pipe[i-1];
      cause_pipe[0] = cmpl_cause;
      shown = irq_model & irq_enable_q[IRQ_BITS-1:0];
      if (live && !irq_enable_pending_q) begin
        a_irq_raised :
        assert (shown == '0 || irq)
        else $error("irq low with IRQ_STATUS %b and IRQ_ENABLE %b", irq_model, irq_enable_q);
        a_irq_cleared :
        assert (shown != '0 || irq_enable_q[IRQ_BITS-1] || !irq)
        else $error("irq high with IRQ_STATUS %b and IRQ_ENABLE %b", irq_model, irq_enable_q);
      end
    end
  end

  // OUTSTANDING COUNTS
  // A read of OUTST_K, OUTST_V or OUTST_M returns the counts after every handshake
  // before its own AR handshake. Responses in the quiet interval belong to bursts
  // issued before reset and are not counted.
  logic [31:0] outst_k;
  logic [31:0] outst_v;
  logic [15:0] outst_m_rd;
  logic [15:0] outst_m_wr;
  logic [AXL_ADDR_W-1:0] lite_r_addr[$];
  logic [31:0] lite_r_expect[$];

  always @(posedge clk or negedge rst_n) begin
    logic [AXL_ADDR_W-1:0] offset;
    logic [31:0] expected;
    if (!rst_n) begin
      outst_k = '0;
      outst_v = '0;
      outst_m_rd = '0;
      outst_m_wr = '0;
      lite_r_addr.delete();
      lite_r_expect.delete();
    end else begin
      if (axl_rvalid && axl_rready && lite_r_addr.size() > 0) begin
        offset   = lite_r_addr.pop_front();
        expected = lite_r_expect.pop_front();
        if (offset inside {REG_OUTST_K, REG_OUTST_V, REG_OUTST_M}) begin
          a_outst_read :
          assert (axl_rdata == expected)
          else $error("register %h read %h, expected %h", offset, axl_rdata, expected);
        end
      end

      if (axl_arvalid && axl_arready) begin
        lite_r_addr.push_back(axl_araddr);
        case (axl_araddr)
          REG_OUTST_K: lite_r_expect.push_back(outst_k);
          REG_OUTST_V: lite_r_expect.push_back(outst_v);
          REG_OUTST_M: lite_r_expect.push_back({outst_m_wr, outst_m_rd});
          default: lite_r_expect.push_back('0);
        endcase
      end

      if (live && !quiet) begin
        if (axk_arvalid && axk_arready) outst_k++;
        if (axk_rvalid && axk_rready && axk_rlast) outst_k--;
        if (axv_arvalid && axv_arready) outst_v++;
        if (axv_rvalid && axv_rready && axv_rlast) outst_v--;
        if (axm_arvalid && axm_arready) outst_m_rd++;
        if (axm_rvalid && axm_rready && axm_rlast) outst_m_rd--;
        if (axm_awvalid && axm_awready) outst_m_wr++;
        if (axm_bvalid && axm_bready) outst_m_wr--;
      end
    end
  end

  // COVER POINTS
  c_irq_clear_met :
  cover property (@(posedge clk) irq_clear_met);

  c_cring_full :
  cover property (@(posedge clk)
      live && cring_log2 != 0 && (cmpl_issued - cring_cons) == (16'd1 << cring_log2));

  // Key rotation: a frequency read error and every RoPE parse check
  c_rope_read :
  cover property (@(posedge clk) cmpl_seen && cmpl_code == ERR_ROPE_READ);

  c_rope_mode_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_ROPE_MODE);

  c_rope_dim_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_ROPE_DIM);

  c_rope_job_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_ROPE_JOB);

  c_rope_range_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_ROPE_RANGE);

  // Logit records: a record read error and both logit parse checks
  c_logit_read :
  cover property (@(posedge clk) cmpl_seen && cmpl_code == ERR_LOGIT_READ);

  c_logit_job_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_LOGIT_JOB);

  c_logit_range_check :
  cover property (@(posedge clk) cmpl_seen && cmpl_subcode == MAL_LOGIT_RANGE);

  c_pool_last_page :
  cover property (@(posedge clk) axk_arvalid && axk_arready &&
      longint'(axk_araddr) >= longint'(kpool_base) +
      (longint'(pool_pages) - 1) * longint'(page_stride));

endmodule

bind hh_top hh_top_chk u_top_chk (.*);
