// Proof harness of hh_kvf_scale: every scale run read once, in order, and each beat in its own slot.
module hh_kvf_scale_prove (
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
    input        scale_pop,
    input        follow
);

  localparam ROUTE_DEPTH = 4;
  localparam RW = 8;  // ring slot
  localparam LEDGER_W = 4;  // bursts counted modulo 16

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

  // M-PORT MEMORY
  // One ID, so bursts are answered in issue order, each with exactly its own
  // number of beats. The harness keeps the lengths of the open bursts.
  reg [4*ROUTE_DEPTH-1:0] open_len_q;
  reg [1:0] open_head_q;
  reg [1:0] open_tail_q;
  reg [2:0] open_count_q;
  reg [3:0] beat_q;
  wire ar_done = kvf_m_arvalid && mp_kvf_arready;
  wire [3:0] head_len = open_len_q[4*open_head_q+:4];
  wire rlast = (beat_q + 4'd1 == head_len);
  wire r_done = mp_kvf_rvalid && rlast;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_head_q  <= 2'd0;
      open_tail_q  <= 2'd0;
      open_count_q <= 3'd0;
      beat_q       <= 4'd0;
    end else begin
      if (ar_done) begin
        open_len_q[4*open_tail_q+:4] <= kvf_m_arlen[3:0] + 4'd1;
        open_tail_q <= open_tail_q + 2'd1;
      end
      if (mp_kvf_rvalid) begin
        beat_q <= rlast ? 4'd0 : beat_q + 4'd1;
        if (rlast) open_head_q <= open_head_q + 2'd1;
      end
      open_count_q <= open_count_q + {2'd0, ar_done} - {2'd0, r_done};
    end
  end

  hh_kvf_scale #(
      .ROUTE_DEPTH(ROUTE_DEPTH)
  ) dut (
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

  // RUN LEDGER
  // The run taken last: its bursts must read its K beats and then its V beats
  // in address order into consecutive slots, each beat once, unless its job is
  // aborted, when the slots left are marked in one per cycle instead.
  wire [47:0] pop_offset = sreq[62:15];
  wire [RW-1:0] pop_slot = sreq[7+:RW];
  wire [5:0] pop_beats = {1'b0, sreq[6:2]} + 6'd1;
  wire [5:0] ar_beats = {2'd0, kvf_m_arlen[3:0]} + 6'd1;
  wire skip = dut.skip_beat;

  reg run_q;
  reg run_v_q;
  reg [47:0] offset_q;
  reg [47:0] next_addr_q;
  reg [RW-1:0] first_slot_q;
  reg [RW-1:0] next_slot_q;
  reg [5:0] beats_q;
  reg [5:0] left_q;
  wire [5:0] step = ar_done ? ar_beats : 6'd1;
  wire run_step = run_q && (ar_done || skip);

  always @(posedge clk) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      run_v_q <= 1'b0;
      left_q  <= 6'd0;
    end else if (sreq_pop) begin
      run_q        <= 1'b1;
      run_v_q      <= 1'b0;
      offset_q     <= pop_offset;
      next_addr_q  <= kscale_base + pop_offset;
      first_slot_q <= pop_slot;
      next_slot_q  <= pop_slot;
      beats_q      <= pop_beats;
      left_q       <= pop_beats;
    end else if (run_step) begin
      if (left_q == step) begin
        run_v_q     <= 1'b1;
        run_q       <= !run_v_q;
        next_addr_q <= vscale_base + offset_q;
        next_slot_q <= first_slot_q;
        left_q      <= beats_q;
      end else begin
        left_q      <= left_q - step;
        next_addr_q <= next_addr_q + {37'd0, step, 5'd0};
        next_slot_q <= next_slot_q + RW'(step);
      end
    end
  end

  // FOLLOWED BURST
  // Bursts are numbered at issue and at their last beat. A burst picked by the
  // free input at its issue keeps its number, ring and slot, and each of its
  // beats must be routed to that ring at the slot of its place. Any burst can
  // be picked, so this covers all of them.
  reg [LEDGER_W-1:0] issued_q;
  reg [LEDGER_W-1:0] answered_q;
  reg follow_valid_q;
  reg [LEDGER_W-1:0] follow_num_q;
  reg follow_ring_q;
  reg [RW-1:0] follow_slot_q;
  reg [1:0] follow_ptr_q;  // its entry in the route queue
  wire follow_beat = mp_kvf_rvalid && follow_valid_q && (answered_q == follow_num_q);

  always @(posedge clk) begin
    if (!rst_n) begin
      issued_q       <= {LEDGER_W{1'b0}};
      answered_q     <= {LEDGER_W{1'b0}};
      follow_valid_q <= 1'b0;
    end else begin
      if (ar_done) issued_q <= issued_q + 1'b1;
      if (r_done) answered_q <= answered_q + 1'b1;
      if (ar_done && follow && !follow_valid_q) begin
        follow_valid_q <= 1'b1;
        follow_num_q   <= issued_q;
        follow_ring_q  <= dut.ring_v_q;
        follow_slot_q  <= dut.ring_q;
        follow_ptr_q   <= dut.u_route.wr_ptr_q;
      end else if (follow_beat && rlast) begin
        follow_valid_q <= 1'b0;
      end
    end
  end

  // PROPERTIES
  integer i;
  reg [1:0] distance;
  reg started_q;
  reg [47:0] kbase_q;
  reg [47:0] vbase_q;
  initial started_q = 1'b0;

  always @(posedge clk) begin
    kbase_q <= kscale_base;
    vbase_q <= vscale_base;
  end

  always @(posedge clk) begin
    started_q <= 1'b1;
    assume (rst_n == started_q);
    // scale arrays start on 4 KB and runs on 32 bytes, and a base changes only when idle
    assume (kscale_base[11:0] == 12'd0 && vscale_base[11:0] == 12'd0 && sreq[19:15] == 5'd0);
    if (started_q) assume ((kscale_base == kbase_q) && (vscale_base == vbase_q));
    // the gate pops a beat only when both heads hold one
    assume (!scale_pop || (skey_valid && sval_valid));
    // responses answer open bursts only
    assume (!mp_kvf_rvalid || (open_count_q != 3'd0));
    if (started_q && rst_n) begin
      // a run is taken only when the run before it is done
      if (sreq_pop) assert (!run_q);
      // each burst reads the next beats of the run into its next slots, at
      // most eight beats and never across 256 bytes
      if (ar_done) begin
        assert (run_q && (dut.ring_v_q == run_v_q));
        assert (kvf_m_araddr == next_addr_q && dut.ring_q == next_slot_q);
        assert (ar_beats <= left_q && ar_beats <= 6'd8);
        assert ({3'd0, kvf_m_araddr[7:5]} + ar_beats <= 6'd8);
        assert (kvf_m_arlen[7:4] == 4'd0);
      end
      // an aborted run marks its remaining slots in order
      if (skip) assert (run_q && (dut.ring_v_q == run_v_q) && (dut.ring_q == next_slot_q));
      // every beat of the followed burst lands in its own ring and slot
      if (follow_beat) begin
        assert (dut.r_ring_v == follow_ring_q);
        assert (dut.r_addr == follow_slot_q + RW'(beat_q));
      end
      // the route and the harness agree on the bursts in flight
      assert ({1'b0, dut.route_count} == {1'b0, open_count_q});

      // INDUCTION INVARIANTS
      // bursts in flight and the beat count of the oldest
      assert (open_count_q <= ROUTE_DEPTH);
      assert (issued_q - answered_q == {1'b0, open_count_q});
      assert ({1'b0, dut.r_count_q} == beat_q);
      if (open_count_q != 3'd0)
        assert (beat_q < head_len);
        else assert (beat_q == 4'd0);
      for (i = 0; i < ROUTE_DEPTH; i = i + 1) begin
        distance = i[1:0] - open_head_q;
        if ({1'b0, distance} < open_count_q) begin
          assert (open_len_q[4*i+:4] != 4'd0 && open_len_q[4*i+:4] <= 4'd8);
        end
      end
      assert (open_head_q + open_count_q[1:0] == open_tail_q);
      assert (dut.u_route.rd_ptr_q == open_head_q && dut.u_route.wr_ptr_q == open_tail_q);
      // the followed burst is in flight, in its route entry
      if (follow_valid_q) begin
        assert ((follow_num_q - answered_q) < {1'b0, open_count_q});
        assert (dut.u_route.rd_ptr_q + follow_num_q[1:0] - answered_q[1:0] == follow_ptr_q);
        assert (dut.u_route.mem_q[follow_ptr_q][RW+2] == follow_ring_q);
        assert (dut.u_route.mem_q[follow_ptr_q][RW-1:0] == follow_slot_q);
      end
      // the issue state follows the run ledger
      case (dut.state_q)
        2'd0: assert (!run_q);
        2'd1: begin
          assert (run_q && (dut.ring_v_q == run_v_q) && (left_q == beats_q));
          assert (next_slot_q == first_slot_q);
          assert (next_addr_q == (run_v_q ? vscale_base : kscale_base) + offset_q);
        end
        default: begin
          assert (run_q && (dut.ring_v_q == run_v_q) && (left_q != 6'd0));
          assert ({1'b0, dut.left_q} == left_q && dut.ring_q == next_slot_q);
          if (dut.state_q == 2'd2) assert (dut.addr_q == next_addr_q);
        end
      endcase
      if (dut.state_q != 2'd0) begin
        assert ({1'b0, dut.n_q} + 6'd1 == beats_q && dut.ring_base_q == first_slot_q);
        assert (dut.offset_q == offset_q);
      end
      if (dut.ar_hold_q) assert (dut.state_q == 2'd2 && dut.route_room);
    end
  end

endmodule
