// Simulation form of the reorder-buffer slot proofs of hh_kvf: reservations, hand-back and owners.
module hh_kvf_slot_chk #(
    parameter int NUM_ROWS = 8
) (
    input logic clk,
    input logic rst_n
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_pipe.vh"
  `include "hh_kvf_item.vh"

  localparam int BEATS = ROB_BEATS;
  localparam int MAX_FREE = 16;
  localparam int AHEAD_BEATS = 64;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // A span may be handed back while the V line still holds a read of one of
  // its slots from the previous round, and the slot's V beat is then stale,
  // unless the line is shorter than the distance between a slot's read and
  // its next hand-back. The longest line is that of a pass on the long paths
  // of both hh_rope and hh_logit.
  initial begin
    a_lag_fits : assert (V_DELAY + ROPE_LAT + LOGIT_LAT + 2 <= BEATS - AHEAD_BEATS);
  end

  // PORT EVENTS
  // Index 0 is the K port, 1 the V port. A beat is looked up in the ID table a
  // cycle after the bus took it. It arrives in its slot when it is written or
  // skipped, and leaves it when the gate or the V line clears it.
  logic [1:0] r_take;
  logic [8:0] r_addr[2];
  logic [4:0] r_id[2];
  logic [1:0] wr;
  logic [8:0] wr_addr[2];
  logic [1:0] skip;
  logic [8:0] skip_addr[2];
  logic [1:0] skip_start;
  logic [1:0] issue;
  logic [4:0] issue_id[2];
  logic [1:0] clear;
  logic [8:0] clear_addr[2];
  logic [1:0] park;
  logic [1:0] park_found;
  logic [BEATS-1:0] resident[2];

  always_comb begin
    r_take[0] = hh_kvf.u_kport.cap_valid_q;
    r_take[1] = hh_kvf.u_vport.cap_valid_q;
    r_addr[0] = hh_kvf.u_kport.r_addr;
    r_addr[1] = hh_kvf.u_vport.r_addr;
    r_id[0] = hh_kvf.u_kport.cap_id_q;
    r_id[1] = hh_kvf.u_vport.cap_id_q;
    wr[0] = hh_kvf.u_kport.wr_valid;
    wr[1] = hh_kvf.u_vport.wr_valid;
    wr_addr[0] = hh_kvf.u_kport.wr_addr;
    wr_addr[1] = hh_kvf.u_vport.wr_addr;
    skip[0] = hh_kvf.u_kport.skip_step;
    skip[1] = hh_kvf.u_vport.skip_step;
    skip_addr[0] = hh_kvf.u_kport.skip_addr_q;
    skip_addr[1] = hh_kvf.u_vport.skip_addr_q;
    skip_start[0] = hh_kvf.u_kport.skip_start;
    skip_start[1] = hh_kvf.u_vport.skip_start;
    issue[0] = hh_kvf.u_kport.issue;
    issue[1] = hh_kvf.u_vport.issue;
    issue_id[0] = hh_kvf.u_kport.id_pick;
    issue_id[1] = hh_kvf.u_vport.id_pick;
    clear[0] = hh_kvf.k_rd_clear;
    clear[1] = hh_kvf.v_rd_clear;
    clear_addr[0] = hh_kvf.k_rd_addr;
    clear_addr[1] = hh_kvf.v_rd_addr;
    park[0] = hh_kvf.u_kport.park;
    park[1] = hh_kvf.u_vport.park;
    park_found[0] = hh_kvf.u_kport.park_found;
    park_found[1] = hh_kvf.u_vport.park_found;
    resident[0] = hh_kvf.u_kport.resident_q;
    resident[1] = hh_kvf.u_vport.resident_q;
  end

  // RESERVATIONS
  // Every burst gets a serial number in plan order. Each slot keeps the
  // serials of its last four reservations, and per port counts of the beats
  // that arrived in it and were read from it, all modulo four.
  logic [8:0] burst_rob;
  logic [KV_BURST_LOG2-1:0] burst_len;
  logic [8:0] free_ptr_q;
  logic [BEATS-1:0] held_q;
  logic [31:0] serial_q;
  logic [31:0] rsv_serial_q[BEATS][4];
  logic [1:0] rsv_q[BEATS];
  logic [1:0] arr_q[2][BEATS];
  logic [1:0] rd_q[2][BEATS];
  logic [31:0] pop_serial_q[2];  // next burst serial each port takes from its queue
  logic [31:0] id_serial_q[2][32];
  logic [31:0] skip_serial_q[2];
  logic [31:0] inbox_q[2][BEATS][$];  // serials of beats taken, not yet stored

  assign burst_rob = hh_kvf.burst[TAG_W+KV_BURST_LOG2+:ROB_ADDR_W];
  assign burst_len = hh_kvf.burst[TAG_W+:KV_BURST_LOG2];

  wire [4:0] rob_free = hh_kvf.rob_free;
  wire reserve = hh_kvf.kburst_push;

  // CHECK FLAGS
  logic reserve_held;
  logic reserve_third;
  logic [8:0] alloc_q;
  logic free_unheld;
  logic free_early;
  logic [1:0] store_owner_bad;
  logic [1:0] store_unknown;
  logic lost_slot;
  logic [1:0] read_empty;
  logic [9:0] held_count;

  always_comb begin
    logic [8:0] slot;
    reserve_held = 1'b0;
    reserve_third = 1'b0;
    free_unheld = 1'b0;
    free_early = 1'b0;
    store_owner_bad = '0;
    store_unknown = '0;
    read_empty = '0;
    lost_slot = 1'b0;
    if (reserve) begin
      for (int b = 0; b <= int'(burst_len); b++) begin
        slot = burst_rob + 9'(b);
        if (held_q[slot]) reserve_held = 1'b1;
        if (2'(rsv_q[slot] - rd_q[0][slot]) > 2'd1) reserve_third = 1'b1;
      end
    end
    for (int n = 0; n < MAX_FREE; n++) begin
      slot = free_ptr_q + 9'(n);
      if (n < int'(rob_free)) begin
        if (!held_q[slot]) free_unheld = 1'b1;
        // handed back only with both beats of its last reservation in, or as K reads it
        if (!(arr_q[0][slot] == rsv_q[slot] && arr_q[1][slot] == rsv_q[slot])
            && !(clear[0] && clear_addr[0] == slot && 2'(rd_q[0][slot] + 2'd1) == rsv_q[slot]))
          free_early = 1'b1;
      end
    end
    for (int p = 0; p < 2; p++) begin
      if (wr[p]) begin
        if (inbox_q[p][wr_addr[p]].size() == 0) store_unknown[p] = 1'b1;
        else if (inbox_q[p][wr_addr[p]][0]
                 != rsv_serial_q[wr_addr[p]][2'(arr_q[p][wr_addr[p]] + 2'd1)])
          store_owner_bad[p] = 1'b1;
      end
      if (skip[p]) begin
        slot = skip_addr[p];
        if (skip_serial_q[p] != rsv_serial_q[slot][2'(arr_q[p][slot]+2'd1)]) begin
          store_owner_bad[p] = 1'b1;
        end
      end
      if (clear[p] && arr_q[p][clear_addr[p]] == rd_q[p][clear_addr[p]]) read_empty[p] = 1'b1;
    end
    // a slot the gate has passed, with no newer reservation, is handed back by then
    slot = clear_addr[0];
    if (clear[0] && 2'(rd_q[0][slot] + 2'd1) == rsv_q[slot] && held_q[slot]) begin
      lost_slot = 1'b1;
      for (int n = 0; n < MAX_FREE; n++) begin
        if (n < int'(rob_free) && 9'(free_ptr_q + 9'(n)) == slot) lost_slot = 1'b0;
      end
    end
    held_count = 10'($countones(held_q));
  end

  // LEDGER INVARIANTS
  // The strengthening invariants of the hand-back proof, on the whole unit.
  // K and V clear slots in order, so every slot's count of waiting
  // reservations follows from its distance to the next K clear.
  logic [8:0] k_next_q;  // next slot each port clears
  logic [8:0] v_next_q;
  logic held_bad;
  logic waiting_bad;
  logic v_line_bad;
  logic [1:0] arrive_bad;
  logic ahead_not_in;
  logic v_line_not_in;

  always_comb begin
    int unread;
    int ahead_count;
    int v_pending;
    int k_offset;
    int v_offset;
    int free_offset;
    held_bad = 1'b0;
    waiting_bad = 1'b0;
    v_line_bad = 1'b0;
    arrive_bad = '0;
    ahead_not_in = 1'b0;
    v_line_not_in = 1'b0;
    ahead_count = int'(hh_kvf.u_ahead.ahead_count_q);
    unread = ahead_count + int'(hh_kvf.u_plan.rob_used_q);
    v_pending = int'(9'(k_next_q - v_next_q));
    for (int s = 0; s < BEATS; s++) begin
      k_offset = int'(9'(9'(s) - k_next_q));
      v_offset = int'(9'(9'(s) - v_next_q));
      free_offset = int'(9'(9'(s) - free_ptr_q));
      if (held_q[s] != (free_offset < int'(hh_kvf.u_plan.rob_used_q))) held_bad = 1'b1;
      if (int'(2'(rsv_q[s] - rd_q[0][s])) != int'(k_offset < unread) + int'(k_offset + BEATS < unread))
        waiting_bad = 1'b1;
      if (2'(rd_q[0][s] - rd_q[1][s]) != 2'(v_offset < v_pending)) v_line_bad = 1'b1;
      for (int p = 0; p < 2; p++) begin
        if (2'(arr_q[p][s] - rd_q[p][s]) > 2'd1
            || 2'(arr_q[p][s] - rd_q[p][s]) > 2'(rsv_q[s] - rd_q[p][s]))
          arrive_bad[p] = 1'b1;
      end
      if (k_offset < ahead_count && (arr_q[0][s] == rd_q[0][s] || arr_q[1][s] == rd_q[1][s]))
        ahead_not_in = 1'b1;
      if (v_offset < v_pending && arr_q[1][s] == rd_q[1][s]) v_line_not_in = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_next_q <= '0;
      v_next_q <= '0;
    end else begin
      if (clear[0]) k_next_q <= clear_addr[0] + 9'd1;
      if (clear[1]) v_next_q <= clear_addr[1] + 9'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_ptr_q <= '0;
      alloc_q <= '0;
      held_q <= '0;
      serial_q <= 0;
      pop_serial_q <= '{0, 0};
      for (int s = 0; s < BEATS; s++) begin
        rsv_q[s] <= '0;
        for (int p = 0; p < 2; p++) begin
          arr_q[p][s] <= '0;
          rd_q[p][s]  <= '0;
          inbox_q[p][s].delete();
        end
      end
    end else begin
      for (int n = 0; n < MAX_FREE; n++) begin
        if (n < int'(rob_free)) held_q[9'(free_ptr_q+9'(n))] <= 1'b0;
      end
      free_ptr_q <= free_ptr_q + 9'(rob_free);
      if (reserve) begin
        for (int b = 0; b <= int'(burst_len); b++) begin
          held_q[9'(burst_rob+9'(b))] <= 1'b1;
          rsv_q[9'(burst_rob+9'(b))] <= rsv_q[9'(burst_rob+9'(b))] + 2'd1;
          rsv_serial_q[9'(burst_rob+9'(b))][2'(rsv_q[9'(burst_rob+9'(b))]+2'd1)] <= serial_q;
        end
        serial_q <= serial_q + 1;
        alloc_q  <= burst_rob + 9'(burst_len) + 9'd1;
      end
      for (int p = 0; p < 2; p++) begin
        if (issue[p] || skip_start[p]) pop_serial_q[p] <= pop_serial_q[p] + 1;
        if (issue[p]) id_serial_q[p][issue_id[p]] <= pop_serial_q[p];
        if (skip_start[p]) skip_serial_q[p] <= pop_serial_q[p];
        if (r_take[p]) inbox_q[p][r_addr[p]].push_back(id_serial_q[p][r_id[p]]);
        if (wr[p] && inbox_q[p][wr_addr[p]].size() != 0) void'(inbox_q[p][wr_addr[p]].pop_front());
        if (wr[p]) arr_q[p][wr_addr[p]] <= arr_q[p][wr_addr[p]] + 2'd1;
        if (skip[p]) arr_q[p][skip_addr[p]] <= arr_q[p][skip_addr[p]] + 2'd1;
        if (clear[p]) rd_q[p][clear_addr[p]] <= rd_q[p][clear_addr[p]] + 2'd1;
      end
    end
  end

  // PROPERTIES
  // A returning beat is never stored over unread data, and one that must wait finds a queue entry.
  a_store_k_free :
  assert property (wr[0] |-> !resident[0][wr_addr[0]]);
  a_store_v_free :
  assert property (wr[1] |-> !resident[1][wr_addr[1]]);
  a_skip_k_free :
  assert property (skip[0] |-> !resident[0][skip_addr[0]]);
  a_skip_v_free :
  assert property (skip[1] |-> !resident[1][skip_addr[1]]);
  a_park_k :
  assert property (park[0] |-> park_found[0]);
  a_park_v :
  assert property (park[1] |-> park_found[1]);

  // Every stored beat was taken for its slot and belongs to the slot's oldest
  // reservation that has no beat yet.
  a_store_known :
  assert property (store_unknown == 2'b00);
  a_store_owner :
  assert property (store_owner_bad == 2'b00);

  // Bursts and items start at the allocation pointer, and at most two
  // reservations of a slot wait for the gate.
  a_reserve_at_alloc :
  assert property (reserve |-> burst_rob == alloc_q);
  a_item_at_alloc :
  assert property (hh_kvf.item_push |-> hh_kvf.item_in[I_ROB_LSB+:ROB_ADDR_W] == alloc_q);
  a_two_waiting :
  assert property (!reserve_third);

  // Reservations never exceed the buffer, and every slot is handed back exactly once.
  a_reserve_free :
  assert property (!reserve_held);
  a_free_held :
  assert property (!free_unheld);
  a_free_in :
  assert property (!free_early);
  a_no_lost_slot :
  assert property (!lost_slot);
  a_used_count :
  assert property (hh_kvf.u_plan.rob_used_q == held_count && held_count <= BEATS);

  // The gate and the V line read only resident beats, so each gets the beat of
  // the reservation it reads.
  a_read_k_resident :
  assert property (!read_empty[0]);
  a_read_v_resident :
  assert property (!read_empty[1]);

  // Induction invariants of the hand-back proof. Slots handed back and not yet
  // cleared hold both beats, and so do slots in the V line and the slot K clears.
  a_free_at_ahead :
  assert property (free_ptr_q == hh_kvf.u_ahead.ahead_ptr_q);
  a_alloc_after_used :
  assert property (alloc_q == 9'(free_ptr_q + hh_kvf.u_plan.rob_used_q));
  a_held_window :
  assert property (!held_bad);
  a_waiting_count :
  assert property (!waiting_bad);
  a_v_clear_order :
  assert property (clear[1] |-> clear_addr[1] == v_next_q);
  a_v_line_count :
  assert property (!v_line_bad);
  a_arrive_k :
  assert property (!arrive_bad[0]);
  a_arrive_v :
  assert property (!arrive_bad[1]);
  a_ahead_in :
  assert property (!ahead_not_in);
  a_v_line_in :
  assert property (!v_line_not_in);
  a_clear_both_in :
  assert property (clear[0] |-> arr_q[0][clear_addr[0]] != rd_q[0][clear_addr[0]]
                   && arr_q[1][clear_addr[0]] != rd_q[1][clear_addr[0]]);

endmodule

bind hh_kvf hh_kvf_slot_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_slot_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
