// Scale-ring assertions of hh_kvf: reservations, run issue, beat owners and reads.
module hh_kvf_scale_chk #(
    parameter int NUM_ROWS = 8
) (
    input logic clk,
    input logic rst_n
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_kvf_item.vh"

  localparam int RING = SRING_BEATS;
  localparam int RING_W = SRING_ADDR_W;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // PLANNER RESERVATIONS
  // A run reserves the same slots in both rings, from the allocation pointer on,
  // and each ring hands slots back one at a time as the prefetch reads them.
  wire reserve = hh_kvf.sreq_push;
  wire [RING_W-1:0] reserve_slot = hh_kvf.sreq_in[TAG_W+SRUN_N_W+:RING_W];
  wire [5:0] reserve_beats = 6'(hh_kvf.sreq_in[TAG_W+:SRUN_N_W]) + 6'd1;
  wire [1:0] free_ring = {hh_kvf.sring_free_v, hh_kvf.sring_free_k};

  logic [RING_W-1:0] alloc_q;
  int used_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= '0;
      used_q  <= '{0, 0};
    end else begin
      if (reserve) alloc_q <= alloc_q + RING_W'(reserve_beats);
      for (int r = 0; r < 2; r++) begin
        used_q[r] <= used_q[r] + (reserve ? int'(reserve_beats) : 0) - int'(free_ring[r]);
      end
    end
  end

  a_ring_at_alloc :
  assert property (reserve |-> reserve_slot == alloc_q);
  a_ring_fits :
  assert property (reserve |-> used_q[0] + int'(reserve_beats) <= RING
                   && used_q[1] + int'(reserve_beats) <= RING);
  a_ring_count :
  assert property (int'(hh_kvf.u_plan.sring_used_k_q) == used_q[0]
                   && int'(hh_kvf.u_plan.sring_used_v_q) == used_q[1]);

  // PASS SCALES
  // A page reserves a run exactly when its pass reads ring scales, FP4 or scale
  // mode 2. Each pass's answer is taken from its record when the planner pops
  // it, and waits here until the pass's START item leaves.
  wire rec_ring_scales = (hh_kvf.seq_kvf_rec[R_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4)
      || (hh_kvf.seq_kvf_rec[R_SMODE_LSB+:SMODE_W] == SMODE_TOKEN);
  wire item_ring_scales = (hh_kvf.item_in[I_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4)
      || (hh_kvf.item_in[I_SMODE_LSB+:SMODE_W] == SMODE_TOKEN);
  wire start_item = hh_kvf.item_push && (hh_kvf.item_in[I_KIND_LSB+:KIND_W] == KIND_START);
  wire data_item = hh_kvf.item_push && (hh_kvf.item_in[I_KIND_LSB+:KIND_W] == KIND_DATA);

  logic wait_ring_q[$];
  logic pass_open_q;  // a START item has left
  logic pass_ring_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_ring_q.delete();
      pass_open_q <= 1'b0;
      pass_ring_q <= 1'b0;
    end else begin
      if (start_item && wait_ring_q.size() != 0) begin
        pass_open_q <= 1'b1;
        pass_ring_q <= wait_ring_q.pop_front();
      end
      if (hh_kvf.kvf_rec_pop) wait_ring_q.push_back(rec_ring_scales);
    end
  end

  a_start_mode :
  assert property (start_item |-> wait_ring_q.size() != 0 && item_ring_scales == wait_ring_q[0]);
  a_run_with_page :
  assert property (reserve |-> data_item && pass_open_q && pass_ring_q);
  a_page_run :
  assert property (data_item && pass_open_q && pass_ring_q |-> reserve);

  // RUN ISSUE
  // The bursts of a run read its K beats and then its V beats, each exactly
  // once, in address order, into consecutive ring slots. A run of an aborted
  // job may stop issuing, and its remaining slots are then marked in one by one.
  wire pop = hh_kvf.u_scale.sreq_pop;
  wire [ADDR_W-1:0] pop_offset = hh_kvf.sreq[TAG_W+SRUN_N_W+RING_W+:ADDR_W];
  wire [RING_W-1:0] pop_slot = hh_kvf.sreq[TAG_W+SRUN_N_W+:RING_W];
  wire [5:0] pop_beats = 6'(hh_kvf.sreq[TAG_W+:SRUN_N_W]) + 6'd1;
  wire ar_done = hh_kvf.kvf_m_arvalid && hh_kvf.mp_kvf_arready;
  wire skip = hh_kvf.u_scale.skip_beat;
  wire [5:0] ar_beats = 6'(hh_kvf.kvf_m_arlen) + 6'd1;

  logic run_q;  // a run is being issued
  logic run_v_q;  // its V half
  logic [ADDR_W-1:0] offset_q;
  logic [ADDR_W-1:0] next_addr_q;
  logic [RING_W-1:0] first_slot_q;
  logic [RING_W-1:0] next_slot_q;
  logic [5:0] beats_q;
  logic [5:0] left_q;
  logic [ADDR_W-1:0] vbase_addr;

  assign vbase_addr = hh_kvf.cmd_vscale_base + offset_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      run_v_q <= 1'b0;
      left_q  <= '0;
    end else begin
      if (pop) begin
        run_q <= 1'b1;
        run_v_q <= 1'b0;
        offset_q <= pop_offset;
        next_addr_q <= hh_kvf.cmd_kscale_base + pop_offset;
        first_slot_q <= pop_slot;
        next_slot_q <= pop_slot;
        beats_q <= pop_beats;
        left_q <= pop_beats;
      end else if (run_q && (ar_done || skip)) begin
        logic [5:0] step;
        step = ar_done ? ar_beats : 6'd1;
        if (left_q == step) begin
          run_v_q <= 1'b1;
          run_q <= !run_v_q;
          next_addr_q <= vbase_addr;
          next_slot_q <= first_slot_q;
          left_q <= beats_q;
        end else begin
          left_q <= left_q - step;
          next_addr_q <= next_addr_q + ADDR_W'(32 * step);
          next_slot_q <= next_slot_q + RING_W'(step);
        end
      end
    end
  end

  a_run_after_run :
  assert property (pop |-> !run_q);
  a_run_issue :
  assert property (ar_done |-> run_q && hh_kvf.u_scale.ring_v_q == run_v_q
                   && hh_kvf.kvf_m_araddr == next_addr_q && hh_kvf.u_scale.ring_q == next_slot_q
                   && ar_beats <= left_q);
  a_run_skip :
  assert property (skip |-> run_q && hh_kvf.u_scale.ring_v_q == run_v_q
                   && hh_kvf.u_scale.ring_q == next_slot_q);
  a_run_256 :
  assert property (ar_done |-> ar_beats <= 8 && 6'(hh_kvf.kvf_m_araddr[7:5]) + ar_beats <= 8);

  // BEAT OWNERS
  // One ID, so bursts return in issue order. Each beat goes to the slot of its
  // place in its burst, in the ring of its burst.
  typedef struct {
    logic ring_v;
    logic [RING_W-1:0] slot;
    logic [5:0] beats;
  } burst_t;

  burst_t open_q[$];
  logic [5:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q.delete();
      beat_q <= '0;
    end else begin
      if (ar_done) open_q.push_back('{hh_kvf.u_scale.ring_v_q, hh_kvf.u_scale.ring_q, ar_beats});
      if (hh_kvf.mp_kvf_rvalid && open_q.size() != 0) begin
        if (beat_q + 6'd1 == open_q[0].beats) begin
          void'(open_q.pop_front());
          beat_q <= '0;
        end else begin
          beat_q <= beat_q + 6'd1;
        end
      end
    end
  end

  a_beat_owner :
  assert property (hh_kvf.mp_kvf_rvalid |-> open_q.size() != 0
                   && hh_kvf.u_scale.r_ring_v == open_q[0].ring_v
                   && hh_kvf.u_scale.r_addr == open_q[0].slot + RING_W'(beat_q)
                   && hh_kvf.mp_kvf_rlast == (beat_q + 6'd1 == open_q[0].beats));

  // RING SLOTS
  // Per ring and slot, counts modulo four of reservations, arrivals (stored or
  // marked in for an aborted run) and prefetch reads. A beat arrives only in a
  // slot reserved for it and not yet filled, and the prefetch reads each slot
  // once, after its beat has arrived.
  logic [1:0] rsv_q[RING];
  logic [1:0] arr_q[2][RING];
  logic [1:0] rd_q[2][RING];
  logic [1:0] store;  // a returned beat, stored or dropped
  logic [1:0] mark;  // a slot of an aborted run marked in
  logic [RING_W-1:0] store_slot;
  logic [RING_W-1:0] mark_slot;
  logic [1:0] read;
  logic [RING_W-1:0] read_slot[2];

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      store[r] = hh_kvf.u_scale.in_valid_q && (hh_kvf.u_scale.in_ring_v_q == r[0]);
      mark[r]  = skip && (hh_kvf.u_scale.ring_v_q == r[0]);
    end
    store_slot = hh_kvf.u_scale.in_addr_q;
    mark_slot = hh_kvf.u_scale.ring_q;
    read[0] = hh_kvf.u_scale.g_ring[0].read;
    read[1] = hh_kvf.u_scale.g_ring[1].read;
    read_slot[0] = hh_kvf.u_scale.g_ring[0].read_ptr_q;
    read_slot[1] = hh_kvf.u_scale.g_ring[1].read_ptr_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < RING; s++) begin
        rsv_q[s] <= '0;
        for (int r = 0; r < 2; r++) begin
          arr_q[r][s] <= '0;
          rd_q[r][s]  <= '0;
        end
      end
    end else begin
      if (reserve) begin
        for (int b = 0; b < int'(reserve_beats); b++) begin
          rsv_q[RING_W'(reserve_slot+RING_W'(b))] <= rsv_q[RING_W'(reserve_slot+RING_W'(b))] + 2'd1;
        end
      end
      for (int r = 0; r < 2; r++) begin
        if (store[r]) arr_q[r][store_slot] <= arr_q[r][store_slot] + 2'd1;
        if (mark[r]) arr_q[r][mark_slot] <= arr_q[r][mark_slot] + 2'd1;
        if (read[r]) rd_q[r][read_slot[r]] <= rd_q[r][read_slot[r]] + 2'd1;
      end
    end
  end

  // Slot checks are formed here and not in a function of the assertion, because
  // a function reads the arrays after this cycle's updates.
  logic [1:0] store_open;
  logic [1:0] mark_open;
  logic [1:0] read_open;

  always_comb begin
    for (int r = 0; r < 2; r++) begin
      store_open[r] = arr_q[r][store_slot] != rsv_q[store_slot]
          && arr_q[r][store_slot] == rd_q[r][store_slot];
      mark_open[r] = arr_q[r][mark_slot] != rsv_q[mark_slot]
          && arr_q[r][mark_slot] == rd_q[r][mark_slot] && !(store[r] && store_slot == mark_slot);
      read_open[r] = arr_q[r][read_slot[r]] != rd_q[r][read_slot[r]];
    end
  end

  a_k_store_reserved :
  assert property (store[0] |-> store_open[0]);
  a_v_store_reserved :
  assert property (store[1] |-> store_open[1]);
  a_k_mark_reserved :
  assert property (mark[0] |-> mark_open[0]);
  a_v_mark_reserved :
  assert property (mark[1] |-> mark_open[1]);
  a_k_read_arrived :
  assert property (read[0] |-> read_open[0]);
  a_v_read_arrived :
  assert property (read[1] |-> read_open[1]);

  // RESIDENT BITS AND HELD SLOTS
  // A ring's resident bits are its slots arrived and not yet read, and its held
  // slots are those from the read pointer to the allocation pointer.
  logic [RING-1:0] resident[2];
  logic [RING-1:0] filled[2];
  logic [RING-1:0] held[2];
  logic [RING-1:0] window[2];

  always_comb begin
    resident[0] = hh_kvf.u_scale.g_ring[0].resident_q;
    resident[1] = hh_kvf.u_scale.g_ring[1].resident_q;
    for (int r = 0; r < 2; r++) begin
      for (int s = 0; s < RING; s++) begin
        filled[r][s] = arr_q[r][s] != rd_q[r][s];
        held[r][s]   = rsv_q[s] != rd_q[r][s];
        window[r][s] = (s - int'(read_slot[r]) + RING) % RING < used_q[r];
      end
    end
  end

  a_ring_resident :
  assert property (resident[0] == filled[0] && resident[1] == filled[1]);
  a_ring_held :
  assert property (held[0] == window[0] && held[1] == window[1]);
  a_store_empty :
  assert property (!(store[0] && resident[0][store_slot]) && !(store[1] && resident[1][store_slot]));
  a_mark_empty :
  assert property (!(mark[0] && resident[0][mark_slot]) && !(mark[1] && resident[1][mark_slot]));
  a_free_held :
  assert property (!(free_ring[0] && used_q[0] == 0) && !(free_ring[1] && used_q[1] == 0));

  // Reservations never run more than one round ahead of the reads.
  logic reserve_over;
  always_comb begin
    reserve_over = 1'b0;
    if (reserve) begin
      for (int b = 0; b < int'(reserve_beats); b++) begin
        if (rsv_q[RING_W'(reserve_slot+RING_W'(b))] != rd_q[0][RING_W'(reserve_slot+RING_W'(b))]
            || rsv_q[RING_W'(reserve_slot+RING_W'(b))] != rd_q[1][RING_W'(reserve_slot+RING_W'(b))])
          reserve_over = 1'b1;
      end
    end
  end

  a_reserve_free :
  assert property (!reserve_over);

  // RING BANKS
  // A read beside a return to another bank, and one held back by a return to
  // its own bank while the prefetch has room, are cover points of hh_cover_chk.
  // Every prefetch read and every stored return reaches the macro of its bank, as
  // a read or a write of its row, so a bank's one port never serves both.
  logic [1:0] read_beside;
  logic [1:0] read_held;

  for (genvar r = 0; r < 2; r++) begin : g_ring_chk
    assign read_beside[r] = hh_kvf.u_scale.g_ring[r].read && hh_kvf.u_scale.g_ring[r].write;
    assign read_held[r] = hh_kvf.u_scale.g_ring[r].write && !hh_kvf.u_scale.g_ring[r].read
        && hh_kvf.u_scale.g_ring[r].write_bank == hh_kvf.u_scale.g_ring[r].read_bank
        && resident[r][read_slot[r]] && ({1'b0, hh_kvf.u_scale.g_ring[r].pf_count_q}
        + {2'b00, hh_kvf.u_scale.g_ring[r].reading_q} < 3'd3);

    for (genvar b = 0; b < 4; b++) begin : g_bank_chk
      wire read_here = hh_kvf.u_scale.g_ring[r].read
          && hh_kvf.u_scale.g_ring[r].read_bank == b;
      wire write_here = hh_kvf.u_scale.g_ring[r].write
          && hh_kvf.u_scale.g_ring[r].write_bank == b;

      a_bank_read :
      assert property (read_here |-> hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.ce
          && !hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.we
          && hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.addr
          == hh_kvf.u_scale.g_ring[r].read_ptr_q[RING_W-1:2]);
      a_bank_write :
      assert property (write_here |-> hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.ce
          && hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.we
          && hh_kvf.u_scale.g_ring[r].g_bank[b].u_ram.addr == store_slot[RING_W-1:2]);
    end
  end

  // COVER
  c_run_32 :
  cover property (pop && pop_beats == 6'd32);
  c_run_cut :
  cover property (ar_done && ar_beats < left_q);
  c_ring_wrap :
  cover property (reserve && int'(reserve_slot) + int'(reserve_beats) > RING);

endmodule

bind hh_kvf hh_kvf_scale_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_scale_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
