// Protocol checker of the engine's AXI4-Lite register port.
module hh_axi_lite_chk #(
    parameter int ADDR_W = 12,
    parameter int DATA_W = 32
) (
    input logic                clk,
    input logic                rst_n,
    input logic                live,         // engine out of reset
    input logic                powered,      // past the first clock edge
    input logic                axl_awvalid,
    input logic                axl_awready,
    input logic [  ADDR_W-1:0] axl_awaddr,
    input logic                axl_wvalid,
    input logic                axl_wready,
    input logic [  DATA_W-1:0] axl_wdata,
    input logic [DATA_W/8-1:0] axl_wstrb,
    input logic                axl_bvalid,
    input logic                axl_bready,
    input logic [         1:0] axl_bresp,
    input logic                axl_arvalid,
    input logic                axl_arready,
    input logic [  ADDR_W-1:0] axl_araddr,
    input logic                axl_rvalid,
    input logic                axl_rready,
    input logic [  DATA_W-1:0] axl_rdata,
    input logic [         1:0] axl_rresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // RESET
  a_reset_idle :
  assert property (@(posedge clk) powered && !live |->
      !axl_awready && !axl_wready && !axl_arready && !axl_bvalid && !axl_rvalid)
  else $error("AXI-Lite: ready or response while the engine is in reset");

  // ENGINE SIDE
  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_bvalid && !axl_bready |=> axl_bvalid && $stable(
      axl_bresp
  ))
  else $error("AXI-Lite: B dropped or changed before BREADY");

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_rvalid && !axl_rready |=> axl_rvalid && $stable(
      {axl_rdata, axl_rresp}
  ))
  else $error("AXI-Lite: R dropped or changed before RREADY");

  a_b_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_bvalid |-> axl_bresp == RESP_OKAY || axl_bresp == RESP_SLVERR)
  else $error("AXI-Lite: BRESP %0d", axl_bresp);

  a_r_code :
  assert property (@(posedge clk) disable iff (!rst_n) axl_rvalid |-> axl_rresp == RESP_OKAY)
  else $error("AXI-Lite: RRESP %0d", axl_rresp);

  // HOST SIDE
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_awvalid && !axl_awready |=> axl_awvalid && $stable(
      axl_awaddr
  ))
  else $error("AXI-Lite: host changed AW before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_wvalid && !axl_wready |=> axl_wvalid && $stable(
      {axl_wdata, axl_wstrb}
  ))
  else $error("AXI-Lite: host changed W before WREADY");

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      axl_arvalid && !axl_arready |=> axl_arvalid && $stable(
      axl_araddr
  ))
  else $error("AXI-Lite: host changed AR before ARREADY");

  // COVER POINTS
  c_slverr :
  cover property (@(posedge clk) axl_bvalid && axl_bready && axl_bresp == RESP_SLVERR);

  c_first_cycle_access :
  cover property (@(posedge clk) live && !$past(live) && (axl_awvalid || axl_arvalid));

  c_read_write_same_cycle :
  cover property (@(posedge clk)
      axl_arvalid && axl_arready && axl_awvalid && axl_awready && axl_araddr == axl_awaddr);

  wire aw_fire = axl_awvalid && axl_awready;
  wire w_fire = axl_wvalid && axl_wready;
  wire ar_fire = axl_arvalid && axl_arready;

  c_read_after_write :
  cover property (@(posedge clk) $past(aw_fire) && ar_fire && axl_araddr == $past(axl_awaddr));

  c_first_cycle_handshake :
  cover property (@(posedge clk) live && !$past(live) && (aw_fire || w_fire || ar_fire));

  // RESPONSES FOLLOW REQUESTS
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned b_count;
  int unsigned ar_count;
  int unsigned r_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count <= 0;
      w_count  <= 0;
      b_count  <= 0;
      ar_count <= 0;
      r_count  <= 0;
    end else begin
      if (axl_bvalid && axl_bready) begin
        a_b_after_request :
        assert (aw_count > b_count && w_count > b_count)
        else $error("AXI-Lite: B with no write accepted");
        b_count <= b_count + 1;
      end
      if (axl_rvalid && axl_rready) begin
        a_r_after_request :
        assert (ar_count > r_count)
        else $error("AXI-Lite: R with no read accepted");
        r_count <= r_count + 1;
      end
      if (axl_awvalid && axl_awready) aw_count <= aw_count + 1;
      if (axl_wvalid && axl_wready) w_count <= w_count + 1;
      if (axl_arvalid && axl_arready) ar_count <= ar_count + 1;
    end
  end

endmodule
