// Proof harness of hh_kvf_port: read IDs held once, and every beat stored once in its own slot.
module hh_kvf_ids_prove (
    input        clk,
    input        rst_n,
    input [47:0] pool_base,
    input [ 3:0] abort_vec,
    input        burst_valid,
    input [62:0] burst,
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
  wire [3:0] arrival_count = dut.id_count_q[rid] + {3'd0, dut.cap_valid_q && (dut.cap_id_q == rid)};
  wire [8:0] arrival_slot = dut.id_base_q[rid] + {5'd0, arrival_count};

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

  integer i;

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

`ifdef PROVE_STORE
  // STORE CHECKS
  reg store_ok;

  always @(*) begin
    store_ok = 1'b1;
    // the lookup names the slot that the table named on arrival, and a beat
    // keeps its slot through the input register and the write queue
    if (dut.cap_valid_q && (dut.cap_data_q[8:0] != dut.r_addr)) store_ok = 1'b0;
    if (dut.in_valid_q && (dut.in_data_q[8:0] != dut.in_addr_q)) store_ok = 1'b0;
    for (i = 0; i < 6; i = i + 1) begin
      if (dut.wq_valid_q[i] && (dut.wq_data_q[i*1024+:9] != dut.wq_addr_q[i])) store_ok = 1'b0;
    end
    // a beat is stored in its own slot, never over a resident beat, and a
    // beat that cannot be stored at once always finds a queue entry
    if (dut.wr_valid && (dut.wr_data[8:0] != dut.wr_addr)) store_ok = 1'b0;
    if (dut.wr_valid && dut.resident_q[dut.wr_addr]) store_ok = 1'b0;
    if (dut.skip_step && dut.resident_q[dut.skip_addr_q]) store_ok = 1'b0;
    if (dut.park && !dut.park_found) store_ok = 1'b0;
  end

  // INDUCTION INVARIANTS
  // An ID held on the bus, presented, waiting in the skid register or named by
  // a beat in the capture register is never free, and the write queue has an
  // entry for every beat that may still reach it and a start within its depth.
  reg store_inv;
  reg [3:0] wq_used;
  wire [4:0] skid_id = dut.u_ar_slice.skid_data_q[$bits(araddr)+$bits(arlen)+:$bits(arid)];

  always @(*) begin
    store_inv = 1'b1;
    for (i = 0; i < KV_IDS; i = i + 1) begin
      if (held_q[i] && dut.id_free_q[i]) store_inv = 1'b0;
    end
    if (arvalid && (dut.id_free_q[arid] || held_q[arid])) store_inv = 1'b0;
    if (dut.u_ar_slice.skid_valid_q && (!arvalid || dut.id_free_q[skid_id]
        || held_q[skid_id] || (skid_id == arid)))
      store_inv = 1'b0;
    if (dut.cap_valid_q) begin
      if (dut.cap_last_q && (held_q[dut.cap_id_q] || dut.id_free_q[dut.cap_id_q])) store_inv = 1'b0;
      if (!dut.cap_last_q && !held_q[dut.cap_id_q]) store_inv = 1'b0;
      if (arvalid && (arid == dut.cap_id_q)) store_inv = 1'b0;
      if (dut.u_ar_slice.skid_valid_q && (skid_id == dut.cap_id_q)) store_inv = 1'b0;
    end
    if (dut.wq_start_q > 3'd5) store_inv = 1'b0;
    wq_used = 4'd0;
    for (i = 0; i < 6; i = i + 1) begin
      wq_used = wq_used + {3'd0, dut.wq_valid_q[i]};
    end
    if (wq_used + {3'd0, dut.in_valid_q} + {3'd0, dut.cap_valid_q} + {3'd0, dut.rready_q} > 4'd6)
      store_inv = 1'b0;
  end
`endif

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
      assert (store_ok);
      assert (store_inv);
`endif
`ifdef PROVE_COUNT
      // the outstanding count is the number of bursts open on the bus
      assert (outst == held_count_d1_q);
`endif
    end
  end

endmodule
