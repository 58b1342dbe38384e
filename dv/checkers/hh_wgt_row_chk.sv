// Bound checker of one hh_wgt_row: every non-empty substream holds ln w <= 0 and a finite s.
module hh_wgt_row_chk (
    input logic clk,
    input logic rst_n,
    input logic [3:0] empty_q,
    input logic poison_q,
    input logic [31:0] state_s_q[4],
    input logic [31:0] state_la_q[4],
    input logic [15:0] state_lb_q[4]
);

  for (genvar j = 0; j < 4; j++) begin : g_sub
    a_lnw_not_positive :
    assert property (@(posedge clk) disable iff (!rst_n) !empty_q[j] && !poison_q |-> $signed(
        {state_la_q[j][31], state_la_q[j]}
    ) - $signed(
        {17'd0, state_lb_q[j]}
    ) <= 0)
    else $error("hh_wgt_row: substream %0d holds ln w above zero", j);

    a_lb_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        !empty_q[j] && !poison_q |-> state_lb_q[j] <= 16'd41586)
    else $error("hh_wgt_row: substream %0d holds R - Q above the largest R", j);

    a_s_finite :
    assert property (@(posedge clk) disable iff (!rst_n)
        !empty_q[j] && !poison_q |-> state_s_q[j][30:23] != 8'hFF)
    else $error("hh_wgt_row: substream %0d holds a non-finite s", j);
  end

endmodule

bind hh_wgt_row hh_wgt_row_chk u_chk (.*);
