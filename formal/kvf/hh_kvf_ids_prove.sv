// Proof harness of hh_kvf_port: read IDs held once, and every beat stored once in its own slot.
module hh_kvf_ids_prove (
    input        clk,
    input        rst_n,
    input [47:0] pool_base,
    input [ 3:0] abort_vec,
    input        burst_valid,
    input [63:0] burst,
    input        arready,
    input        rvalid,
    input [ 4:0] rid,
    input [ 1:0] rresp,
    input        rlast,
    input        rd_en,
    input [ 8:0] rd_addr,
    input        rd_clear
);

  localparam KV_IDS = 32;

  wire burst_pop;
  wire arvalid;
  wire [47:0] araddr;
  wire [4:0] arid;
  wire [7:0] arlen;
  wire rready;
  wire [1023:0] rd_data;
  wire [511:0] resident;
  wire err_valid;
  wire [1:0] err_tag;
  wire [23:0] outst_tag;
  wire [5:0] outst;
  wire ar_taken;
  wire [4:0] ar_taken_id;
  wire r_taken;
  wire [4:0] r_taken_id;

  // Each beat carries the slot that the ID table names for it on arrival,
  // counting a beat of its ID still in the capture register, so that the
  // lookup a cycle later and the store can be checked against it.
  wire [8:0] arrival_slot = dut.id_base_q[rid] + {4'd0, dut.id_count_q[rid]}
      + {8'd0, dut.cap_valid_q && (dut.cap_id_q == rid)};

  hh_kvf_port dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .pool_base  (pool_base),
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
      .rdata      ({1015'd0, arrival_slot}),
      .rresp      (rresp),
      .rlast      (rlast),
      .ar_taken   (ar_taken),
      .ar_taken_id(ar_taken_id),
      .r_taken    (r_taken),
      .r_taken_id (r_taken_id),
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

  // IDS HELD ON THE BUS
  // An ID is held from its AR handshake until the beat with RLAST is taken.
  // The port counts them one cycle late.
  reg started_q;
  reg [KV_IDS-1:0] held_q;
  reg [5:0] held_count_q;  // AR handshakes less RLAST beats
  reg [5:0] held_count_d1_q;

  wire ar_take = arvalid && arready;
  wire r_take = rvalid && rready;

  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      held_q          <= {KV_IDS{1'b0}};
      held_count_q    <= 6'd0;
      held_count_d1_q <= 6'd0;
    end else begin
      held_count_q <= held_count_q + (ar_take ? 6'd1 : 6'd0) - ((r_take && rlast) ? 6'd1 : 6'd0);
      held_count_d1_q <= held_count_q;
      if (r_take && rlast) held_q[rid] <= 1'b0;
      if (ar_take) held_q[arid] <= 1'b1;
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    assume (rst_n == started_q);
    if (started_q && rst_n) begin
      // the interconnect answers only IDs that are held
      if (rvalid) assume (held_q[rid]);
`ifdef PROVE_IDS
      // an ID is presented only when free
      if (arvalid) assert (!held_q[arid] || (r_take && rlast && rid == arid));
      if (ar_take) assert (!held_q[arid]);
`endif
`ifdef PROVE_STORE
      // a beat is stored in its own slot, never over a resident beat, and a
      // beat that cannot be stored at once always finds a queue entry
      if (dut.wr_valid) begin
        assert (dut.wr_data[8:0] == dut.wr_addr);
        assert (!dut.resident_q[dut.wr_addr]);
      end
      if (dut.skip_step) assert (!dut.resident_q[dut.skip_addr_q]);
      if (dut.park) assert (dut.park_found);
`endif
`ifdef PROVE_COUNT
      // the outstanding count is the number of bursts open on the bus
      assert (outst == held_count_d1_q);
`endif
    end
  end

endmodule
