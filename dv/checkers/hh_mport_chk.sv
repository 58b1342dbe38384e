// Bound checker of the hh_mport handshakes, arbitration, W burst lengths and response IDs.
module hh_mport_chk (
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
    input logic kvf_m_arvalid,
    input logic mp_kvf_arready,
    input logic [47:0] kvf_m_araddr,
    input logic [7:0] kvf_m_arlen,
    input logic mrg_m_arvalid,
    input logic mp_mrg_arready,
    input logic [47:0] mrg_m_araddr,
    input logic [7:0] mrg_m_arlen,

    input logic cmd_m_awvalid,
    input logic mp_cmd_awready,
    input logic [47:0] cmd_m_awaddr,
    input logic [7:0] cmd_m_awlen,
    input logic mrg_m_awvalid,
    input logic mp_mrg_awready,
    input logic [47:0] mrg_m_awaddr,
    input logic [7:0] mrg_m_awlen,

    input logic mp_awvalid,
    input logic mg_awready,
    input logic [47:0] mp_awaddr,
    input logic [2:0] mp_awid,
    input logic [7:0] mp_awlen,
    input logic mp_wvalid,
    input logic mg_wready,
    input logic [255:0] mp_wdata,
    input logic mp_wlast,
    input logic mg_bvalid,
    input logic [2:0] mg_bid,
    input logic mp_arvalid,
    input logic mg_arready,
    input logic [47:0] mp_araddr,
    input logic [2:0] mp_arid,
    input logic [7:0] mp_arlen,
    input logic mg_rvalid,
    input logic [2:0] mg_rid,
    input logic mg_rlast,

    input logic aw_take,
    input logic aw_sel_mrg,
    input logic [7:0] aw_sel_len,
    input logic [4:0] slot_valid_q,
    input logic aw_cmd_q,
    input logic aw_mrg_q,
    input logic [4:0] ar_grant,
    input logic [2:0] wq_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Responses are checked only while the port is live, because those of the
  // quiet interval may answer requests issued before reset.
  wire live = (port_mode == 2'd2);

  // CLIENT REQUESTS HELD UNTIL TAKEN
  a_cmd_ar_hold :
  assert property (cmd_m_arvalid && !mp_cmd_arready |=> cmd_m_arvalid && $stable(
      cmd_m_araddr
  ) && $stable(
      cmd_m_arlen
  ));
  a_bt_ar_hold :
  assert property (bt_m_arvalid && !mp_bt_arready |=> bt_m_arvalid && $stable(
      bt_m_araddr
  ) && $stable(
      bt_m_arlen
  ));
  a_deq_ar_hold :
  assert property (deq_m_arvalid && !mp_deq_arready |=> deq_m_arvalid && $stable(
      deq_m_araddr
  ) && $stable(
      deq_m_arlen
  ));
  a_kvf_ar_hold :
  assert property (kvf_m_arvalid && !mp_kvf_arready |=> kvf_m_arvalid && $stable(
      kvf_m_araddr
  ) && $stable(
      kvf_m_arlen
  ));
  a_mrg_ar_hold :
  assert property (mrg_m_arvalid && !mp_mrg_arready |=> mrg_m_arvalid && $stable(
      mrg_m_araddr
  ) && $stable(
      mrg_m_arlen
  ));
  a_cmd_aw_hold :
  assert property (cmd_m_awvalid && !mp_cmd_awready |=> cmd_m_awvalid && $stable(
      cmd_m_awaddr
  ) && $stable(
      cmd_m_awlen
  ));
  a_mrg_aw_hold :
  assert property (mrg_m_awvalid && !mp_mrg_awready |=> mrg_m_awvalid && $stable(
      mrg_m_awaddr
  ) && $stable(
      mrg_m_awlen
  ));

  // MANAGER SIDE HELD UNTIL TAKEN
  a_ar_hold :
  assert property (mp_arvalid && !mg_arready |=> mp_arvalid && $stable(
      mp_araddr
  ) && $stable(
      mp_arid
  ) && $stable(
      mp_arlen
  ));
  a_aw_hold :
  assert property (mp_awvalid && !mg_awready |=> mp_awvalid && $stable(
      mp_awaddr
  ) && $stable(
      mp_awid
  ) && $stable(
      mp_awlen
  ));
  a_w_hold :
  assert property (mp_wvalid && !mg_wready |=> mp_wvalid && $stable(mp_wdata) && $stable(mp_wlast));

  // ONE GRANT A CYCLE
  a_ar_onehot :
  assert property ($onehot0(ar_grant));

  // ROUND ROBIN
  // A waiting reader sees at most one grant to each other reader before its own.
  // Requests are those waiting in the slots.
  int passed_over[5];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 5; i++) passed_over[i] <= 0;
    end else begin
      for (int i = 0; i < 5; i++) begin
        if (!slot_valid_q[i] || ar_grant[i]) passed_over[i] <= 0;
        else if (ar_grant != 5'd0) passed_over[i] <= passed_over[i] + 1;
      end
    end
  end

  for (genvar c = 0; c < 5; c++) begin : g_fair
    a_round_robin :
    assert property (passed_over[c] <= 4);
  end

  // Writers alternate while both wait.
  int aw_cmd_passed;
  int aw_mrg_passed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_cmd_passed <= 0;
      aw_mrg_passed <= 0;
    end else begin
      if (!aw_cmd_q || (aw_take && !aw_sel_mrg)) aw_cmd_passed <= 0;
      else if (aw_take) aw_cmd_passed <= aw_cmd_passed + 1;
      if (!aw_mrg_q || (aw_take && aw_sel_mrg)) aw_mrg_passed <= 0;
      else if (aw_take) aw_mrg_passed <= aw_mrg_passed + 1;
    end
  end

  a_aw_alternate :
  assert property (aw_cmd_passed <= 1 && aw_mrg_passed <= 1);

  // W ORDER QUEUE
  a_wq_depth :
  assert property (wq_count <= 3'd4);
  a_wq_room :
  assert property (aw_take |-> wq_count < 3'd4);

  // W BEATS MATCH AWLEN
  // Burst lengths are queued in grant order, which is also the W order.
  int unsigned wlen_queue[$];
  int unsigned wbeats;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wlen_queue.delete();
      wbeats <= 0;
    end else begin
      if (aw_take) begin
        wlen_queue.push_back(int'(aw_sel_len));
      end
      if (mp_wvalid && mg_wready) begin
        a_w_granted :
        assert (wlen_queue.size() > 0)
        else $error("W beat with no granted burst");
        if (wlen_queue.size() > 0) begin
          a_wlast_place :
          assert (mp_wlast == (wbeats == wlen_queue[0]))
          else $error("WLAST at beat %0d of a burst of AWLEN %0d", wbeats, wlen_queue[0]);
        end
        if (mp_wlast) begin
          wbeats <= 0;
          if (wlen_queue.size() > 0) void'(wlen_queue.pop_front());
        end else begin
          wbeats <= wbeats + 1;
        end
      end
    end
  end

  // RESPONSES BELONG TO OUTSTANDING REQUESTS
  int rd_outst[8];
  int wr_outst[8];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < 8; i++) begin
        rd_outst[i] <= 0;
        wr_outst[i] <= 0;
      end
    end else begin
      for (int i = 0; i < 8; i++) begin
        rd_outst[i] <= rd_outst[i] + ((mp_arvalid && mg_arready && mp_arid == i) ? 1 : 0) -
            ((live && mg_rvalid && mg_rlast && mg_rid == i) ? 1 : 0);
        wr_outst[i] <= wr_outst[i] + ((mp_awvalid && mg_awready && mp_awid == i) ? 1 : 0) -
            ((live && mg_bvalid && mg_bid == i) ? 1 : 0);
      end
    end
  end

  a_rid_known :
  assert property (live && mg_rvalid |-> rd_outst[mg_rid] > 0);
  a_bid_known :
  assert property (live && mg_bvalid |-> wr_outst[mg_bid] > 0);

  // NOTHING ISSUED BEFORE LIVE
  a_issue_live :
  assert property (mp_arvalid || mp_awvalid || mp_wvalid |-> live);

endmodule

bind hh_mport hh_mport_chk u_chk (.*);
