// Simulation form of the hh_mport proofs: routing, request order, W burst order and counts.
module hh_mport_prop_chk (
    input logic clk,
    input logic rst_n,
    input logic [1:0] port_mode,

    input logic cmd_m_arvalid,
    input logic mp_cmd_arready,
    input logic [47:0] cmd_m_araddr,
    input logic [7:0] cmd_m_arlen,
    input logic bt_m_arvalid,
    input logic mp_bt_arready,
    input logic [47:0] bt_m_araddr,
    input logic [7:0] bt_m_arlen,
    input logic deq_m_arvalid,
    input logic mp_deq_arready,
    input logic [47:0] deq_m_araddr,
    input logic [7:0] deq_m_arlen,
    input logic mrg_m_arvalid,
    input logic mp_mrg_arready,
    input logic [47:0] mrg_m_araddr,
    input logic [7:0] mrg_m_arlen,
    input logic kvf_m_arvalid,
    input logic mp_kvf_arready,
    input logic [47:0] kvf_m_araddr,
    input logic [7:0] kvf_m_arlen,

    input logic mp_cmd_rvalid,
    input logic [255:0] mp_cmd_rdata,
    input logic [1:0] mp_cmd_rresp,
    input logic mp_cmd_rlast,
    input logic mp_bt_rvalid,
    input logic [255:0] mp_bt_rdata,
    input logic [1:0] mp_bt_rresp,
    input logic mp_bt_rlast,
    input logic mp_deq_rvalid,
    input logic [255:0] mp_deq_rdata,
    input logic [1:0] mp_deq_rresp,
    input logic mp_deq_rlast,
    input logic mp_mrg_rvalid,
    input logic [255:0] mp_mrg_rdata,
    input logic [1:0] mp_mrg_rresp,
    input logic mp_mrg_rlast,
    input logic mp_kvf_rvalid,
    input logic [255:0] mp_kvf_rdata,
    input logic [1:0] mp_kvf_rresp,
    input logic mp_kvf_rlast,

    input logic cmd_m_awvalid,
    input logic mp_cmd_awready,
    input logic mrg_m_awvalid,
    input logic mp_mrg_awready,
    input logic cmd_m_wvalid,
    input logic mp_cmd_wready,
    input logic [255:0] cmd_m_wdata,
    input logic [31:0] cmd_m_wstrb,
    input logic cmd_m_wlast,
    input logic mrg_m_wvalid,
    input logic mp_mrg_wready,
    input logic [255:0] mrg_m_wdata,
    input logic [31:0] mrg_m_wstrb,
    input logic mrg_m_wlast,
    input logic mp_cmd_bvalid,
    input logic [1:0] mp_cmd_bresp,
    input logic mp_mrg_bvalid,
    input logic [1:0] mp_mrg_bresp,

    input logic mp_awvalid,
    input logic mg_awready,
    input logic [2:0] mp_awid,
    input logic mp_wvalid,
    input logic mg_wready,
    input logic [255:0] mp_wdata,
    input logic [31:0] mp_wstrb,
    input logic mp_wlast,
    input logic mg_bvalid,
    input logic [2:0] mg_bid,
    input logic [1:0] mg_bresp,
    input logic mp_arvalid,
    input logic mg_arready,
    input logic [47:0] mp_araddr,
    input logic [2:0] mp_arid,
    input logic [7:0] mp_arlen,
    input logic mg_rvalid,
    input logic [2:0] mg_rid,
    input logic [255:0] mg_rdata,
    input logic [1:0] mg_rresp,
    input logic mg_rlast,

    input logic [15:0] mp_outst_rd,
    input logic [15:0] mp_outst_wr
);

  localparam NUM_RD = 5;
  localparam [2:0] ID_CMD = 3'd0;
  localparam [2:0] ID_BT = 3'd1;
  localparam [2:0] ID_DEQ = 3'd2;
  localparam [2:0] ID_MRG = 3'd3;
  localparam [2:0] ID_KVF = 3'd4;
  localparam W_BEAT_W = 1 + 32 + 256;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // CLIENT VIEWS
  logic [NUM_RD-1:0] ar_take;
  logic [55:0] ar_request[NUM_RD];
  logic [NUM_RD-1:0] r_valid;
  logic [258:0] r_beat[NUM_RD];

  assign ar_take[ID_CMD] = cmd_m_arvalid && mp_cmd_arready;
  assign ar_take[ID_BT] = bt_m_arvalid && mp_bt_arready;
  assign ar_take[ID_DEQ] = deq_m_arvalid && mp_deq_arready;
  assign ar_take[ID_MRG] = mrg_m_arvalid && mp_mrg_arready;
  assign ar_take[ID_KVF] = kvf_m_arvalid && mp_kvf_arready;
  assign ar_request[ID_CMD] = {cmd_m_arlen, cmd_m_araddr};
  assign ar_request[ID_BT] = {bt_m_arlen, bt_m_araddr};
  assign ar_request[ID_DEQ] = {deq_m_arlen, deq_m_araddr};
  assign ar_request[ID_MRG] = {mrg_m_arlen, mrg_m_araddr};
  assign ar_request[ID_KVF] = {kvf_m_arlen, kvf_m_araddr};
  assign r_valid[ID_CMD] = mp_cmd_rvalid;
  assign r_valid[ID_BT] = mp_bt_rvalid;
  assign r_valid[ID_DEQ] = mp_deq_rvalid;
  assign r_valid[ID_MRG] = mp_mrg_rvalid;
  assign r_valid[ID_KVF] = mp_kvf_rvalid;
  assign r_beat[ID_CMD] = {mp_cmd_rlast, mp_cmd_rresp, mp_cmd_rdata};
  assign r_beat[ID_BT] = {mp_bt_rlast, mp_bt_rresp, mp_bt_rdata};
  assign r_beat[ID_DEQ] = {mp_deq_rlast, mp_deq_rresp, mp_deq_rdata};
  assign r_beat[ID_MRG] = {mp_mrg_rlast, mp_mrg_rresp, mp_mrg_rdata};
  assign r_beat[ID_KVF] = {mp_kvf_rlast, mp_kvf_rresp, mp_kvf_rdata};

  wire live = (port_mode == 2'd2);
  wire ar_bus = mp_arvalid && mg_arready;
  wire aw_bus = mp_awvalid && mg_awready;
  wire w_bus = mp_wvalid && mg_wready;
  wire [1:0] aw_take = {mrg_m_awvalid && mp_mrg_awready, cmd_m_awvalid && mp_cmd_awready};
  wire [1:0] w_take = {mrg_m_wvalid && mp_mrg_wready, cmd_m_wvalid && mp_cmd_wready};

  // R AND B ROUTING
  // A response reaches its client a cycle after it arrives, and only if the
  // port was live when it arrived. Those of the quiet interval are dropped.
  for (genvar c = 0; c < NUM_RD; c++) begin : g_route
    a_r_to_client :
    assert property (live && mg_rvalid && mg_rid == c |=> r_valid[c] && r_beat[c] === $past(
        {mg_rlast, mg_rresp, mg_rdata}
    ));
    a_r_from_manager :
    assert property (r_valid[c] |-> $past(live && mg_rvalid && mg_rid == c));
  end

  a_b_to_cmd :
  assert property (live && mg_bvalid && mg_bid == ID_CMD |=> mp_cmd_bvalid && mp_cmd_bresp == $past(
      mg_bresp
  ));
  a_b_to_mrg :
  assert property (live && mg_bvalid && mg_bid == ID_MRG |=> mp_mrg_bvalid && mp_mrg_bresp == $past(
      mg_bresp
  ));
  a_b_from_manager :
  assert property (mp_cmd_bvalid || mp_mrg_bvalid |-> $past(
      live && mg_bvalid
  ) && !(mp_cmd_bvalid && mp_mrg_bvalid));

  // OUTSTANDING COUNTS
  // A request on the bus is counted from the second cycle after its handshake.
  logic [15:0] rd_outst_q;
  logic [15:0] wr_outst_q;
  logic ar_bus_q;
  logic aw_bus_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outst_q <= '0;
      wr_outst_q <= '0;
      ar_bus_q   <= 1'b0;
      aw_bus_q   <= 1'b0;
    end else begin
      ar_bus_q <= ar_bus;
      aw_bus_q <= aw_bus;
      rd_outst_q <= rd_outst_q + 16'(ar_bus_q) - 16'(|(r_valid & {
          mp_kvf_rlast, mp_mrg_rlast, mp_deq_rlast, mp_bt_rlast, mp_cmd_rlast
      }));
      wr_outst_q <= wr_outst_q + 16'(aw_bus_q) - 16'(mp_cmd_bvalid || mp_mrg_bvalid);
    end
  end

  a_outst_rd :
  assert property (mp_outst_rd == rd_outst_q);
  a_outst_wr :
  assert property (mp_outst_wr == wr_outst_q);

  // AR ORDER
  // Requests are queued per client and must reach the bus in order, unchanged,
  // under the client's own ID.
  logic [55:0] ar_queue[NUM_RD][$];
  logic ar_ok;

  always_comb begin
    ar_ok = 1'b0;
    if (mp_arid < NUM_RD) begin
      if (ar_queue[mp_arid].size() != 0) begin
        ar_ok = (ar_queue[mp_arid][0] === {mp_arlen, mp_araddr});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < NUM_RD; c++) ar_queue[c].delete();
    end else begin
      if (ar_bus && ar_queue[mp_arid].size() != 0) void'(ar_queue[mp_arid].pop_front());
      for (int c = 0; c < NUM_RD; c++) begin
        if (ar_take[c]) ar_queue[c].push_back(ar_request[c]);
      end
    end
  end

  a_ar_order :
  assert property (ar_bus |-> ar_ok);

  for (genvar c = 0; c < NUM_RD; c++) begin : g_ar_held
    a_ar_held :
    assert property (ar_queue[c].size() <= 3);
  end

  // AW AND W ORDER
  // Every W beat taken from a writer reaches the bus once, unchanged, and the
  // bursts reach it in AW order, one whole burst at a time. A burst that leads
  // its AW is matched when the AW arrives.
  logic [W_BEAT_W-1:0] w_queue[2][$];
  logic aw_writers[$];  // AWs on the bus whose burst has not started
  logic w_writers[$];  // bursts started ahead of their AW
  int aw_held[2];
  logic w_open_q;
  logic w_writer_q;
  logic w_writer;
  logic w_ok;
  logic aw_ok;
  wire [W_BEAT_W-1:0] w_beat = {mp_wlast, mp_wstrb, mp_wdata};
  wire aw_mrg = (mp_awid == ID_MRG);

  always_comb begin
    if (w_open_q) w_writer = w_writer_q;
    else if (aw_writers.size() != 0) w_writer = aw_writers[0];
    else if (w_queue[0].size() != 0 && w_queue[0][0] === w_beat) w_writer = 1'b0;
    else w_writer = 1'b1;
    w_ok = (w_queue[w_writer].size() != 0) && (w_queue[w_writer][0] === w_beat);
    aw_ok = (mp_awid == ID_CMD || mp_awid == ID_MRG) &&
        ((w_writers.size() == 0) || (w_writers[0] == aw_mrg));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_queue[0].delete();
      w_queue[1].delete();
      aw_writers.delete();
      w_writers.delete();
      aw_held[0] <= 0;
      aw_held[1] <= 0;
      w_open_q   <= 1'b0;
      w_writer_q <= 1'b0;
    end else begin
      if (aw_take[0]) aw_held[0] <= aw_held[0] + 1;
      if (aw_take[1]) aw_held[1] <= aw_held[1] + 1;
      if (aw_bus) begin
        aw_held[aw_mrg] <= aw_held[aw_mrg] - 1 + int'(aw_take[aw_mrg]);
        if (w_writers.size() != 0) void'(w_writers.pop_front());
        else aw_writers.push_back(aw_mrg);
      end
      if (w_bus) begin
        if (!w_open_q) begin
          if (aw_writers.size() != 0) void'(aw_writers.pop_front());
          else w_writers.push_back(w_writer);
        end
        w_open_q   <= !mp_wlast;
        w_writer_q <= w_writer;
        if (w_queue[w_writer].size() != 0) void'(w_queue[w_writer].pop_front());
      end
      if (w_take[0]) w_queue[0].push_back({cmd_m_wlast, cmd_m_wstrb, cmd_m_wdata});
      if (w_take[1]) w_queue[1].push_back({mrg_m_wlast, mrg_m_wstrb, mrg_m_wdata});
    end
  end

  a_w_order :
  assert property (w_bus |-> w_ok);
  a_aw_order :
  assert property (aw_bus |-> aw_ok);
  a_aw_held :
  assert property (aw_held[0] <= 3 && aw_held[1] <= 3 && aw_held[0] >= 0 && aw_held[1] >= 0);
  a_w_held :
  assert property (w_queue[0].size() <= 2 && w_queue[1].size() <= 2);
  a_w_lead :
  assert property (aw_writers.size() <= 6 && w_writers.size() <= 6);

endmodule

bind hh_mport hh_mport_prop_chk u_prop_chk (.*);
