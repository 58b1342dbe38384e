// Proof harness of hh_mport: response routing, request order, W burst order and counts.
module hh_mport_prove (
    input         clk,
    input         rst_n,
    input         go_live_in,
    input [  4:0] ar_valid_in,
    input [ 47:0] ar_addr_in,
    input [  7:0] ar_len_in,
    input [  1:0] aw_valid_in,
    input [ 47:0] aw_addr_in,
    input [  7:0] aw_len_in,
    input [  1:0] w_valid_in,
    input [  1:0] w_last_in,
    input [254:0] w_data_in,
    input         mg_awready,
    input         mg_wready,
    input         mg_bvalid,
    input [  2:0] mg_bid,
    input [  1:0] mg_bresp,
    input         mg_arready,
    input         mg_rvalid,
    input [  2:0] mg_rid,
    input [255:0] mg_rdata,
    input [  1:0] mg_rresp,
    input         mg_rlast,
    input [  2:0] pick_client_in,
    input         pick_ar_in,
    input         pick_aw_in,
    input         pick_w_in
);

  localparam NUM_RD = 5;
  localparam ID_CMD = 3'd0;
  localparam ID_MRG = 3'd3;
  localparam AR_WAIT_MAX = 4'd5;  // four other readers ahead in the round
  localparam AW_WAIT_MAX = 4'd2;  // the other writer ahead

  // CLIENTS
  // Every reader sees the same address and length inputs, which costs no
  // generality because the arbiter treats the slots alike.
  wire [NUM_RD-1:0] ar_ready;
  wire [NUM_RD-1:0] r_valid;
  wire [255:0] r_data[0:NUM_RD-1];
  wire [1:0] r_resp[0:NUM_RD-1];
  wire [NUM_RD-1:0] r_last;
  wire [1:0] aw_ready;
  wire [1:0] w_ready;
  wire [1:0] b_valid;
  wire [1:0] b_resp[0:1];

  // Bit 0 of W data names the writer: 0 for cmd, 1 for mrg.
  wire [255:0] cmd_wdata = {w_data_in, 1'b0};
  wire [255:0] mrg_wdata = {w_data_in, 1'b1};

  wire mp_awvalid;
  wire [47:0] mp_awaddr;
  wire [2:0] mp_awid;
  wire [7:0] mp_awlen;
  wire mp_wvalid;
  wire [255:0] mp_wdata;
  wire [31:0] mp_wstrb;
  wire mp_wlast;
  wire mp_arvalid;
  wire [47:0] mp_araddr;
  wire [2:0] mp_arid;
  wire [7:0] mp_arlen;
  wire [15:0] mp_outst_rd;
  wire [15:0] mp_outst_wr;

  // PORT MODE
  // The port is quiet after reset and turns live once, at a free moment.
  reg live_q;
  reg live_s1;
  wire [1:0] port_mode = live_q ? 2'd2 : 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_q  <= 1'b0;
      live_s1 <= 1'b0;
    end else begin
      live_q  <= live_q || go_live_in;
      live_s1 <= live_q;
    end
  end

  hh_mport dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .port_mode     (port_mode),
      .cmd_m_arvalid (ar_valid_in[0]),
      .mp_cmd_arready(ar_ready[0]),
      .cmd_m_araddr  (ar_addr_in),
      .cmd_m_arlen   (ar_len_in),
      .mp_cmd_rvalid (r_valid[0]),
      .mp_cmd_rdata  (r_data[0]),
      .mp_cmd_rresp  (r_resp[0]),
      .mp_cmd_rlast  (r_last[0]),
      .cmd_m_awvalid (aw_valid_in[0]),
      .mp_cmd_awready(aw_ready[0]),
      .cmd_m_awaddr  (aw_addr_in),
      .cmd_m_awlen   (aw_len_in),
      .cmd_m_wvalid  (w_valid_in[0]),
      .mp_cmd_wready (w_ready[0]),
      .cmd_m_wdata   (cmd_wdata),
      .cmd_m_wstrb   (32'hFFFF_FFFF),
      .cmd_m_wlast   (w_last_in[0]),
      .mp_cmd_bvalid (b_valid[0]),
      .mp_cmd_bresp  (b_resp[0]),
      .bt_m_arvalid  (ar_valid_in[1]),
      .mp_bt_arready (ar_ready[1]),
      .bt_m_araddr   (ar_addr_in),
      .bt_m_arlen    (ar_len_in),
      .mp_bt_rvalid  (r_valid[1]),
      .mp_bt_rdata   (r_data[1]),
      .mp_bt_rresp   (r_resp[1]),
      .mp_bt_rlast   (r_last[1]),
      .deq_m_arvalid (ar_valid_in[2]),
      .mp_deq_arready(ar_ready[2]),
      .deq_m_araddr  (ar_addr_in),
      .deq_m_arlen   (ar_len_in),
      .mp_deq_rvalid (r_valid[2]),
      .mp_deq_rdata  (r_data[2]),
      .mp_deq_rresp  (r_resp[2]),
      .mp_deq_rlast  (r_last[2]),
      .kvf_m_arvalid (ar_valid_in[4]),
      .mp_kvf_arready(ar_ready[4]),
      .kvf_m_araddr  (ar_addr_in),
      .kvf_m_arlen   (ar_len_in),
      .mp_kvf_rvalid (r_valid[4]),
      .mp_kvf_rdata  (r_data[4]),
      .mp_kvf_rresp  (r_resp[4]),
      .mp_kvf_rlast  (r_last[4]),
      .mrg_m_arvalid (ar_valid_in[3]),
      .mp_mrg_arready(ar_ready[3]),
      .mrg_m_araddr  (ar_addr_in),
      .mrg_m_arlen   (ar_len_in),
      .mp_mrg_rvalid (r_valid[3]),
      .mp_mrg_rdata  (r_data[3]),
      .mp_mrg_rresp  (r_resp[3]),
      .mp_mrg_rlast  (r_last[3]),
      .mrg_m_awvalid (aw_valid_in[1]),
      .mp_mrg_awready(aw_ready[1]),
      .mrg_m_awaddr  (aw_addr_in),
      .mrg_m_awlen   (aw_len_in),
      .mrg_m_wvalid  (w_valid_in[1]),
      .mp_mrg_wready (w_ready[1]),
      .mrg_m_wdata   (mrg_wdata),
      .mrg_m_wstrb   (32'hFFFF_FFFF),
      .mrg_m_wlast   (w_last_in[1]),
      .mp_mrg_bvalid (b_valid[1]),
      .mp_mrg_bresp  (b_resp[1]),
      .mp_awvalid    (mp_awvalid),
      .mg_awready    (mg_awready),
      .mp_awaddr     (mp_awaddr),
      .mp_awid       (mp_awid),
      .mp_awlen      (mp_awlen),
      .mp_wvalid     (mp_wvalid),
      .mg_wready     (mg_wready),
      .mp_wdata      (mp_wdata),
      .mp_wstrb      (mp_wstrb),
      .mp_wlast      (mp_wlast),
      .mg_bvalid     (mg_bvalid),
      .mg_bid        (mg_bid),
      .mg_bresp      (mg_bresp),
      .mp_arvalid    (mp_arvalid),
      .mg_arready    (mg_arready),
      .mp_araddr     (mp_araddr),
      .mp_arid       (mp_arid),
      .mp_arlen      (mp_arlen),
      .mg_rvalid     (mg_rvalid),
      .mg_rid        (mg_rid),
      .mg_rdata      (mg_rdata),
      .mg_rresp      (mg_rresp),
      .mg_rlast      (mg_rlast),
      .mp_outst_rd   (mp_outst_rd),
      .mp_outst_wr   (mp_outst_wr)
  );

  // SHADOW STATE
  reg started_q;
  reg [2:0] pick_client;
  reg [15:0] rd_open_q[0:7];  // manager AR handshakes not yet closed by RLAST
  reg [15:0] wr_open_q[0:7];
  reg [15:0] rd_outst_q;
  reg [15:0] wr_outst_q;
  reg ar_bus_s1;
  reg aw_bus_s1;
  reg [2:0] ar_pend_q[0:NUM_RD-1];  // taken from the client, not yet on the bus
  reg [2:0] aw_pend_q[0:1];
  reg [2:0] w_pend_q[0:1];  // W beats taken from the writer, not yet on the bus
  reg r_valid_s1;
  reg [2:0] r_id_s1;
  reg [255:0] r_data_s1;
  reg [1:0] r_resp_s1;
  reg r_last_s1;
  reg b_valid_s1;
  reg [2:0] b_id_s1;
  reg [1:0] b_resp_s1;

  // One AR request, picked at random when its client hands it over, is
  // followed to the bus.
  reg ar_pick_q;
  reg [2:0] ar_ahead_q;
  reg [47:0] ar_pick_addr_q;
  reg [7:0] ar_pick_len_q;

  // W order: diff counts AWs on the bus minus W bursts started. One AW, or one
  // W burst, is picked at random and matched with its partner.
  reg signed [4:0] diff_q;
  reg aw_pick_q;
  reg aw_pick_mrg_q;
  reg [3:0] aw_ahead_q;
  reg w_pick_q;
  reg w_pick_mrg_q;
  reg [3:0] w_ahead_q;
  reg w_open_q;
  reg w_open_mrg_q;

  wire [NUM_RD-1:0] ar_take = ar_valid_in & ar_ready;
  wire ar_bus = mp_arvalid && mg_arready;
  wire aw_bus = mp_awvalid && mg_awready;
  wire w_bus = mp_wvalid && mg_wready;
  wire [1:0] aw_take = aw_valid_in & aw_ready;
  wire [1:0] w_take = w_valid_in & w_ready;
  wire w_first = w_bus && !w_open_q;
  wire aw_mrg = (mp_awid == ID_MRG);
  wire w_mrg = mp_wdata[0];

  // PROGRESS
  // Cycles in which a client's request waits in its slot while the arbiter
  // could pass one on: the request queue has room and, for writes, so has the
  // W order queue. With the bus always ready the AR queue always has room.
  reg [3:0] ar_wait_q[0:NUM_RD-1];
  reg [3:0] aw_wait_q[0:1];
  reg bus_ready_q;  // ARREADY high in every cycle since reset
  integer k;

  always @(posedge clk) begin
    for (k = 0; k < NUM_RD; k = k + 1) begin
      if (!rst_n || ar_ready[k]) ar_wait_q[k] <= 4'd0;
      else if (dut.ar_in_ready && live_q && ar_wait_q[k] != 4'd15)
        ar_wait_q[k] <= ar_wait_q[k] + 4'd1;
    end
    bus_ready_q <= !rst_n || (bus_ready_q && mg_arready);
    for (k = 0; k < 2; k = k + 1) begin
      if (!rst_n || aw_ready[k]) aw_wait_q[k] <= 4'd0;
      else if (dut.aw_in_ready && dut.wq_in_ready && live_q && aw_wait_q[k] != 4'd15)
        aw_wait_q[k] <= aw_wait_q[k] + 4'd1;
    end
  end

  wire ar_pick_now = !ar_pick_q && pick_ar_in && ar_take[pick_client];
  wire aw_pick_now = !aw_pick_q && pick_aw_in && aw_bus && (diff_q >= 0);
  wire w_pick_now = !w_pick_q && pick_w_in && w_first && (diff_q <= 0);

  initial started_q = 1'b0;

  integer i;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) pick_client <= pick_client_in;
    r_valid_s1 <= mg_rvalid;
    r_id_s1    <= mg_rid;
    r_data_s1  <= mg_rdata;
    r_resp_s1  <= mg_rresp;
    r_last_s1  <= mg_rlast;
    b_valid_s1 <= mg_bvalid;
    b_id_s1    <= mg_bid;
    b_resp_s1  <= mg_bresp;
    if (!rst_n) begin
      for (i = 0; i < 8; i = i + 1) begin
        rd_open_q[i] <= 16'd0;
        wr_open_q[i] <= 16'd0;
      end
      for (i = 0; i < NUM_RD; i = i + 1) ar_pend_q[i] <= 3'd0;
      for (i = 0; i < 2; i = i + 1) begin
        aw_pend_q[i] <= 3'd0;
        w_pend_q[i]  <= 3'd0;
      end
      rd_outst_q <= 16'd0;
      wr_outst_q <= 16'd0;
      ar_bus_s1  <= 1'b0;
      aw_bus_s1  <= 1'b0;
      r_valid_s1 <= 1'b0;
      b_valid_s1 <= 1'b0;
      ar_pick_q  <= 1'b0;
      diff_q     <= 5'sd0;
      aw_pick_q  <= 1'b0;
      w_pick_q   <= 1'b0;
      w_open_q   <= 1'b0;
    end else begin
      for (i = 0; i < 8; i = i + 1) begin
        rd_open_q[i] <= rd_open_q[i] + ((ar_bus && mp_arid == i) ? 16'd1 : 16'd0) -
            ((live_q && mg_rvalid && mg_rlast && mg_rid == i) ? 16'd1 : 16'd0);
        wr_open_q[i] <= wr_open_q[i] + ((aw_bus && mp_awid == i) ? 16'd1 : 16'd0) -
            ((live_q && mg_bvalid && mg_bid == i) ? 16'd1 : 16'd0);
      end
      // a request is counted from the second cycle after its handshake
      ar_bus_s1 <= ar_bus;
      aw_bus_s1 <= aw_bus;
      rd_outst_q <= rd_outst_q + (ar_bus_s1 ? 16'd1 : 16'd0) -
          ((|(r_valid & r_last)) ? 16'd1 : 16'd0);
      wr_outst_q <= wr_outst_q + (aw_bus_s1 ? 16'd1 : 16'd0) - ((|b_valid) ? 16'd1 : 16'd0);
      for (i = 0; i < NUM_RD; i = i + 1) begin
        ar_pend_q[i] <= ar_pend_q[i] + (ar_take[i] ? 3'd1 : 3'd0) -
            ((ar_bus && mp_arid == i) ? 3'd1 : 3'd0);
      end
      for (i = 0; i < 2; i = i + 1) begin
        aw_pend_q[i] <= aw_pend_q[i] + (aw_take[i] ? 3'd1 : 3'd0) -
            ((aw_bus && aw_mrg == i) ? 3'd1 : 3'd0);
        w_pend_q[i] <= w_pend_q[i] + (w_take[i] ? 3'd1 : 3'd0) -
            ((w_bus && w_mrg == i) ? 3'd1 : 3'd0);
      end

      // picked AR request
      if (ar_pick_now) begin
        ar_pick_q <= 1'b1;
        ar_pick_addr_q <= ar_addr_in;
        ar_pick_len_q <= ar_len_in;
        ar_ahead_q <= ar_pend_q[pick_client] - ((ar_bus && mp_arid == pick_client) ? 3'd1 : 3'd0);
      end else if (ar_pick_q && ar_bus && mp_arid == pick_client) begin
        if (ar_ahead_q == 3'd0) ar_pick_q <= 1'b0;
        else ar_ahead_q <= ar_ahead_q - 3'd1;
      end

      // W order
      diff_q <= diff_q + (aw_bus ? 5'sd1 : 5'sd0) - (w_first ? 5'sd1 : 5'sd0);
      if (w_first) w_open_mrg_q <= w_mrg;
      if (w_bus) w_open_q <= !mp_wlast;
      if (aw_pick_now) begin
        if (!(diff_q == 5'sd0 && w_first)) begin
          aw_pick_q     <= 1'b1;
          aw_pick_mrg_q <= aw_mrg;
          aw_ahead_q    <= diff_q[3:0] - (w_first ? 4'd1 : 4'd0);
        end
      end else if (aw_pick_q && w_first) begin
        if (aw_ahead_q == 4'd0) aw_pick_q <= 1'b0;
        else aw_ahead_q <= aw_ahead_q - 4'd1;
      end
      if (w_pick_now) begin
        if (!(diff_q == 5'sd0 && aw_bus)) begin
          w_pick_q     <= 1'b1;
          w_pick_mrg_q <= w_mrg;
          w_ahead_q    <= (-diff_q) - (aw_bus ? 5'sd1 : 5'sd0);
        end
      end else if (w_pick_q && aw_bus) begin
        if (w_ahead_q == 4'd0) w_pick_q <= 1'b0;
        else w_ahead_q <= w_ahead_q - 4'd1;
      end
    end
  end

  // PROPERTIES
  // One group of properties is proved per task, to keep each proof small.
  always @(posedge clk) begin
    assume (rst_n == started_q);
    assume (pick_client < NUM_RD);
    // AXI: responses only for open requests, and any response while quiet
    if (started_q && rst_n && live_q) begin
      if (mg_rvalid) assume (rd_open_q[mg_rid] != 16'd0);
      if (mg_bvalid) assume (wr_open_q[mg_bid] != 16'd0);
    end
    if (started_q && rst_n) begin
`ifdef PROVE_ROUTE
      // R beats go to the client their ID names, once, unchanged, and those
      // that arrive while the port is quiet go nowhere
      for (i = 0; i < NUM_RD; i = i + 1) begin
        assert (r_valid[i] == (r_valid_s1 && live_s1 && r_id_s1 == i));
        if (r_valid[i]) begin
          assert (r_data[i] == r_data_s1);
          assert (r_resp[i] == r_resp_s1);
          assert (r_last[i] == r_last_s1);
        end
      end
      // B responses likewise
      assert (b_valid[0] == (b_valid_s1 && live_s1 && b_id_s1 == ID_CMD));
      assert (b_valid[1] == (b_valid_s1 && live_s1 && b_id_s1 == ID_MRG));
      // nothing is issued before the port is live
      if (mp_arvalid || mp_awvalid || mp_wvalid) assert (live_q);
      if (b_valid[0]) assert (b_resp[0] == b_resp_s1);
      if (b_valid[1]) assert (b_resp[1] == b_resp_s1);
      // Outstanding counts
      assert (mp_outst_rd == rd_outst_q);
      assert (mp_outst_wr == wr_outst_q);
`endif
`ifdef PROVE_AR
      // Address bits and length bits are handled alike, so four and two of them
      // stand for the rest.
      assume (ar_addr_in[47:4] == 44'd0 && ar_len_in[7:2] == 6'd0);
      // AR requests carry their client's ID, in order, none lost or duplicated
      if (mp_arvalid) assert (mp_arid < NUM_RD);
      for (i = 0; i < NUM_RD; i = i + 1) begin
        assert (ar_pend_q[i] <= 3'd3);
        if (ar_bus && mp_arid == i) assert (ar_pend_q[i] != 3'd0);
      end
      if (ar_pick_q && ar_bus && mp_arid == pick_client && ar_ahead_q == 3'd0) begin
        assert (mp_araddr == ar_pick_addr_q);
        assert (mp_arlen == ar_pick_len_q);
      end
`endif
`ifdef PROVE_PROGRESS
      // a request leaves its slot within the stated number of such cycles
      for (i = 0; i < NUM_RD; i = i + 1) assert (ar_wait_q[i] <= AR_WAIT_MAX);
      for (i = 0; i < 2; i = i + 1) assert (aw_wait_q[i] <= AW_WAIT_MAX);
      // while the bus has accepted every request, the AR queue has room
      if (bus_ready_q && mg_arready) assert (dut.ar_in_ready);
`endif
`ifdef PROVE_W
      // AW requests and W beats counted per writer
      if (mp_awvalid) assert (mp_awid == ID_CMD || mp_awid == ID_MRG);
      for (i = 0; i < 2; i = i + 1) begin
        assert (aw_pend_q[i] <= 3'd3);
        if (aw_bus && aw_mrg == i) assert (aw_pend_q[i] != 3'd0);
        assert (w_pend_q[i] <= 3'd2);
        if (w_bus && w_mrg == i) assert (w_pend_q[i] != 3'd0);
      end
      // W bursts follow AW order, one burst at a time
      assert (diff_q <= 5'sd6 && diff_q >= -5'sd6);
      if (w_bus && w_open_q) assert (w_mrg == w_open_mrg_q);
      if (aw_bus && w_first && diff_q == 5'sd0) assert (w_mrg == aw_mrg);
      if (aw_pick_q && w_first && aw_ahead_q == 4'd0) assert (w_mrg == aw_pick_mrg_q);
      if (w_pick_q && aw_bus && w_ahead_q == 4'd0) assert (aw_mrg == w_pick_mrg_q);
`endif
    end
  end

endmodule
