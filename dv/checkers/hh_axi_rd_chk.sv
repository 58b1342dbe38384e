// Protocol checker of one AXI4 read manager port of the engine.
module hh_axi_rd_chk #(
    parameter int ADDR_W = 48,
    parameter int ID_W = 5,
    parameter int DATA_W = 1024,
    parameter int SIZE = 7,  // log2 of the beat bytes
    parameter int MAX_OUTSTANDING = 32,
    parameter bit ONE_BURST_PER_ID = 1'b1,
    parameter bit RREADY_ALWAYS = 1'b0,
    parameter int BOUNDARY_BYTES = 4096,  // no burst crosses a multiple of it
    parameter string NAME = "K"
) (
    input logic              clk,
    input logic              rst_n,
    input logic              live,     // engine out of reset
    input logic              powered,  // past the first clock edge
    input logic              quiet,    // post-reset quiet interval
    input logic              arvalid,
    input logic              arready,
    input logic [ADDR_W-1:0] araddr,
    input logic [  ID_W-1:0] arid,
    input logic [       7:0] arlen,
    input logic [       2:0] arsize,
    input logic [       1:0] arburst,
    input logic              rvalid,
    input logic              rready,
    input logic [  ID_W-1:0] rid,
    input logic [DATA_W-1:0] rdata,
    input logic [       1:0] rresp,
    input logic              rlast
);

  localparam int NUM_IDS = 2 ** ID_W;
  localparam logic [1:0] BURST_INCR = 2'b01;
  localparam int BOUNDARY_W = $clog2(BOUNDARY_BYTES);

  // RESET AND QUIET INTERVAL
  a_reset_idle :
  assert property (@(posedge clk) powered && !live |-> !arvalid && !rready)
  else $error("%s: AR valid or R ready while the engine is in reset", NAME);

  a_quiet :
  assert property (@(posedge clk) quiet |-> !arvalid && rready)
  else $error("%s: request or R not ready in the post-reset quiet interval", NAME);

  if (RREADY_ALWAYS) begin : g_rready
    a_rready_high :
    assert property (@(posedge clk) live |-> rready)
    else $error("%s: RREADY low", NAME);
  end

  // AR CHANNEL
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {araddr, arid, arlen, arsize, arburst}
  ))
  else $error("%s: AR dropped or changed before ARREADY", NAME);

  a_ar_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arburst == BURST_INCR && arsize == 3'(SIZE) && araddr[SIZE-1:0] == '0)
  else $error("%s: AR at %h not INCR, size %0d or aligned", NAME, araddr, SIZE);

  a_ar_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 32'(araddr[BOUNDARY_W-1:0]) + ((32'(arlen) + 1) << SIZE) <= BOUNDARY_BYTES)
  else $error("%s: AR at %h length %0d crosses a %0d-byte boundary", NAME, araddr, arlen,
              BOUNDARY_BYTES);

  // R CHANNEL
  // Checks the memory model, which keeps running through the engine's reset.
  a_r_stable :
  assert property (@(posedge clk) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast}
  ))
  else $error("%s: R dropped or changed before RREADY", NAME);

  // COVER POINTS
  logic [ID_W-1:0] last_rid;
  logic last_open = 1'b0;  // the last beat taken did not end its burst
  wire interleaved = rvalid && rready && last_open && rid != last_rid;

  always @(posedge clk) begin
    if (rvalid && rready) begin
      last_rid  <= rid;
      last_open <= !rlast;
    end
  end

  c_interleaved :
  cover property (@(posedge clk) interleaved);

  c_backpressure :
  cover property (@(posedge clk) live && rvalid && !rready);

  c_error :
  cover property (@(posedge clk) rvalid && rready && rresp != 2'b00);

  c_quiet_response :
  cover property (@(posedge clk) quiet && rvalid && rready);

  c_first_cycle_response :
  cover property (@(posedge clk) live && !$past(live) && rvalid && rready);

  c_id_switch :
  cover property (@(posedge clk) rvalid && rready && $past(rvalid && rready) && rid != $past(rid));

  // OUTSTANDING BURSTS
  // Kept over the engine's reset, so that a response to a request issued before it
  // still matches its request.
  int unsigned outstanding[NUM_IDS];
  int unsigned beats[NUM_IDS];
  int unsigned total = 0;
  int unsigned burst_ids[$];
  int unsigned burst_lens[$];

  initial begin
    foreach (outstanding[i]) outstanding[i] = 0;
    foreach (beats[i]) beats[i] = 0;
  end

  c_stall_full :
  cover property (@(posedge clk) live && rvalid && !rready && total == MAX_OUTSTANDING);

  c_error_first_beat :
  cover property (@(posedge clk) rvalid && rready && rresp != 2'b00 && beats[rid] == 0 && !rlast);

  c_error_last_beat :
  cover property (@(posedge clk) rvalid && rready && rresp != 2'b00 && beats[rid] != 0 && rlast);

  always @(posedge clk) begin
    int index;
    if (rvalid && rready) begin
      index = -1;
      foreach (burst_ids[i]) begin
        if (burst_ids[i] == int'(rid)) begin
          index = i;
          break;
        end
      end
      a_r_outstanding :
      assert (index >= 0)
      else $error("%s: R beat with ID %0d, no burst outstanding", NAME, rid);
      if (index >= 0) begin
        a_r_last :
        assert (rlast == (beats[rid] == burst_lens[index]))
        else
          $error(
              "%s: RLAST %0b at beat %0d of ID %0d, ARLEN %0d",
              NAME,
              rlast,
              beats[rid],
              rid,
              burst_lens[index]
          );
        if (rlast || beats[rid] >= burst_lens[index]) begin
          burst_ids.delete(index);
          burst_lens.delete(index);
          outstanding[rid]--;
          total--;
          beats[rid] = 0;
        end else begin
          beats[rid]++;
        end
      end
    end

    if (arvalid && arready) begin
      if (ONE_BURST_PER_ID) begin
        a_ar_id_free :
        assert (outstanding[arid] == 0)
        else $error("%s: AR with ID %0d while a burst of it is outstanding", NAME, arid);
      end
      burst_ids.push_back(int'(arid));
      burst_lens.push_back(int'(arlen));
      outstanding[arid]++;
      total++;
      a_ar_limit :
      assert (total <= MAX_OUTSTANDING)
      else $error("%s: %0d bursts outstanding", NAME, total);
    end
  end

endmodule
