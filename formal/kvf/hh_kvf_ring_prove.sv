// Proof harness of scale-ring slot ownership in hh_kvf_scale at full size, one slot of one ring followed.
module hh_kvf_ring_prove (
    input        clk,
    input        rst_n,
    input [ 3:0] abort_vec,
    input [47:0] kscale_base,
    input [47:0] vscale_base,
    input        sreq_valid,
    input [62:0] sreq,
    input        mp_kvf_arready,
    input        mp_kvf_rvalid,
    input [ 1:0] mp_kvf_rresp,
    input        mp_kvf_rlast,
    input        scale_pop,
    input [ 7:0] slot_in,
    input        ring_in,
    input [ 6:0] entry_in
);

  `include "hh_defs.vh"

  localparam RING = SRING_BEATS;
  localparam RW = SRING_ADDR_W;  // ring slot
  localparam ROUTE_DEPTH = 128;
  localparam QW = 7;  // route entry
  localparam RUN_N_LSB = TAG_W;
  localparam RUN_SLOT_LSB = RUN_N_LSB + SRUN_N_W;

  // FOLLOWED SLOT STATES
  localparam [2:0] SLOT_FREE = 3'd0;
  localparam [2:0] SLOT_RESERVED = 3'd1;  // run taken, beat not yet issued or marked in
  localparam [2:0] SLOT_ISSUED = 3'd2;  // its burst is on the bus
  localparam [2:0] SLOT_ARRIVED = 3'd3;  // its beat is in the input register
  localparam [2:0] SLOT_FILLED = 3'd4;  // stored or marked in, not yet read

  wire sreq_pop;
  wire kvf_m_arvalid;
  wire [47:0] kvf_m_araddr;
  wire [7:0] kvf_m_arlen;
  wire skey_valid;
  wire [255:0] skey_data;
  wire sval_valid;
  wire [255:0] sval_data;
  wire sring_free_k;
  wire sring_free_v;
  wire err_valid;
  wire [1:0] err_tag;
  wire err_v;
  wire [31:0] outst_tag;
  wire rlast;

  reg started_q;
  reg [RW-1:0] slot;
  reg ring;  // 0 for K, 1 for V
  initial started_q = 1'b0;

  // One slot of one ring, chosen freely in the first cycle, is followed
  // through every reservation, which covers every slot of both rings.
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      slot <= slot_in;
      ring <= ring_in;
    end
  end

  always @(posedge clk) begin
    assume (rst_n == started_q);
  end

  hh_kvf_scale dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .abort_vec     (abort_vec),
      .kscale_base   (kscale_base),
      .vscale_base   (vscale_base),
      .sreq_valid    (sreq_valid),
      .sreq_pop      (sreq_pop),
      .sreq          (sreq),
      .kvf_m_arvalid (kvf_m_arvalid),
      .mp_kvf_arready(mp_kvf_arready),
      .kvf_m_araddr  (kvf_m_araddr),
      .kvf_m_arlen   (kvf_m_arlen),
      .mp_kvf_rvalid (mp_kvf_rvalid),
      .mp_kvf_rdata  (256'd0),
      .mp_kvf_rresp  (mp_kvf_rresp),
      .mp_kvf_rlast  (rlast),
      .scale_pop     (scale_pop),
      .skey_valid    (skey_valid),
      .skey_data     (skey_data),
      .sval_valid    (sval_valid),
      .sval_data     (sval_data),
      .sring_free_k  (sring_free_k),
      .sring_free_v  (sring_free_v),
      .err_valid     (err_valid),
      .err_tag       (err_tag),
      .err_v         (err_v),
      .outst_tag     (outst_tag)
  );

  // FOLLOWED SLOT EVENTS
  wire ar_done = kvf_m_arvalid && mp_kvf_arready;
  wire [8:0] ar_beats = {1'b0, kvf_m_arlen} + 9'd1;
  wire [RW-1:0] pop_slot = sreq[RUN_SLOT_LSB+:RW];
  wire [SRUN_N_W:0] pop_beats = {1'b0, sreq[RUN_N_LSB+:SRUN_N_W]} + 1'b1;
  wire active = (dut.ring_v_q == ring);
  wire read = ring ? dut.g_ring[1].read : dut.g_ring[0].read;
  wire [RW-1:0] read_ptr = ring ? dut.g_ring[1].read_ptr_q : dut.g_ring[0].read_ptr_q;
  wire resident = ring ? dut.g_ring[1].resident_q[slot] : dut.g_ring[0].resident_q[slot];
  wire [RW-1:0] run_offset = slot - pop_slot;
  wire [RW-1:0] issue_offset = slot - dut.ring_q;

  wire reserve = sreq_pop && ({1'b0, run_offset} < {3'd0, pop_beats});
  wire issue = ar_done && active && ({1'b0, issue_offset} < ar_beats);
  wire mark = dut.skip_beat && active && (dut.ring_q == slot);
  wire arrive = mp_kvf_rvalid && (dut.r_ring_v == ring) && (dut.r_addr == slot);
  wire store = dut.in_valid_q && (dut.in_ring_v_q == ring) && (dut.in_addr_q == slot);
  wire take = read && (read_ptr == slot);

`ifdef ROUTE

  // M-PORT MEMORY
  // One ID, so bursts are answered in issue order, each with exactly its own
  // number of beats. The harness keeps the lengths of the open bursts.
  reg [2:0] open_last_q[0:ROUTE_DEPTH-1];  // beats less one
  reg [QW-1:0] open_head_q;
  reg [QW-1:0] open_tail_q;
  reg [QW:0] open_count_q;
  reg [2:0] beat_q;
  wire [2:0] head_last = open_last_q[open_head_q];
  wire r_done = mp_kvf_rvalid && rlast;
  assign rlast = (beat_q == head_last);

  always @(posedge clk) begin
    if (!rst_n) begin
      open_head_q  <= {QW{1'b0}};
      open_tail_q  <= {QW{1'b0}};
      open_count_q <= {(QW + 1) {1'b0}};
      beat_q       <= 3'd0;
    end else begin
      if (ar_done) begin
        open_last_q[open_tail_q] <= kvf_m_arlen[2:0];
        open_tail_q <= open_tail_q + 1'b1;
      end
      if (mp_kvf_rvalid) begin
        beat_q <= rlast ? 3'd0 : beat_q + 3'd1;
        if (rlast) open_head_q <= open_head_q + 1'b1;
      end
      open_count_q <= open_count_q + {{QW{1'b0}}, ar_done} - {{QW{1'b0}}, r_done};
    end
  end

  // BURST OF THE FOLLOWED SLOT
  reg pending_q;
  reg [QW-1:0] entry_q;  // its route entry

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      if (issue) begin
        pending_q <= 1'b1;
        entry_q   <= dut.u_route.wr_ptr_q;
      end
      if (arrive) pending_q <= 1'b0;
    end
  end

  // FOLLOWED ENTRY
  // One route entry, chosen freely in the first cycle, is checked for the
  // followed slot, which covers every entry.
  reg [QW-1:0] entry;
  wire [QW-1:0] place = entry - open_head_q;
  wire [RW-1:0] offset = slot - dut.u_route.mem_q[entry][RW-1:0];
  wire [RW-1:0] first = (place == {QW{1'b0}}) ? {5'd0, beat_q} : {RW{1'b0}};
  wire holder = ({1'b0, place} < open_count_q) && (dut.u_route.mem_q[entry][RW+2] == ring)
      && (offset >= first) && (offset <= {5'd0, open_last_q[entry]});
  wire head_arrive = arrive && (dut.u_route.rd_ptr_q == entry);

  always @(posedge clk) begin
    if (!started_q) entry <= entry_in;
  end

  // A burst is assumed to take the followed slot only while no burst for it
  // is out, which the ring task proves, and a beat to return to the followed
  // slot only from the entry of its pending burst, which the assertion on the
  // followed entry below proves. Both hold for every slot and entry. They are
  // assumed two cycles late, because the assertions see the values of the
  // cycle before, and an assumption that failed as early would hide the
  // assertion that its cycle breaks.
  reg [1:0] over_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      over_q <= 2'b00;
    end else begin
      over_q <= {
        over_q[0],
        (issue && pending_q) || (arrive && !(pending_q && (dut.u_route.rd_ptr_q == entry_q)))
      };
    end
  end

  always @(posedge clk) begin
    // responses answer open bursts only
    assume (!mp_kvf_rvalid || (open_count_q != {(QW + 1) {1'b0}}));
    if (started_q && rst_n) begin
      assume (!over_q[1]);

      // PROPERTIES
      // a beat returns to the followed slot only from the entry of its
      // pending burst
      if (head_arrive) assert (pending_q && (entry == entry_q));
      // a burst has at most eight beats, which the route's beat count holds
      if (ar_done) assert (kvf_m_arlen <= 8'd7);

      // INDUCTION INVARIANTS
      // the route and the harness agree on the bursts in flight
      assert (open_count_q <= ROUTE_DEPTH);
      assert ({1'b0, dut.route_count} == {1'b0, open_count_q});
      assert (dut.u_route.rd_ptr_q == open_head_q && dut.u_route.wr_ptr_q == open_tail_q);
      assert (open_head_q + open_count_q[QW-1:0] == open_tail_q);
      assert (dut.r_count_q == beat_q);
      if (open_count_q != {(QW + 1) {1'b0}})
        assert (beat_q <= head_last);
        else assert (beat_q == 3'd0);
      if (dut.state_q[1]) assert (dut.left_q != 6'd0);
      // an open entry holds the followed slot only as the pending burst's
      if (holder) assert (pending_q && (entry == entry_q));
      if (pending_q && (entry == entry_q)) assert (holder);
    end
  end

`else

  assign rlast = mp_kvf_rlast;

  // PLANNER LEDGER
  // A run takes both rings' slots from one pointer, and each ring hands a slot
  // back when its prefetch reads it. The run is counted when the unit takes it
  // from the request queue, which is later than the planner counts it, so the
  // planner's room check at its push also holds here.
  reg [RW-1:0] alloc_q;
  reg [RW:0] used_q;  // reserved and not yet read, in the followed ring
  reg [5:0] due;  // reserved and not yet issued or marked in

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_q <= {RW{1'b0}};
      used_q  <= {(RW + 1) {1'b0}};
    end else begin
      if (sreq_pop) alloc_q <= alloc_q + {2'd0, pop_beats};
      used_q <= used_q + (sreq_pop ? {3'd0, pop_beats} : 9'd0) - {8'd0, read};
    end
  end

  // Runs are issued K first, then V, each from its first slot.
  always @(*) begin
    case (dut.state_q)
      2'd0: due = 6'd0;
      2'd1: due = (!ring && dut.ring_v_q) ? 6'd0 : {1'b0, dut.n_q} + 6'd1;
      default: begin
        if (active) due = dut.left_q;
        else due = ring ? {1'b0, dut.n_q} + 6'd1 : 6'd0;
      end
    endcase
  end

  wire [RW:0] issued = used_q - {3'd0, due};
  wire [RW:0] distance = {1'b0, slot - read_ptr};

  // FOLLOWED SLOT
  reg  [ 2:0] state_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_q <= SLOT_FREE;
    end else begin
      if (reserve) state_q <= SLOT_RESERVED;
      if (issue) state_q <= SLOT_ISSUED;
      if (mark) state_q <= SLOT_FILLED;
      if (arrive) state_q <= SLOT_ARRIVED;
      if (store) state_q <= SLOT_FILLED;
      if (take) state_q <= SLOT_FREE;
    end
  end

  // A beat is assumed to return to the followed slot only while its burst is
  // out, which the route task proves, and a read to hand back a slot that the
  // ring holds and has issued, which the assertion on the read below proves.
  // Both hold for every slot. They are assumed two cycles late, because the
  // assertions see the values of the cycle before, and an assumption that
  // failed as early would hide the assertion that its cycle breaks.
  reg [1:0] over_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      over_q <= 2'b00;
    end else begin
      over_q <= {
        over_q[0], (arrive && (state_q != SLOT_ISSUED)) || (read && (used_q <= {3'd0, due}))
      };
    end
  end

  always @(posedge clk) begin
    // the planner's contract, shown by the hh_kvf_plan proof: a run of 1 to
    // 32 beats starts at the ring pointer and fits the ring
    if (sreq_pop) begin
      assume (pop_slot == alloc_q);
      assume (used_q + {3'd0, pop_beats} <= RING);
    end
    if (started_q && rst_n) begin
      assume (!over_q[1]);

      // PROPERTIES
      // a run takes only free slots
      if (reserve) assert (state_q == SLOT_FREE);
      // a burst or a mark takes only slots of the run being issued
      if (issue) assert (state_q == SLOT_RESERVED);
      if (mark) assert (state_q == SLOT_RESERVED && !resident);
      // a beat is stored only where no beat is resident
      if (store) assert (state_q == SLOT_ARRIVED && !resident);
      // the prefetch reads a slot once, after its beat is in, and it hands
      // back only a slot that the planner counts as held and issued
      if (take) assert (state_q == SLOT_FILLED && used_q > {3'd0, due});

      // INDUCTION INVARIANTS
      // the ring holds the slots from the read pointer to the allocation pointer
      assert (used_q <= RING && {3'd0, due} <= used_q);
      assert (read_ptr + used_q[RW-1:0] == alloc_q);
      // of these, the first are issued and the rest still due
      assert ((state_q == SLOT_FREE) == (distance >= used_q));
      assert ((state_q == SLOT_RESERVED) == (distance >= issued && distance < used_q));
      assert (state_q <= SLOT_FILLED);
      // resident exactly when filled, and in the input register when arrived
      assert (resident == (state_q == SLOT_FILLED));
      assert ((state_q == SLOT_ARRIVED) == store);
      // the run being issued ends at the allocation pointer
      if (dut.state_q != 2'd0) assert (dut.ring_base_q + {3'd0, dut.n_q} + 8'd1 == alloc_q);
      if (dut.state_q[1]) begin
        assert (dut.left_q != 6'd0);
        assert (dut.ring_q + {2'd0, dut.left_q} == alloc_q);
      end
    end
  end

`ifdef REACH
  // COVER
  reg stored_q;
  reg marked_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      stored_q <= 1'b0;
      marked_q <= 1'b0;
    end else begin
      if (store) stored_q <= 1'b1;
      if (mark) marked_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (take && stored_q);
      cover (take && marked_q);
    end
  end
`endif

`endif

endmodule
