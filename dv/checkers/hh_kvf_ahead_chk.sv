// Invariants of the early slot hand-back and the issue pacing of hh_kvf.
module hh_kvf_ahead_chk (
    input logic clk,
    input logic rst_n
);

  localparam int AHEAD_LIMIT = 64;
  localparam int PACE_LIMIT = 64;

  // SLOTS ARE CLEARED IN ORDER
  logic [8:0] read_next_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) read_next_q <= '0;
    else if (hh_kvf.cmd_clear) read_next_q <= hh_kvf.cmd_addr + 9'd1;
  end

  a_clear_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_kvf.cmd_clear |-> hh_kvf.cmd_addr == read_next_q);

  // HAND-BACK POINTER AND COUNTS
  a_ahead_ptr :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_kvf.u_ahead.ahead_ptr_q == 9'(read_next_q + hh_kvf.u_ahead.ahead_count_q));

  a_ahead_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      hh_kvf.u_ahead.ahead_count_q <= AHEAD_LIMIT);

  a_pace :
  assert property (@(posedge clk) disable iff (!rst_n) hh_kvf.u_plan.pace_q <= PACE_LIMIT);

endmodule

bind hh_kvf hh_kvf_ahead_chk u_ahead_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
