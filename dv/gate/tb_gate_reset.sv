// Reset of the synthesized engine from unknown state, with every control output checked.

module tb_gate_reset;

  `include "hh_defs.vh"

  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam int RESET_CYCLES = 8;
  localparam int RELEASE_EDGES = 2;  // rising edges from release to leaving reset
  localparam int CHECK_CYCLES = QUIET_CYCLES + 256;  // checked cycles after release
  localparam int HANDSHAKES = 14;  // ready and valid outputs
  localparam int CONTROLS = HANDSHAKES + 5;  // with irq, BRESP and RRESP

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  // ENGINE PORTS
  wire axl_awready;
  wire axl_wready;
  wire axl_bvalid;
  wire [1:0] axl_bresp;
  wire axl_arready;
  wire axl_rvalid;
  wire [AXL_DATA_W-1:0] axl_rdata;
  wire [1:0] axl_rresp;
  wire irq;
  wire axk_arvalid;
  wire [ADDR_W-1:0] axk_araddr;
  wire [KV_ID_W-1:0] axk_arid;
  wire [AXI_LEN_W-1:0] axk_arlen;
  wire [2:0] axk_arsize;
  wire [1:0] axk_arburst;
  wire axk_rready;
  wire axv_arvalid;
  wire [ADDR_W-1:0] axv_araddr;
  wire [KV_ID_W-1:0] axv_arid;
  wire [AXI_LEN_W-1:0] axv_arlen;
  wire [2:0] axv_arsize;
  wire [1:0] axv_arburst;
  wire axv_rready;
  wire axm_awvalid;
  wire [ADDR_W-1:0] axm_awaddr;
  wire [M_ID_W-1:0] axm_awid;
  wire [AXI_LEN_W-1:0] axm_awlen;
  wire [2:0] axm_awsize;
  wire [1:0] axm_awburst;
  wire axm_wvalid;
  wire [M_DATA_W-1:0] axm_wdata;
  wire [M_STRB_W-1:0] axm_wstrb;
  wire axm_wlast;
  wire axm_bready;
  wire axm_arvalid;
  wire [ADDR_W-1:0] axm_araddr;
  wire [M_ID_W-1:0] axm_arid;
  wire [AXI_LEN_W-1:0] axm_arlen;
  wire [2:0] axm_arsize;
  wire [1:0] axm_arburst;
  wire axm_rready;

  // ENGINE
  // Every input is idle and known: no request, every ready high, zero payload.
  hh_top u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .axl_awvalid(1'b0),
      .axl_awready(axl_awready),
      .axl_awaddr ({AXL_ADDR_W{1'b0}}),
      .axl_wvalid (1'b0),
      .axl_wready (axl_wready),
      .axl_wdata  ({AXL_DATA_W{1'b0}}),
      .axl_wstrb  ({(AXL_DATA_W / 8) {1'b0}}),
      .axl_bvalid (axl_bvalid),
      .axl_bready (1'b1),
      .axl_bresp  (axl_bresp),
      .axl_arvalid(1'b0),
      .axl_arready(axl_arready),
      .axl_araddr ({AXL_ADDR_W{1'b0}}),
      .axl_rvalid (axl_rvalid),
      .axl_rready (1'b1),
      .axl_rdata  (axl_rdata),
      .axl_rresp  (axl_rresp),
      .irq        (irq),
      .axk_arvalid(axk_arvalid),
      .axk_arready(1'b1),
      .axk_araddr (axk_araddr),
      .axk_arid   (axk_arid),
      .axk_arlen  (axk_arlen),
      .axk_arsize (axk_arsize),
      .axk_arburst(axk_arburst),
      .axk_rvalid (1'b0),
      .axk_rready (axk_rready),
      .axk_rid    ({KV_ID_W{1'b0}}),
      .axk_rdata  ({KV_DATA_W{1'b0}}),
      .axk_rresp  (2'b00),
      .axk_rlast  (1'b0),
      .axv_arvalid(axv_arvalid),
      .axv_arready(1'b1),
      .axv_araddr (axv_araddr),
      .axv_arid   (axv_arid),
      .axv_arlen  (axv_arlen),
      .axv_arsize (axv_arsize),
      .axv_arburst(axv_arburst),
      .axv_rvalid (1'b0),
      .axv_rready (axv_rready),
      .axv_rid    ({KV_ID_W{1'b0}}),
      .axv_rdata  ({KV_DATA_W{1'b0}}),
      .axv_rresp  (2'b00),
      .axv_rlast  (1'b0),
      .axm_awvalid(axm_awvalid),
      .axm_awready(1'b1),
      .axm_awaddr (axm_awaddr),
      .axm_awid   (axm_awid),
      .axm_awlen  (axm_awlen),
      .axm_awsize (axm_awsize),
      .axm_awburst(axm_awburst),
      .axm_wvalid (axm_wvalid),
      .axm_wready (1'b1),
      .axm_wdata  (axm_wdata),
      .axm_wstrb  (axm_wstrb),
      .axm_wlast  (axm_wlast),
      .axm_bvalid (1'b0),
      .axm_bready (axm_bready),
      .axm_bid    ({M_ID_W{1'b0}}),
      .axm_bresp  (2'b00),
      .axm_arvalid(axm_arvalid),
      .axm_arready(1'b1),
      .axm_araddr (axm_araddr),
      .axm_arid   (axm_arid),
      .axm_arlen  (axm_arlen),
      .axm_arsize (axm_arsize),
      .axm_arburst(axm_arburst),
      .axm_rvalid (1'b0),
      .axm_rready (axm_rready),
      .axm_rid    ({M_ID_W{1'b0}}),
      .axm_rdata  ({M_DATA_W{1'b0}}),
      .axm_rresp  (2'b00),
      .axm_rlast  (1'b0)
  );

  // CONTROL OUTPUTS
  // The ready and valid outputs come first, so that the reset rule can take them alone.
  wire [CONTROLS-1:0] control = {
    axm_rready,
    axm_arvalid,
    axm_bready,
    axm_wvalid,
    axm_awvalid,
    axv_rready,
    axv_arvalid,
    axk_rready,
    axk_arvalid,
    axl_rvalid,
    axl_arready,
    axl_bvalid,
    axl_wready,
    axl_awready,
    irq,
    axl_rresp,
    axl_bresp
  };

  wire [HANDSHAKES-1:0] handshake = control[CONTROLS-1-:HANDSHAKES];

  string control_names[CONTROLS] = '{
      "axl_bresp[0]",
      "axl_bresp[1]",
      "axl_rresp[0]",
      "axl_rresp[1]",
      "irq",
      "axl_awready",
      "axl_wready",
      "axl_bvalid",
      "axl_arready",
      "axl_rvalid",
      "axk_arvalid",
      "axk_rready",
      "axv_arvalid",
      "axv_rready",
      "axm_awvalid",
      "axm_wvalid",
      "axm_bready",
      "axm_arvalid",
      "axm_rready"
  };

  // DATA OUTPUTS
  // Unknown payload is counted and printed, but it is not a failure.
  wire [ADDR_W*3+M_DATA_W+M_STRB_W+AXL_DATA_W-1:0] payload = {
    axk_araddr, axv_araddr, axm_araddr, axm_wdata, axm_wstrb, axl_rdata
  };

  int errors = 0;
  int unknown_payload_cycles = 0;

  task automatic check_cycle(input string phase, input int cycle, input bit in_reset);
    for (int i = 0; i < CONTROLS; i++) begin
      if ($isunknown(control[i])) begin
        errors++;
        $error("%s cycle %0d: %s is %b", phase, cycle, control_names[i], control[i]);
      end
    end
    if (in_reset && {handshake, irq} !== '0) begin
      errors++;
      $error("%s cycle %0d: ready, valid or irq high in reset (%b %b)", phase, cycle, handshake,
             irq);
    end
    if ($isunknown(payload)) unknown_payload_cycles++;
  endtask

  // RESET AND CHECKS
  // The reset falls a quarter period after time 0, so that the asynchronous reset sees an
  // edge. Outputs are sampled at falling edges, after the rising edge has settled.
  initial begin
    rst_n = 1'bx;
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b0;
    for (int cycle = 1; cycle <= RESET_CYCLES; cycle++) begin
      @(negedge clk);
      check_cycle("reset", cycle, 1'b1);
    end

    @(posedge clk);
    #(CLOCK_PERIOD / 4);
    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_cycle("release", cycle, cycle <= RELEASE_EDGES);
    end

    $display("RESULT reset_cycles=%0d check_cycles=%0d", RESET_CYCLES, CHECK_CYCLES);
    $display("RESULT unknown_payload_cycles=%0d", unknown_payload_cycles);
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL: %0d unknown or active control outputs", errors);
    $finish;
  end

endmodule
