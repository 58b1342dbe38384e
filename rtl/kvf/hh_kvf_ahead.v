// Early release of reorder-buffer slots to the planner.
module hh_kvf_ahead (
    clk,
    rst_n,
    resident_k,
    resident_v,
    rd_clear,
    start_push,
    start_pop,
    start_slot,
    k_ar_take,
    k_ar_id,
    k_r_take,
    k_r_id,
    v_ar_take,
    v_ar_id,
    v_r_take,
    v_r_id,
    rob_free
);

  `include "hh_defs.vh"

  // Reduced only in proofs
  parameter BUFFER_BEATS = ROB_BEATS;
  parameter SPAN_BEATS = 16;
  parameter AHEAD_BEATS = 64;

  localparam ROB_ADDR_W = $clog2(BUFFER_BEATS);
  localparam SPAN_W = $clog2(SPAN_BEATS);
  localparam NUM_SPANS = BUFFER_BEATS / SPAN_BEATS;
  localparam AHEAD_W = $clog2(AHEAD_BEATS + 1);
  localparam ROB_FREE_W = SPAN_W + 1;
  localparam SLOW_CYCLES = 128;  // AR to first beat
  localparam STARTS_W = 7;

  input clk;
  input rst_n;
  input [BUFFER_BEATS-1:0] resident_k;
  input [BUFFER_BEATS-1:0] resident_v;
  input rd_clear;
  input start_push;
  input start_pop;
  input [ROB_ADDR_W-1:0] start_slot;
  input k_ar_take;
  input [KV_ID_W-1:0] k_ar_id;
  input k_r_take;
  input [KV_ID_W-1:0] k_r_id;
  input v_ar_take;
  input [KV_ID_W-1:0] v_ar_id;
  input v_r_take;
  input [KV_ID_W-1:0] v_r_id;
  output [ROB_FREE_W-1:0] rob_free;

  integer i;

  // LATENCY SAMPLES
  // Slots are handed back early only while the last sampled latency of both ports is
  // long, because a faster memory would find RREADY low.
  wire k_slow;
  wire v_slow;

  hh_kvf_latency #(
      .ID_W       (KV_ID_W),
      .SLOW_CYCLES(SLOW_CYCLES)
  ) u_klatency (
      .clk    (clk),
      .rst_n  (rst_n),
      .ar_take(k_ar_take),
      .ar_id  (k_ar_id),
      .r_take (k_r_take),
      .r_id   (k_r_id),
      .slow   (k_slow)
  );

  hh_kvf_latency #(
      .ID_W       (KV_ID_W),
      .SLOW_CYCLES(SLOW_CYCLES)
  ) u_vlatency (
      .clk    (clk),
      .rst_n  (rst_n),
      .ar_take(v_ar_take),
      .ar_id  (v_ar_id),
      .r_take (v_r_take),
      .r_id   (v_r_id),
      .slow   (v_slow)
  );

  // RESIDENT SPANS
  reg [NUM_SPANS-1:0] span_in;

  always @(*) begin
    for (i = 0; i < NUM_SPANS; i = i + 1) begin
      span_in[i] = &(resident_k[i*SPAN_BEATS+:SPAN_BEATS] & resident_v[i*SPAN_BEATS+:SPAN_BEATS]);
    end
  end

  reg [ROB_ADDR_W-1:0] ahead_ptr_q;  // first slot not yet handed back
  reg [AHEAD_W-1:0] ahead_count_q;  // slots handed back and not yet read

  // PASS BOUNDARY
  // Slots are handed back early only up to the next pass, because the gate may wait
  // long at a START. With two STARTs queued, nothing is handed back until the gate
  // reaches the later pass.
  reg [STARTS_W-1:0] starts_ahead_q;  // START items queued for the gate
  reg boundary_known_q;
  reg [ROB_ADDR_W-1:0] boundary_q;  // first slot of the next pass
  wire [STARTS_W-1:0] starts_kept = starts_ahead_q - {{(STARTS_W - 1) {1'b0}}, start_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_ahead_q   <= {STARTS_W{1'b0}};
      boundary_known_q <= 1'b0;
      boundary_q       <= {ROB_ADDR_W{1'b0}};
    end else begin
      starts_ahead_q <= starts_kept + {{(STARTS_W - 1) {1'b0}}, start_push};
      if (start_push && (starts_kept == {STARTS_W{1'b0}})) begin
        boundary_known_q <= 1'b1;
        boundary_q       <= start_slot;
      end else if (start_pop) begin
        boundary_known_q <= 1'b0;
      end
    end
  end

  wire [ROB_ADDR_W-1:0] boundary_gap = boundary_q - ahead_ptr_q;
  wire before_boundary = (starts_ahead_q == {STARTS_W{1'b0}})
      || (starts_ahead_q == {{(STARTS_W - 1) {1'b0}}, 1'b1}) && boundary_known_q
      && (boundary_gap >= SPAN_BEATS[ROB_ADDR_W-1:0]);

  // AHEAD POINTER
  // Slots from the gate's next read up to ahead_ptr_q were handed back already and
  // must not be freed again.
  wire clear_own = rd_clear && (ahead_count_q == {AHEAD_W{1'b0}});
  wire span_go = before_boundary && k_slow && v_slow && (ahead_ptr_q[SPAN_W-1:0] == {SPAN_W{1'b0}})
      && span_in[ahead_ptr_q[ROB_ADDR_W-1:SPAN_W]]
      && ({1'b0, ahead_count_q} + SPAN_BEATS <= AHEAD_BEATS + {{AHEAD_W{1'b0}}, rd_clear});
  wire [AHEAD_W-1:0] ahead_add = span_go ? SPAN_BEATS[AHEAD_W-1:0] : {AHEAD_W{1'b0}};
  wire ahead_sub = rd_clear && (!clear_own || span_go);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ahead_ptr_q   <= {ROB_ADDR_W{1'b0}};
      ahead_count_q <= {AHEAD_W{1'b0}};
    end else begin
      if (span_go) begin
        ahead_ptr_q <= ahead_ptr_q + SPAN_BEATS[ROB_ADDR_W-1:0];
      end else if (clear_own) begin
        ahead_ptr_q <= ahead_ptr_q + 1'b1;
      end
      ahead_count_q <= ahead_count_q + ahead_add - {{(AHEAD_W - 1) {1'b0}}, ahead_sub};
    end
  end

  assign rob_free = span_go ? SPAN_BEATS[ROB_FREE_W-1:0] : {{(ROB_FREE_W - 1) {1'b0}}, clear_own};

endmodule
