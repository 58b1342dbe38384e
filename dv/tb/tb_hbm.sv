// Memory model behind the K, V and M manager ports, over the shared sparse memory.

module tb_hbm (
    clk,
    eng_rst_n,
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

  input clk;
  input eng_rst_n;
  input axk_arvalid;
  output logic axk_arready;
  input [ADDR_W-1:0] axk_araddr;
  input [KV_ID_W-1:0] axk_arid;
  input [AXI_LEN_W-1:0] axk_arlen;
  input [2:0] axk_arsize;
  input [1:0] axk_arburst;
  output logic axk_rvalid;
  input axk_rready;
  output logic [KV_ID_W-1:0] axk_rid;
  output logic [KV_DATA_W-1:0] axk_rdata;
  output logic [1:0] axk_rresp;
  output logic axk_rlast;
  input axv_arvalid;
  output logic axv_arready;
  input [ADDR_W-1:0] axv_araddr;
  input [KV_ID_W-1:0] axv_arid;
  input [AXI_LEN_W-1:0] axv_arlen;
  input [2:0] axv_arsize;
  input [1:0] axv_arburst;
  output logic axv_rvalid;
  input axv_rready;
  output logic [KV_ID_W-1:0] axv_rid;
  output logic [KV_DATA_W-1:0] axv_rdata;
  output logic [1:0] axv_rresp;
  output logic axv_rlast;
  input axm_awvalid;
  output logic axm_awready;
  input [ADDR_W-1:0] axm_awaddr;
  input [M_ID_W-1:0] axm_awid;
  input [AXI_LEN_W-1:0] axm_awlen;
  input [2:0] axm_awsize;
  input [1:0] axm_awburst;
  input axm_wvalid;
  output logic axm_wready;
  input [M_DATA_W-1:0] axm_wdata;
  input [M_STRB_W-1:0] axm_wstrb;
  input axm_wlast;
  output logic axm_bvalid;
  input axm_bready;
  output logic [M_ID_W-1:0] axm_bid;
  output logic [1:0] axm_bresp;
  input axm_arvalid;
  output logic axm_arready;
  input [ADDR_W-1:0] axm_araddr;
  input [M_ID_W-1:0] axm_arid;
  input [AXI_LEN_W-1:0] axm_arlen;
  input [2:0] axm_arsize;
  input [1:0] axm_arburst;
  output logic axm_rvalid;
  input axm_rready;
  output logic [M_ID_W-1:0] axm_rid;
  output logic [M_DATA_W-1:0] axm_rdata;
  output logic [1:0] axm_rresp;
  output logic axm_rlast;

  // K AND V READ PORTS
  tb_hbm_rd #(
      .ADDR_W(ADDR_W),
      .ID_W  (KV_ID_W),
      .DATA_W(KV_DATA_W),
      .PORT  (0)
  ) u_k (
      .clk      (clk),
      .eng_rst_n(eng_rst_n),
      .arvalid  (axk_arvalid),
      .arready  (axk_arready),
      .araddr   (axk_araddr),
      .arid     (axk_arid),
      .arlen    (axk_arlen),
      .rvalid   (axk_rvalid),
      .rready   (axk_rready),
      .rid      (axk_rid),
      .rdata    (axk_rdata),
      .rresp    (axk_rresp),
      .rlast    (axk_rlast)
  );

  tb_hbm_rd #(
      .ADDR_W(ADDR_W),
      .ID_W  (KV_ID_W),
      .DATA_W(KV_DATA_W),
      .PORT  (1)
  ) u_v (
      .clk      (clk),
      .eng_rst_n(eng_rst_n),
      .arvalid  (axv_arvalid),
      .arready  (axv_arready),
      .araddr   (axv_araddr),
      .arid     (axv_arid),
      .arlen    (axv_arlen),
      .rvalid   (axv_rvalid),
      .rready   (axv_rready),
      .rid      (axv_rid),
      .rdata    (axv_rdata),
      .rresp    (axv_rresp),
      .rlast    (axv_rlast)
  );

  // M PORT
  tb_hbm_rd #(
      .ADDR_W(ADDR_W),
      .ID_W    (M_ID_W),
      .DATA_W  (M_DATA_W),
      .PORT    (2),
      .SCALE_ID(int'(M_ID_KVF))
  ) u_m_rd (
      .clk      (clk),
      .eng_rst_n(eng_rst_n),
      .arvalid  (axm_arvalid),
      .arready  (axm_arready),
      .araddr   (axm_araddr),
      .arid     (axm_arid),
      .arlen    (axm_arlen),
      .rvalid   (axm_rvalid),
      .rready   (axm_rready),
      .rid      (axm_rid),
      .rdata    (axm_rdata),
      .rresp    (axm_rresp),
      .rlast    (axm_rlast)
  );

  tb_hbm_wr #(
      .ADDR_W(ADDR_W),
      .ID_W  (M_ID_W),
      .DATA_W(M_DATA_W),
      .STREAM(3)
  ) u_m_wr (
      .clk      (clk),
      .eng_rst_n(eng_rst_n),
      .awvalid  (axm_awvalid),
      .awready  (axm_awready),
      .awaddr   (axm_awaddr),
      .awid     (axm_awid),
      .awlen    (axm_awlen),
      .wvalid   (axm_wvalid),
      .wready   (axm_wready),
      .wdata    (axm_wdata),
      .wstrb    (axm_wstrb),
      .wlast    (axm_wlast),
      .bvalid   (axm_bvalid),
      .bready   (axm_bready),
      .bid      (axm_bid),
      .bresp    (axm_bresp)
  );

endmodule
