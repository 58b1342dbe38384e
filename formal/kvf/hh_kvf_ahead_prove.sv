// Proof harness of reorder-buffer slot ownership under early free, with the read ports abstracted.
module hh_kvf_ahead_prove (
    input       clk,
    input       rst_n,
    input       plan_go,
    input [1:0] plan_len,
    input       plan_start,
    input       read_go,
    input       start_go,
    input [7:0] arrive_k,
    input [7:0] arrive_v
);

  localparam BEATS = 8;
  localparam SPAN = 2;
  localparam AHEAD = 4;
  localparam SLOT_W = 3;
  localparam FREE_W = 2;
`ifdef V_LAG
  localparam V_LAG = `V_LAG;
`else
  localparam V_LAG = 2;
`endif

  integer i;
  reg started_q;
  initial started_q = 1'b0;

  // SLOT COUNTERS
  // Per slot, modulo 4: reservations, beats arrived and beats read on each
  // port. A port stores a beat only in a slot whose previous beat has been
  // read, as hh_kvf_port does, so a beat is resident while arrived and read
  // differ, and it is then the beat of the oldest unread reservation.
  reg [1:0] rsv_q[0:BEATS-1];
  reg [1:0] arr_k_q[0:BEATS-1];
  reg [1:0] arr_v_q[0:BEATS-1];
  reg [1:0] rd_k_q[0:BEATS-1];
  reg [1:0] rd_v_q[0:BEATS-1];
  reg [BEATS-1:0] held_q;  // reserved and not yet handed back
  reg [BEATS-1:0] resident_k;
  reg [BEATS-1:0] resident_v;

  always @(*) begin
    for (i = 0; i < BEATS; i = i + 1) begin
      resident_k[i] = (arr_k_q[i] != rd_k_q[i]);
      resident_v[i] = (arr_v_q[i] != rd_v_q[i]);
    end
  end

  // PLANNER
  reg [SLOT_W-1:0] alloc_q;
  reg [SLOT_W:0] used_q;
  reg [SLOT_W-1:0] free_ptr_q;
  reg [SLOT_W-1:0] read_ptr_q;
  reg [1:0] start_count_q;
  wire [FREE_W-1:0] rob_free;
  wire [3:0] plan_beats = {2'b00, plan_len} + 4'd1;
  wire start_full = (start_count_q == 2'd2);
  wire plan_push = plan_go && ((used_q + plan_beats) <= BEATS) && (!plan_start || !start_full);

  // PASS STARTS
  reg [SLOT_W-1:0] start_slot_q[0:1];
  wire start_push = plan_push && plan_start;
  wire start_at_head = (start_count_q != 2'd0) && (start_slot_q[0] == read_ptr_q);
  wire start_pop = start_at_head && start_go;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_count_q <= 2'd0;
    end else begin
      if (start_pop) start_slot_q[0] <= start_slot_q[1];
      if (start_push) begin
        if (start_count_q - (start_pop ? 2'd1 : 2'd0) == 2'd0) start_slot_q[0] <= alloc_q;
        else start_slot_q[1] <= alloc_q;
      end
      start_count_q <= start_count_q + (start_push ? 2'd1 : 2'd0) - (start_pop ? 2'd1 : 2'd0);
    end
  end

  // READER
  // In slot order, once K and V of the slot are resident. K is cleared one
  // cycle after the decision and V V_LAG cycles after K, as the gate's
  // command register and the V line do.
  wire read_take = read_go && (rd_k_q[read_ptr_q] != rsv_q[read_ptr_q]) && resident_k[read_ptr_q]
      && resident_v[read_ptr_q] && !start_at_head;

  reg k_clear_q;
  reg [SLOT_W-1:0] k_addr_q;
  reg [V_LAG-1:0] v_clear_q;
  reg [SLOT_W-1:0] v_addr_q[0:V_LAG-1];
  wire v_clear = v_clear_q[V_LAG-1];
  wire [SLOT_W-1:0] v_addr = v_addr_q[V_LAG-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      read_ptr_q <= {SLOT_W{1'b0}};
      k_clear_q  <= 1'b0;
      v_clear_q  <= {V_LAG{1'b0}};
    end else begin
      read_ptr_q <= read_ptr_q + (read_take ? 1'b1 : 1'b0);
      k_clear_q  <= read_take;
      v_clear_q  <= {v_clear_q[V_LAG-2:0], k_clear_q};
    end
    k_addr_q    <= read_ptr_q;
    v_addr_q[0] <= k_addr_q;
    for (i = 1; i < V_LAG; i = i + 1) v_addr_q[i] <= v_addr_q[i-1];
  end

  // EARLY FREE
  hh_kvf_ahead #(
      .BUFFER_BEATS(BEATS),
      .SPAN_BEATS  (SPAN),
      .AHEAD_BEATS (AHEAD)
  ) u_ahead (
      .clk       (clk),
      .rst_n     (rst_n),
      .resident_k(resident_k),
      .resident_v(resident_v),
      .rd_clear  (k_clear_q),
      .start_push(start_push),
      .start_pop (start_pop),
      .start_slot(alloc_q),
      .k_ar_take (1'b0),
      .k_ar_id   (5'd0),
      .k_r_take  (1'b0),
      .k_r_id    (5'd0),
      .v_ar_take (1'b0),
      .v_ar_id   (5'd0),
      .v_r_take  (1'b0),
      .v_r_id    (5'd0),
      .rob_free  (rob_free)
  );

  // LEDGER UPDATE
  reg [ BEATS-1:0] reserve_now;
  reg [ BEATS-1:0] freed_now;
  reg [SLOT_W-1:0] slot;

  always @(*) begin
    reserve_now = {BEATS{1'b0}};
    freed_now   = {BEATS{1'b0}};
    for (i = 0; i < 4; i = i + 1) begin
      slot = alloc_q + i[SLOT_W-1:0];
      if (plan_push && i <= plan_len) reserve_now[slot] = 1'b1;
    end
    for (i = 0; i < SPAN; i = i + 1) begin
      slot = free_ptr_q + i[SLOT_W-1:0];
      if (i < rob_free) freed_now[slot] = 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      alloc_q    <= {SLOT_W{1'b0}};
      used_q     <= {(SLOT_W + 1) {1'b0}};
      free_ptr_q <= {SLOT_W{1'b0}};
      held_q     <= {BEATS{1'b0}};
      for (i = 0; i < BEATS; i = i + 1) begin
        rsv_q[i]   <= 2'd0;
        arr_k_q[i] <= 2'd0;
        arr_v_q[i] <= 2'd0;
        rd_k_q[i]  <= 2'd0;
        rd_v_q[i]  <= 2'd0;
      end
    end else begin
      alloc_q    <= alloc_q + (plan_push ? plan_beats : 4'd0);
      used_q     <= used_q + (plan_push ? plan_beats : 4'd0) - rob_free;
      free_ptr_q <= free_ptr_q + rob_free;
      held_q     <= (held_q & ~freed_now) | reserve_now;
      for (i = 0; i < BEATS; i = i + 1) begin
        if (reserve_now[i]) rsv_q[i] <= rsv_q[i] + 2'd1;
        // memory returns a reserved beat only into a slot whose last beat was read
        if (arrive_k[i] && arr_k_q[i] != rsv_q[i] && !resident_k[i])
          arr_k_q[i] <= arr_k_q[i] + 2'd1;
        if (arrive_v[i] && arr_v_q[i] != rsv_q[i] && !resident_v[i])
          arr_v_q[i] <= arr_v_q[i] + 2'd1;
        if (k_clear_q && k_addr_q == i) rd_k_q[i] <= rd_k_q[i] + 2'd1;
        if (v_clear && v_addr == i) rd_v_q[i] <= rd_v_q[i] + 2'd1;
      end
    end
  end

  // CLEAR POINTERS
  // K clears a slot one cycle after the reader passes it, and the V line
  // clears the same slots V_LAG cycles later, in the same order.
  reg [SLOT_W-1:0] k_clear_ptr;  // next slot K will clear
  reg [SLOT_W-1:0] v_clear_ptr;  // next slot V will clear
  reg [SLOT_W-1:0] v_line_addr[0:V_LAG-1];  // slot each V line stage must hold
  reg [SLOT_W:0] v_pending;
  reg [4:0] unread;  // reservations K has not read, handed back or not
  reg [SLOT_W-1:0] k_offset;
  reg [SLOT_W-1:0] v_offset;
  reg [SLOT_W-1:0] free_offset;
  reg [1:0] k_waiting[0:BEATS-1];
  reg [BEATS-1:0] ahead_window;
  reg [BEATS-1:0] v_window;
  reg [BEATS-1:0] held_window;

  always @(*) begin
    k_clear_ptr = read_ptr_q - {{(SLOT_W - 1) {1'b0}}, k_clear_q};
    v_pending   = {(SLOT_W + 1) {1'b0}};
    for (i = 0; i < V_LAG; i = i + 1) begin
      v_pending      = v_pending + {{SLOT_W{1'b0}}, v_clear_q[i]};
      v_line_addr[i] = k_clear_ptr - v_pending[SLOT_W-1:0];
    end
    v_clear_ptr = k_clear_ptr - v_pending[SLOT_W-1:0];
    unread = {2'b00, u_ahead.ahead_count_q} + {1'b0, used_q};
    for (i = 0; i < BEATS; i = i + 1) begin
      k_offset = i[SLOT_W-1:0] - k_clear_ptr;
      v_offset = i[SLOT_W-1:0] - v_clear_ptr;
      free_offset = i[SLOT_W-1:0] - free_ptr_q;
      k_waiting[i] = (k_offset < unread) + (k_offset + BEATS < unread);
      ahead_window[i] = (k_offset < u_ahead.ahead_count_q);
      v_window[i] = (v_offset < v_pending);
      held_window[i] = (free_offset < used_q);
    end
  end

  // PROPERTIES
  always @(posedge clk) begin
    started_q <= 1'b1;
    assume (rst_n == started_q);
    if (started_q && rst_n) begin
      assert (used_q <= BEATS);
      for (i = 0; i < BEATS; i = i + 1) begin
        // reservations never exceed the buffer: a slot is reserved only when free
        if (reserve_now[i]) assert (!held_q[i]);
        // every reserved slot is handed back exactly once, and only when the K
        // and V beats of its last reservation are both in or K has read it
        if (freed_now[i]) begin
          assert (held_q[i]);
          assert ((arr_k_q[i] == rsv_q[i] && arr_v_q[i] == rsv_q[i])
                  || (k_clear_q && k_addr_q == i && rd_k_q[i] + 2'd1 == rsv_q[i]));
        end
        // at most two reservations of a slot wait for the reader
        assert (rsv_q[i] - rd_k_q[i] <= 2'd2);
        assert (rsv_q[i] - rd_v_q[i] <= 2'd2);
      end
      // a slot the reader has passed is handed back by then, so none is lost
      if (k_clear_q && rd_k_q[k_addr_q] + 2'd1 == rsv_q[k_addr_q])
        assert (!held_q[k_addr_q] || freed_now[k_addr_q]);
      // the V line reads only a beat of the reservation whose K was read
      if (v_clear) assert (resident_v[v_addr]);

      // induction invariants
      assert (free_ptr_q == u_ahead.ahead_ptr_q);
      assert (u_ahead.ahead_ptr_q == k_clear_ptr + u_ahead.ahead_count_q);
      assert (u_ahead.ahead_count_q <= AHEAD);
      assert (alloc_q == free_ptr_q + used_q[SLOT_W-1:0]);
      assert (held_q == held_window);
      if (k_clear_q) assert (k_addr_q == k_clear_ptr);
      for (i = 0; i < V_LAG; i = i + 1) begin
        if (v_clear_q[i]) assert (v_addr_q[i] == v_line_addr[i]);
      end
      for (i = 0; i < BEATS; i = i + 1) begin
        assert (rsv_q[i] - rd_k_q[i] == k_waiting[i]);
        assert (rd_k_q[i] - rd_v_q[i] == {1'b0, v_window[i]});
        assert (arr_k_q[i] - rd_k_q[i] <= 2'd1);
        assert (arr_v_q[i] - rd_v_q[i] <= 2'd1);
        assert (arr_k_q[i] - rd_k_q[i] <= rsv_q[i] - rd_k_q[i]);
        assert (arr_v_q[i] - rd_v_q[i] <= rsv_q[i] - rd_v_q[i]);
        if (ahead_window[i] || (k_clear_q && k_addr_q == i))
          assert (resident_k[i] && resident_v[i]);
        if (v_window[i]) assert (resident_v[i]);
      end
    end
  end

`ifdef REACH
  // The depth of the bounded proof reaches a slot reserved again before its
  // beats are read, a V beat waiting for the V read of the slot's previous
  // one, and a span handed back on top of another.
  always @(posedge clk) begin
    if (started_q && rst_n) begin
      cover (rsv_q[3] - rd_k_q[3] == 2'd2);
      cover (arrive_v[3] && arr_v_q[3] != rsv_q[3] && resident_v[3] && !resident_k[3]);
      cover (rob_free == 2'd2 && u_ahead.ahead_count_q != 3'd0);
    end
  end
`endif

endmodule
