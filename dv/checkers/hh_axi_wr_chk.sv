// Protocol checker of the engine's AXI4 write manager port.
module hh_axi_wr_chk #(
    parameter int ADDR_W = 48,
    parameter int ID_W = 3,
    parameter int DATA_W = 256,
    parameter int SIZE = 5,  // log2 of the beat bytes
    parameter string NAME = "M"
) (
    input logic                clk,
    input logic                rst_n,
    input logic                live,     // engine out of reset
    input logic                powered,  // past the first clock edge
    input logic                quiet,    // post-reset quiet interval
    input logic                awvalid,
    input logic                awready,
    input logic [  ADDR_W-1:0] awaddr,
    input logic [    ID_W-1:0] awid,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic                wvalid,
    input logic                wready,
    input logic [  DATA_W-1:0] wdata,
    input logic [DATA_W/8-1:0] wstrb,
    input logic                wlast,
    input logic                bvalid,
    input logic                bready,
    input logic [    ID_W-1:0] bid,
    input logic [         1:0] bresp
);

  localparam int NUM_IDS = 2 ** ID_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int PAGE_BYTES = 4096;

  // RESET AND QUIET INTERVAL
  a_reset_idle :
  assert property (@(posedge clk) powered && !live |-> !awvalid && !wvalid && !bready)
  else $error("%s: AW or W valid or B ready while the engine is in reset", NAME);

  a_quiet :
  assert property (@(posedge clk) quiet |-> !awvalid && !wvalid && bready)
  else $error("%s: write or B not ready in the post-reset quiet interval", NAME);

  a_bready_high :
  assert property (@(posedge clk) live |-> bready)
  else $error("%s: BREADY low", NAME);

  // AW AND W CHANNELS
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awid, awlen, awsize, awburst}
  ))
  else $error("%s: AW dropped or changed before AWREADY", NAME);

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("%s: W dropped or changed before WREADY", NAME);

  a_aw_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awburst == BURST_INCR && awsize == 3'(SIZE) && awaddr[SIZE-1:0] == '0)
  else $error("%s: AW at %h not INCR, size %0d or aligned", NAME, awaddr, SIZE);

  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> 32'(awaddr[11:0]) + ((32'(awlen) + 1) << SIZE) <= PAGE_BYTES)
  else $error("%s: AW at %h length %0d crosses 4 KB", NAME, awaddr, awlen);

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> &wstrb)
  else $error("%s: WSTRB not all ones", NAME);

  // B CHANNEL
  a_b_stable :
  assert property (@(posedge clk) bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else $error("%s: B dropped or changed before BREADY", NAME);

  // COVER POINTS
  c_error :
  cover property (@(posedge clk) bvalid && bready && bresp != 2'b00);

  c_quiet_response :
  cover property (@(posedge clk) quiet && bvalid && bready);

  c_first_cycle_response :
  cover property (@(posedge clk) live && !$past(live) && bvalid && bready);

  // BURST MATCHING
  // AWs and W bursts pair in order. A burst cut by the engine's reset is dropped with
  // its AW, as the memory model does, while finished bursts still await their B.
  int unsigned aw_ids[$];
  int unsigned aw_lens[$];
  int unsigned w_counts[$];
  int unsigned w_beats = 0;
  int unsigned b_pending[NUM_IDS];

  initial foreach (b_pending[i]) b_pending[i] = 0;

  c_w_before_aw :
  cover property (@(posedge clk) live && wvalid && wready && !(awvalid && awready) &&
      aw_lens.size() == w_counts.size());

  always @(posedge clk) begin
    int unsigned id;
    int unsigned len;
    int unsigned count;

    if (!rst_n) begin
      aw_ids.delete();
      aw_lens.delete();
      w_counts.delete();
      w_beats = 0;
    end else begin
      if (bvalid && bready) begin
        a_b_outstanding :
        assert (b_pending[bid] > 0)
        else $error("%s: B with ID %0d, no write awaiting a response", NAME, bid);
        if (b_pending[bid] > 0) b_pending[bid]--;
      end

      if (awvalid && awready) begin
        aw_ids.push_back(int'(awid));
        aw_lens.push_back(int'(awlen));
      end

      if (wvalid && wready) begin
        w_beats++;
        if (aw_lens.size() > w_counts.size()) begin
          a_w_length :
          assert (w_beats <= aw_lens[w_counts.size()] + 1)
          else $error("%s: W burst runs past AWLEN %0d", NAME, aw_lens[w_counts.size()]);
        end
        if (wlast) begin
          w_counts.push_back(w_beats);
          w_beats = 0;
        end
      end

      while (aw_lens.size() > 0 && w_counts.size() > 0) begin
        id = aw_ids.pop_front();
        len = aw_lens.pop_front();
        count = w_counts.pop_front();
        a_w_last :
        assert (count == len + 1)
        else $error("%s: WLAST after %0d beats, AWLEN %0d", NAME, count, len);
        b_pending[id]++;
      end
    end
  end

endmodule
