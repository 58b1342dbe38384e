// Top-level testbench: the engine between the host model and the memory model.

module tb_top;

  import tb_pkg::*;

  `include "hh_defs.vh"

  localparam realtime CLOCK_PERIOD = 3.0ns;

  // CLOCK AND RESET
  logic clk = 1'b0;
  wire  eng_rst_n;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // ENGINE PORTS
  wire axl_awvalid;
  wire axl_awready;
  wire [AXL_ADDR_W-1:0] axl_awaddr;
  wire axl_wvalid;
  wire axl_wready;
  wire [AXL_DATA_W-1:0] axl_wdata;
  wire [AXL_DATA_W/8-1:0] axl_wstrb;
  wire axl_bvalid;
  wire axl_bready;
  wire [1:0] axl_bresp;
  wire axl_arvalid;
  wire axl_arready;
  wire [AXL_ADDR_W-1:0] axl_araddr;
  wire axl_rvalid;
  wire axl_rready;
  wire [AXL_DATA_W-1:0] axl_rdata;
  wire [1:0] axl_rresp;
  wire irq;
  wire axk_arvalid;
  wire axk_arready;
  wire [ADDR_W-1:0] axk_araddr;
  wire [KV_ID_W-1:0] axk_arid;
  wire [AXI_LEN_W-1:0] axk_arlen;
  wire [2:0] axk_arsize;
  wire [1:0] axk_arburst;
  wire axk_rvalid;
  wire axk_rready;
  wire [KV_ID_W-1:0] axk_rid;
  wire [KV_DATA_W-1:0] axk_rdata;
  wire [1:0] axk_rresp;
  wire axk_rlast;
  wire axv_arvalid;
  wire axv_arready;
  wire [ADDR_W-1:0] axv_araddr;
  wire [KV_ID_W-1:0] axv_arid;
  wire [AXI_LEN_W-1:0] axv_arlen;
  wire [2:0] axv_arsize;
  wire [1:0] axv_arburst;
  wire axv_rvalid;
  wire axv_rready;
  wire [KV_ID_W-1:0] axv_rid;
  wire [KV_DATA_W-1:0] axv_rdata;
  wire [1:0] axv_rresp;
  wire axv_rlast;
  wire axm_awvalid;
  wire axm_awready;
  wire [ADDR_W-1:0] axm_awaddr;
  wire [M_ID_W-1:0] axm_awid;
  wire [AXI_LEN_W-1:0] axm_awlen;
  wire [2:0] axm_awsize;
  wire [1:0] axm_awburst;
  wire axm_wvalid;
  wire axm_wready;
  wire [M_DATA_W-1:0] axm_wdata;
  wire [M_STRB_W-1:0] axm_wstrb;
  wire axm_wlast;
  wire axm_bvalid;
  wire axm_bready;
  wire [M_ID_W-1:0] axm_bid;
  wire [1:0] axm_bresp;
  wire axm_arvalid;
  wire axm_arready;
  wire [ADDR_W-1:0] axm_araddr;
  wire [M_ID_W-1:0] axm_arid;
  wire [AXI_LEN_W-1:0] axm_arlen;
  wire [2:0] axm_arsize;
  wire [1:0] axm_arburst;
  wire axm_rvalid;
  wire axm_rready;
  wire [M_ID_W-1:0] axm_rid;
  wire [M_DATA_W-1:0] axm_rdata;
  wire [1:0] axm_rresp;
  wire axm_rlast;

  // ENGINE
  hh_top u_dut (
      .clk        (clk),
      .rst_n      (eng_rst_n),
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
      .axl_rresp  (axl_rresp),
      .irq        (irq),
      .axk_arvalid(axk_arvalid),
      .axk_arready(axk_arready),
      .axk_araddr (axk_araddr),
      .axk_arid   (axk_arid),
      .axk_arlen  (axk_arlen),
      .axk_arsize (axk_arsize),
      .axk_arburst(axk_arburst),
      .axk_rvalid (axk_rvalid),
      .axk_rready (axk_rready),
      .axk_rid    (axk_rid),
      .axk_rdata  (axk_rdata),
      .axk_rresp  (axk_rresp),
      .axk_rlast  (axk_rlast),
      .axv_arvalid(axv_arvalid),
      .axv_arready(axv_arready),
      .axv_araddr (axv_araddr),
      .axv_arid   (axv_arid),
      .axv_arlen  (axv_arlen),
      .axv_arsize (axv_arsize),
      .axv_arburst(axv_arburst),
      .axv_rvalid (axv_rvalid),
      .axv_rready (axv_rready),
      .axv_rid    (axv_rid),
      .axv_rdata  (axv_rdata),
      .axv_rresp  (axv_rresp),
      .axv_rlast  (axv_rlast),
      .axm_awvalid(axm_awvalid),
      .axm_awready(axm_awready),
      .axm_awaddr (axm_awaddr),
      .axm_awid   (axm_awid),
      .axm_awlen  (axm_awlen),
      .axm_awsize (axm_awsize),
      .axm_awburst(axm_awburst),
      .axm_wvalid (axm_wvalid),
      .axm_wready (axm_wready),
      .axm_wdata  (axm_wdata),
      .axm_wstrb  (axm_wstrb),
      .axm_wlast  (axm_wlast),
      .axm_bvalid (axm_bvalid),
      .axm_bready (axm_bready),
      .axm_bid    (axm_bid),
      .axm_bresp  (axm_bresp),
      .axm_arvalid(axm_arvalid),
      .axm_arready(axm_arready),
      .axm_araddr (axm_araddr),
      .axm_arid   (axm_arid),
      .axm_arlen  (axm_arlen),
      .axm_arsize (axm_arsize),
      .axm_arburst(axm_arburst),
      .axm_rvalid (axm_rvalid),
      .axm_rready (axm_rready),
      .axm_rid    (axm_rid),
      .axm_rdata  (axm_rdata),
      .axm_rresp  (axm_rresp),
      .axm_rlast  (axm_rlast)
  );

  // HOST
  tb_host u_host (
      .clk        (clk),
      .eng_rst_n  (eng_rst_n),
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
      .axl_rresp  (axl_rresp),
      .irq        (irq)
  );

  // MEMORY
  tb_hbm u_hbm (
      .clk        (clk),
      .eng_rst_n  (eng_rst_n),
      .axk_arvalid(axk_arvalid),
      .axk_arready(axk_arready),
      .axk_araddr (axk_araddr),
      .axk_arid   (axk_arid),
      .axk_arlen  (axk_arlen),
      .axk_arsize (axk_arsize),
      .axk_arburst(axk_arburst),
      .axk_rvalid (axk_rvalid),
      .axk_rready (axk_rready),
      .axk_rid    (axk_rid),
      .axk_rdata  (axk_rdata),
      .axk_rresp  (axk_rresp),
      .axk_rlast  (axk_rlast),
      .axv_arvalid(axv_arvalid),
      .axv_arready(axv_arready),
      .axv_araddr (axv_araddr),
      .axv_arid   (axv_arid),
      .axv_arlen  (axv_arlen),
      .axv_arsize (axv_arsize),
      .axv_arburst(axv_arburst),
      .axv_rvalid (axv_rvalid),
      .axv_rready (axv_rready),
      .axv_rid    (axv_rid),
      .axv_rdata  (axv_rdata),
      .axv_rresp  (axv_rresp),
      .axv_rlast  (axv_rlast),
      .axm_awvalid(axm_awvalid),
      .axm_awready(axm_awready),
      .axm_awaddr (axm_awaddr),
      .axm_awid   (axm_awid),
      .axm_awlen  (axm_awlen),
      .axm_awsize (axm_awsize),
      .axm_awburst(axm_awburst),
      .axm_wvalid (axm_wvalid),
      .axm_wready (axm_wready),
      .axm_wdata  (axm_wdata),
      .axm_wstrb  (axm_wstrb),
      .axm_wlast  (axm_wlast),
      .axm_bvalid (axm_bvalid),
      .axm_bready (axm_bready),
      .axm_bid    (axm_bid),
      .axm_bresp  (axm_bresp),
      .axm_arvalid(axm_arvalid),
      .axm_arready(axm_arready),
      .axm_araddr (axm_araddr),
      .axm_arid   (axm_arid),
      .axm_arlen  (axm_arlen),
      .axm_arsize (axm_arsize),
      .axm_arburst(axm_arburst),
      .axm_rvalid (axm_rvalid),
      .axm_rready (axm_rready),
      .axm_rid    (axm_rid),
      .axm_rdata  (axm_rdata),
      .axm_rresp  (axm_rresp),
      .axm_rlast  (axm_rlast)
  );

  // CYCLE COUNT AND WATCHDOG
  always @(posedge clk) begin
    cycle <= cycle + 1;
    foreach (phase_cycle[i]) begin
      if (first_kv_cycle >= 0 && cycle == longint'(first_kv_cycle) + phase_cycle[i]) begin
        $display("hbm: read latency %0d to %0d from cycle %0d", phase_min[i], phase_max[i], cycle);
      end
    end
    if (settings_done && cycle >= timeout_cycles) begin
      $error("watchdog: case not finished after %0d cycles", cycle);
      $display("TB FAIL: watchdog after %0d cycles", cycle);
      $finish;
    end
  end

endmodule
