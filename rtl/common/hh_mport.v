// M-port arbiter for five readers and two writers.
module hh_mport (
    clk,
    rst_n,
    port_mode,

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

    bt_m_arvalid,
    mp_bt_arready,
    bt_m_araddr,
    bt_m_arlen,
    mp_bt_rvalid,
    mp_bt_rdata,
    mp_bt_rresp,
    mp_bt_rlast,

    deq_m_arvalid,
    mp_deq_arready,
    deq_m_araddr,
    deq_m_arlen,
    mp_deq_rvalid,
    mp_deq_rdata,
    mp_deq_rresp,
    mp_deq_rlast,

    kvf_m_arvalid,
    mp_kvf_arready,
    kvf_m_araddr,
    kvf_m_arlen,
    mp_kvf_rvalid,
    mp_kvf_rdata,
    mp_kvf_rresp,
    mp_kvf_rlast,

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

    mp_awvalid,
    mg_awready,
    mp_awaddr,
    mp_awid,
    mp_awlen,
    mp_wvalid,
    mg_wready,
    mp_wdata,
    mp_wstrb,
    mp_wlast,
    mg_bvalid,
    mg_bid,
    mg_bresp,
    mp_arvalid,
    mg_arready,
    mp_araddr,
    mp_arid,
    mp_arlen,
    mg_rvalid,
    mg_rid,
    mg_rdata,
    mg_rresp,
    mg_rlast,

    mp_outst_rd,
    mp_outst_wr
);

  `include "hh_defs.vh"

  localparam NUM_RD = 5;
  localparam RD_SEL_W = 3;
  localparam WQ_DEPTH = 4;  // granted write bursts whose W is not finished
  localparam WQ_CNT_W = 3;
  localparam OUTST_W = 16;
  localparam [NUM_RD-1:0] RD_ONE = 1;
  localparam AR_W = M_ID_W + AXI_LEN_W + ADDR_W;
  localparam W_ENTRY_W = 1 + M_STRB_W + M_DATA_W;

  input clk;
  input rst_n;
  input [1:0] port_mode;

  // CMD CLIENT
  input cmd_m_arvalid;
  output mp_cmd_arready;
  input [ADDR_W-1:0] cmd_m_araddr;
  input [AXI_LEN_W-1:0] cmd_m_arlen;
  output mp_cmd_rvalid;
  output [M_DATA_W-1:0] mp_cmd_rdata;
  output [1:0] mp_cmd_rresp;
  output mp_cmd_rlast;
  input cmd_m_awvalid;
  output mp_cmd_awready;
  input [ADDR_W-1:0] cmd_m_awaddr;
  input [AXI_LEN_W-1:0] cmd_m_awlen;
  input cmd_m_wvalid;
  output mp_cmd_wready;
  input [M_DATA_W-1:0] cmd_m_wdata;
  input [M_STRB_W-1:0] cmd_m_wstrb;
  input cmd_m_wlast;
  output mp_cmd_bvalid;
  output [1:0] mp_cmd_bresp;

  // BT CLIENT
  input bt_m_arvalid;
  output mp_bt_arready;
  input [ADDR_W-1:0] bt_m_araddr;
  input [AXI_LEN_W-1:0] bt_m_arlen;
  output mp_bt_rvalid;
  output [M_DATA_W-1:0] mp_bt_rdata;
  output [1:0] mp_bt_rresp;
  output mp_bt_rlast;

  // DEQ CLIENT
  input deq_m_arvalid;
  output mp_deq_arready;
  input [ADDR_W-1:0] deq_m_araddr;
  input [AXI_LEN_W-1:0] deq_m_arlen;
  output mp_deq_rvalid;
  output [M_DATA_W-1:0] mp_deq_rdata;
  output [1:0] mp_deq_rresp;
  output mp_deq_rlast;

  // KVF CLIENT
  input kvf_m_arvalid;
  output mp_kvf_arready;
  input [ADDR_W-1:0] kvf_m_araddr;
  input [AXI_LEN_W-1:0] kvf_m_arlen;
  output mp_kvf_rvalid;
  output [M_DATA_W-1:0] mp_kvf_rdata;
  output [1:0] mp_kvf_rresp;
  output mp_kvf_rlast;

  // MRG CLIENT
  input mrg_m_arvalid;
  output mp_mrg_arready;
  input [ADDR_W-1:0] mrg_m_araddr;
  input [AXI_LEN_W-1:0] mrg_m_arlen;
  output mp_mrg_rvalid;
  output [M_DATA_W-1:0] mp_mrg_rdata;
  output [1:0] mp_mrg_rresp;
  output mp_mrg_rlast;
  input mrg_m_awvalid;
  output mp_mrg_awready;
  input [ADDR_W-1:0] mrg_m_awaddr;
  input [AXI_LEN_W-1:0] mrg_m_awlen;
  input mrg_m_wvalid;
  output mp_mrg_wready;
  input [M_DATA_W-1:0] mrg_m_wdata;
  input [M_STRB_W-1:0] mrg_m_wstrb;
  input mrg_m_wlast;
  output mp_mrg_bvalid;
  output [1:0] mp_mrg_bresp;

  // MANAGER SIDE
  output mp_awvalid;
  input mg_awready;
  output [ADDR_W-1:0] mp_awaddr;
  output [M_ID_W-1:0] mp_awid;
  output [AXI_LEN_W-1:0] mp_awlen;
  output mp_wvalid;
  input mg_wready;
  output [M_DATA_W-1:0] mp_wdata;
  output [M_STRB_W-1:0] mp_wstrb;
  output mp_wlast;
  input mg_bvalid;
  input [M_ID_W-1:0] mg_bid;
  input [1:0] mg_bresp;
  output mp_arvalid;
  input mg_arready;
  output [ADDR_W-1:0] mp_araddr;
  output [M_ID_W-1:0] mp_arid;
  output [AXI_LEN_W-1:0] mp_arlen;
  input mg_rvalid;
  input [M_ID_W-1:0] mg_rid;
  input [M_DATA_W-1:0] mg_rdata;
  input [1:0] mg_rresp;
  input mg_rlast;

  output [OUTST_W-1:0] mp_outst_rd;
  output [OUTST_W-1:0] mp_outst_wr;

  // The count stays unused here because the queue's ready already gates its writer.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WQ_CNT_W-1:0] wq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // PORT MODE
  // Requests are granted only while the port is live. Responses are captured
  // at the port in every mode and dropped unless the port was live in the
  // cycle they arrived.
  wire live = (port_mode == PORT_LIVE);
  reg live_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_s1 <= 1'b0;
    end else begin
      live_s1 <= live;
    end
  end

  // READ REQUEST SLOTS
  // Every client ready comes from the client's own slot flop, which limits a client
  // to one request every other cycle.
  wire [NUM_RD-1:0] rd_arvalid;
  wire [ADDR_W-1:0] rd_araddr[0:NUM_RD-1];
  wire [AXI_LEN_W-1:0] rd_arlen[0:NUM_RD-1];

  assign rd_arvalid[M_ID_CMD] = cmd_m_arvalid;
  assign rd_arvalid[M_ID_BT]  = bt_m_arvalid;
  assign rd_arvalid[M_ID_DEQ] = deq_m_arvalid;
  assign rd_arvalid[M_ID_MRG] = mrg_m_arvalid;
  assign rd_arvalid[M_ID_KVF] = kvf_m_arvalid;
  assign rd_araddr[M_ID_CMD]  = cmd_m_araddr;
  assign rd_araddr[M_ID_BT]   = bt_m_araddr;
  assign rd_araddr[M_ID_DEQ]  = deq_m_araddr;
  assign rd_araddr[M_ID_MRG]  = mrg_m_araddr;
  assign rd_araddr[M_ID_KVF]  = kvf_m_araddr;
  assign rd_arlen[M_ID_CMD]   = cmd_m_arlen;
  assign rd_arlen[M_ID_BT]    = bt_m_arlen;
  assign rd_arlen[M_ID_DEQ]   = deq_m_arlen;
  assign rd_arlen[M_ID_MRG]   = mrg_m_arlen;
  assign rd_arlen[M_ID_KVF]   = kvf_m_arlen;

  reg [NUM_RD-1:0] slot_valid_q;
  reg [ADDR_W-1:0] slot_addr_q[0:NUM_RD-1];
  reg [AXI_LEN_W-1:0] slot_len_q[0:NUM_RD-1];
  wire [NUM_RD-1:0] ar_grant;

  assign mp_cmd_arready = !slot_valid_q[M_ID_CMD];
  assign mp_bt_arready  = !slot_valid_q[M_ID_BT];
  assign mp_deq_arready = !slot_valid_q[M_ID_DEQ];
  assign mp_mrg_arready = !slot_valid_q[M_ID_MRG];
  assign mp_kvf_arready = !slot_valid_q[M_ID_KVF];

  genvar c;
  generate
    for (c = 0; c < NUM_RD; c = c + 1) begin : g_slot
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          slot_valid_q[c] <= 1'b0;
        end else if (!slot_valid_q[c]) begin
          slot_valid_q[c] <= rd_arvalid[c];
        end else if (ar_grant[c]) begin
          slot_valid_q[c] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (!slot_valid_q[c] && rd_arvalid[c]) begin
          slot_addr_q[c] <= rd_araddr[c];
          slot_len_q[c]  <= rd_arlen[c];
        end
      end
    end
  endgenerate

  // AR ARBITER
  reg [RD_SEL_W-1:0] ar_last_q;

  // Round-robin from the last winner
  reg [NUM_RD-1:0] ar_above;
  reg [RD_SEL_W-1:0] ar_sel;
  integer i;

  always @(*) begin
    for (i = 0; i < NUM_RD; i = i + 1) begin
      ar_above[i] = slot_valid_q[i] && (i > ar_last_q);
    end
  end

  wire [NUM_RD-1:0] ar_pool = (ar_above != {NUM_RD{1'b0}}) ? ar_above : slot_valid_q;
  wire ar_any = (slot_valid_q != {NUM_RD{1'b0}});

  always @(*) begin
    ar_sel = {RD_SEL_W{1'b0}};
    for (i = NUM_RD - 1; i >= 0; i = i - 1) begin
      if (ar_pool[i]) begin
        ar_sel = i[RD_SEL_W-1:0];
      end
    end
  end

  reg [ADDR_W-1:0] ar_sel_addr;
  reg [AXI_LEN_W-1:0] ar_sel_len;

  always @(*) begin
    case (ar_sel)
      M_ID_BT: begin
        ar_sel_addr = slot_addr_q[M_ID_BT];
        ar_sel_len  = slot_len_q[M_ID_BT];
      end
      M_ID_DEQ: begin
        ar_sel_addr = slot_addr_q[M_ID_DEQ];
        ar_sel_len  = slot_len_q[M_ID_DEQ];
      end
      M_ID_MRG: begin
        ar_sel_addr = slot_addr_q[M_ID_MRG];
        ar_sel_len  = slot_len_q[M_ID_MRG];
      end
      M_ID_KVF: begin
        ar_sel_addr = slot_addr_q[M_ID_KVF];
        ar_sel_len  = slot_len_q[M_ID_KVF];
      end
      default: begin
        ar_sel_addr = slot_addr_q[M_ID_CMD];
        ar_sel_len  = slot_len_q[M_ID_CMD];
      end
    endcase
  end

  // Granted requests wait in a register slice that drives the port.
  wire ar_in_ready;
  wire ar_take = ar_in_ready && ar_any && live;
  assign ar_grant = ar_take ? (RD_ONE << ar_sel) : {NUM_RD{1'b0}};
  wire [AR_W-1:0] ar_head;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_last_q <= {RD_SEL_W{1'b0}};
    end else if (ar_take) begin
      ar_last_q <= ar_sel;
    end
  end

  wire ar_issued;

  hh_skid #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_ready (ar_in_ready),
      .in_data  ({ar_sel[M_ID_W-1:0], ar_sel_len, ar_sel_addr}),
      .out_valid(mp_arvalid),
      .out_ready(mg_arready),
      .out_data (ar_head),
      .out_taken(ar_issued)
  );

  assign mp_araddr = ar_head[ADDR_W-1:0];
  assign mp_arlen  = ar_head[ADDR_W+:AXI_LEN_W];
  assign mp_arid   = ar_head[ADDR_W+AXI_LEN_W+:M_ID_W];

  // R ROUTING
  // Every R input lands in a register without an enable, so the port sees one
  // flop load each.
  reg r_valid_s1;
  reg [M_ID_W-1:0] r_id_s1;
  reg [M_DATA_W-1:0] r_data_s1;
  reg [1:0] r_resp_s1;
  reg r_last_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_s1 <= 1'b0;
    end else begin
      r_valid_s1 <= mg_rvalid;
    end
  end

  always @(posedge clk) begin
    r_id_s1   <= mg_rid;
    r_last_s1 <= mg_rlast;
    r_data_s1 <= mg_rdata;
    r_resp_s1 <= mg_rresp;
  end

  wire r_taken = r_valid_s1 && live_s1;

  assign mp_cmd_rvalid = r_taken && (r_id_s1 == M_ID_CMD);
  assign mp_bt_rvalid  = r_taken && (r_id_s1 == M_ID_BT);
  assign mp_deq_rvalid = r_taken && (r_id_s1 == M_ID_DEQ);
  assign mp_mrg_rvalid = r_taken && (r_id_s1 == M_ID_MRG);
  assign mp_kvf_rvalid = r_taken && (r_id_s1 == M_ID_KVF);

  assign mp_cmd_rdata  = r_data_s1;
  assign mp_bt_rdata   = r_data_s1;
  assign mp_deq_rdata  = r_data_s1;
  assign mp_mrg_rdata  = r_data_s1;
  assign mp_kvf_rdata  = r_data_s1;

  assign mp_cmd_rresp  = r_resp_s1;
  assign mp_bt_rresp   = r_resp_s1;
  assign mp_deq_rresp  = r_resp_s1;
  assign mp_mrg_rresp  = r_resp_s1;
  assign mp_kvf_rresp  = r_resp_s1;

  assign mp_cmd_rlast  = r_last_s1;
  assign mp_bt_rlast   = r_last_s1;
  assign mp_deq_rlast  = r_last_s1;
  assign mp_mrg_rlast  = r_last_s1;
  assign mp_kvf_rlast  = r_last_s1;

  // AW ARBITER
  // Queue the writer for W at the AW grant, because AXI4 lets W lead AW and some
  // subordinates wait for it.
  reg aw_last_mrg_q;
  wire aw_in_ready;
  wire [AR_W-1:0] aw_head;

  wire wq_in_ready;
  wire wq_valid;
  wire wq_mrg;

  // One request slot per writer
  reg aw_cmd_q;
  reg aw_mrg_q;
  reg [ADDR_W-1:0] aw_cmd_addr_q;
  reg [AXI_LEN_W-1:0] aw_cmd_len_q;
  reg [ADDR_W-1:0] aw_mrg_addr_q;
  reg [AXI_LEN_W-1:0] aw_mrg_len_q;

  wire aw_sel_mrg = aw_mrg_q && (aw_last_mrg_q ? !aw_cmd_q : 1'b1);
  wire aw_take = aw_in_ready && wq_in_ready && (aw_cmd_q || aw_mrg_q) && live;
  wire [M_ID_W-1:0] aw_sel_id = aw_sel_mrg ? M_ID_MRG : M_ID_CMD;
  wire [ADDR_W-1:0] aw_sel_addr = aw_sel_mrg ? aw_mrg_addr_q : aw_cmd_addr_q;
  wire [AXI_LEN_W-1:0] aw_sel_len = aw_sel_mrg ? aw_mrg_len_q : aw_cmd_len_q;

  assign mp_cmd_awready = !aw_cmd_q;
  assign mp_mrg_awready = !aw_mrg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_cmd_q <= 1'b0;
      aw_mrg_q <= 1'b0;
    end else begin
      if (!aw_cmd_q) begin
        aw_cmd_q <= cmd_m_awvalid;
      end else if (aw_take && !aw_sel_mrg) begin
        aw_cmd_q <= 1'b0;
      end
      if (!aw_mrg_q) begin
        aw_mrg_q <= mrg_m_awvalid;
      end else if (aw_take && aw_sel_mrg) begin
        aw_mrg_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (!aw_cmd_q && cmd_m_awvalid) begin
      aw_cmd_addr_q <= cmd_m_awaddr;
      aw_cmd_len_q  <= cmd_m_awlen;
    end
    if (!aw_mrg_q && mrg_m_awvalid) begin
      aw_mrg_addr_q <= mrg_m_awaddr;
      aw_mrg_len_q  <= mrg_m_awlen;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_last_mrg_q <= 1'b0;
    end else if (aw_take) begin
      aw_last_mrg_q <= aw_sel_mrg;
    end
  end

  wire aw_issued;

  hh_skid #(
      .WIDTH(AR_W)
  ) u_aw_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_in_ready),
      .in_data  ({aw_sel_id, aw_sel_len, aw_sel_addr}),
      .out_valid(mp_awvalid),
      .out_ready(mg_awready),
      .out_data (aw_head),
      .out_taken(aw_issued)
  );

  assign mp_awaddr = aw_head[ADDR_W-1:0];
  assign mp_awlen  = aw_head[ADDR_W+:AXI_LEN_W];
  assign mp_awid   = aw_head[ADDR_W+AXI_LEN_W+:M_ID_W];

  // W ORDER
  wire w_in_valid = wq_valid && (wq_mrg ? mrg_m_wvalid : cmd_m_wvalid);
  wire w_in_last = wq_mrg ? mrg_m_wlast : cmd_m_wlast;
  wire w_in_ready;
  wire w_push = w_in_valid && w_in_ready;
  wire w_burst_done = w_push && w_in_last;
  wire [W_ENTRY_W-1:0] w_head;

  hh_fifo #(
      .WIDTH(1),
      .DEPTH(WQ_DEPTH)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (wq_in_ready),
      .in_data  (aw_sel_mrg),
      .out_valid(wq_valid),
      .out_ready(w_burst_done),
      .out_data (wq_mrg),
      .count    (wq_count)
  );

  // The slice's taken flag is not needed, because W beats are not counted.
  /* verilator lint_off UNUSEDSIGNAL */
  wire w_issued;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_skid #(
      .WIDTH(W_ENTRY_W)
  ) u_w_slice (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(w_push),
      .in_ready(w_in_ready),
      .in_data  (wq_mrg ? {mrg_m_wlast, mrg_m_wstrb, mrg_m_wdata} :
                          {cmd_m_wlast, cmd_m_wstrb, cmd_m_wdata}),
      .out_valid(mp_wvalid),
      .out_ready(mg_wready),
      .out_data(w_head),
      .out_taken(w_issued)
  );

  assign mp_wdata = w_head[M_DATA_W-1:0];
  assign mp_wstrb = w_head[M_DATA_W+:M_STRB_W];
  assign mp_wlast = w_head[W_ENTRY_W-1];
  assign mp_cmd_wready = wq_valid && !wq_mrg && w_in_ready;
  assign mp_mrg_wready = wq_valid && wq_mrg && w_in_ready;

  // B ROUTING
  reg b_valid_s1;
  reg [M_ID_W-1:0] b_id_s1;
  reg [1:0] b_resp_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_s1 <= 1'b0;
    end else begin
      b_valid_s1 <= mg_bvalid;
    end
  end

  always @(posedge clk) begin
    b_id_s1   <= mg_bid;
    b_resp_s1 <= mg_bresp;
  end

  wire b_taken = b_valid_s1 && live_s1;

  assign mp_cmd_bvalid = b_taken && (b_id_s1 == M_ID_CMD);
  assign mp_mrg_bvalid = b_taken && (b_id_s1 == M_ID_MRG);
  assign mp_cmd_bresp  = b_resp_s1;
  assign mp_mrg_bresp  = b_resp_s1;

  // OUTSTANDING COUNTS
  // A request is counted in the cycle after its handshake, which is never
  // later than its first response is routed.
  reg [OUTST_W-1:0] outst_rd_q;
  reg [OUTST_W-1:0] outst_wr_q;

  wire rd_issue = ar_issued;
  wire rd_retire = r_taken && r_last_s1;
  wire wr_issue = aw_issued;
  wire wr_retire = b_taken;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outst_rd_q <= {OUTST_W{1'b0}};
      outst_wr_q <= {OUTST_W{1'b0}};
    end else begin
      case ({
        rd_issue, rd_retire
      })
        2'b10:   outst_rd_q <= outst_rd_q + 1'b1;
        2'b01:   outst_rd_q <= outst_rd_q - 1'b1;
        default: outst_rd_q <= outst_rd_q;
      endcase
      case ({
        wr_issue, wr_retire
      })
        2'b10:   outst_wr_q <= outst_wr_q + 1'b1;
        2'b01:   outst_wr_q <= outst_wr_q - 1'b1;
        default: outst_wr_q <= outst_wr_q;
      endcase
    end
  end

  assign mp_outst_rd = outst_rd_q;
  assign mp_outst_wr = outst_wr_q;

endmodule
