// Directed cases of one reorder-buffer port: slots handed out again before their V read.
`timescale 1ns / 1ps

module tb;

  `include "hh_defs.vh"

  localparam int ROB_ADDR_W = $clog2(ROB_BEATS);
  localparam int B_LEN_LSB = TAG_W;
  localparam int B_ROB_LSB = B_LEN_LSB + KV_BURST_LOG2;
  localparam int B_OFFSET_LSB = B_ROB_LSB + ROB_ADDR_W;
  localparam int BURST_W = B_OFFSET_LSB + ADDR_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;

  logic [3:0] abort_vec = '0;
  logic burst_valid = 1'b0;
  logic burst_pop;
  logic [BURST_W-1:0] burst = '0;
  logic arvalid;
  logic arready = 1'b1;
  logic [47:0] araddr;
  logic [4:0] arid;
  logic [7:0] arlen;
  logic rvalid = 1'b0;
  logic rready;
  logic [4:0] rid = '0;
  logic [1023:0] rdata = '0;
  logic [1:0] rresp = '0;
  logic rlast = 1'b0;
  logic rd_en = 1'b0;
  logic [8:0] rd_addr = '0;
  logic rd_clear = 1'b0;
  logic [1023:0] rd_data;
  logic [511:0] resident;
  logic err_valid;
  logic [1:0] err_tag;
  logic [23:0] outst_tag;
  logic [5:0] outst;

  hh_kvf_port u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pool_base  (48'h0010_0000_0000),
      .abort_vec  (abort_vec),
      .burst_valid(burst_valid),
      .burst_pop  (burst_pop),
      .burst      (burst),
      .arvalid    (arvalid),
      .arready    (arready),
      .araddr     (araddr),
      .arid       (arid),
      .arlen      (arlen),
      .rvalid     (rvalid),
      .rready     (rready),
      .rid        (rid),
      .rdata      (rdata),
      .rresp      (rresp),
      .rlast      (rlast),
      .rd_en      (rd_en),
      .rd_addr    (rd_addr),
      .rd_clear   (rd_clear),
      .rd_data    (rd_data),
      .resident   (resident),
      .err_valid  (err_valid),
      .err_tag    (err_tag),
      .outst_tag  (outst_tag),
      .outst      (outst)
  );

  int errors = 0;
  logic [4:0] last_arid;
  always @(posedge clk) if (arvalid && arready) last_arid <= arid;
  task automatic fail(string msg);
    errors++;
    $error("%s", msg);
  endtask

  // Burst record: tag, length - 1, reorder-buffer slot, address offset.
  task automatic push_burst(int tag, int len, int slot);
    @(negedge clk);
    burst = '0;
    burst[TAG_W-1:0] = TAG_W'(tag);
    burst[B_LEN_LSB+:KV_BURST_LOG2] = KV_BURST_LOG2'(len);
    burst[B_ROB_LSB+:ROB_ADDR_W] = ROB_ADDR_W'(slot);
    burst[B_OFFSET_LSB+:ADDR_W] = ADDR_W'(48'h1000);
    burst_valid = 1'b1;

    // Inputs change at the falling edge, and the handshake is looked at there.
    #0.1;
    while (!burst_pop) begin
      @(negedge clk);
      #0.1;
    end
    @(posedge clk);
    #0.1 burst_valid = 1'b0;
  endtask

  task automatic return_beat(int id, logic [1023:0] data, bit last);
    @(negedge clk);
    rvalid = 1'b1;
    rid = id;
    rdata = data;
    rlast = last;
    #0.1;
    while (!rready) begin
      @(negedge clk);
      #0.1;
    end
    @(posedge clk);
    #0.1 rvalid = 1'b0;
  endtask

  // The read data is registered twice: it is valid after the second edge.
  task automatic read_slot(int slot, bit clear, output logic [1023:0] data);
    @(negedge clk);
    rd_en = 1'b1;
    rd_addr = slot;
    rd_clear = clear;
    @(posedge clk);
    #0.1 rd_en = 1'b0;
    rd_clear = 1'b0;
    @(posedge clk);
    #0.1 data = rd_data;
  endtask

  initial begin
    logic [1023:0] first = {32{32'hA5A5_0001}};
    logic [1023:0] second = {32{32'h5A5A_0002}};
    logic [1023:0] got;
    repeat (3) @(posedge clk);
    #0.1 rst_n = 1'b1;
    @(posedge clk);

    // A beat arrives for slot 0.
    push_burst(0, 0, 0);
    @(posedge clk);
    #0.1 return_beat(last_arid, first, 1'b1);
    repeat (4) @(posedge clk);
    if (!resident[0]) fail("slot 0 not resident after its beat");

    // Slot 0 is handed out again to a burst that returns at once. Its beat
    // must wait until the old one has been read out.
    push_burst(1, 0, 0);
    @(posedge clk);
    #0.1 return_beat(last_arid, second, 1'b1);
    repeat (6) @(posedge clk);
    read_slot(0, 1'b0, got);
    if (got !== first) fail("old beat overwritten before it was read");
    read_slot(0, 1'b1, got);
    if (got !== first) fail("old beat lost at its final read");
    repeat (4) @(posedge clk);
    if (!resident[0]) fail("new beat not written after the old one was read");
    read_slot(0, 1'b1, got);
    if (got !== second) fail("new beat differs");

    // A beat for slot 5, then slot 5 goes to a burst of an aborted job. The
    // skipped beat must wait for the old read, or the slot would read as empty.
    push_burst(2, 0, 5);
    @(posedge clk);
    #0.1 return_beat(last_arid, first, 1'b1);
    repeat (4) @(posedge clk);
    #0.1 abort_vec = 4'b0001;
    push_burst(0, 0, 5);
    repeat (10) @(posedge clk);
    read_slot(5, 1'b1, got);
    if (got !== first) fail("old beat of slot 5 differs");
    repeat (4) @(posedge clk);
    if (!resident[5]) fail("skipped beat of slot 5 not marked resident");
    #0.1 abort_vec = '0;

    repeat (4) @(posedge clk);
    if (outst != 0) fail("bursts left outstanding");
    if (errors == 0) $display("PASS port");
    else $error("FAIL port: %0d errors", errors);
    $finish;
  end

endmodule
