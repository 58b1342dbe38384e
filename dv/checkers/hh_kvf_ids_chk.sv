// Simulation form of the hh_kvf_port ID proof: no read ID is held twice.
module hh_kvf_ids_chk (
    input logic clk,
    input logic rst_n,
    input logic arvalid,
    input logic arready,
    input logic [4:0] arid,
    input logic rvalid,
    input logic rready,
    input logic [4:0] rid,
    input logic rlast,
    input logic [5:0] outst
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // IDS HELD ON THE BUS
  logic [31:0] held_q;
  logic [5:0] held_count_q;  // one cycle late, as the port counts

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
      held_count_q <= '0;
    end else begin
      if (rvalid && rready && rlast) held_q[rid] <= 1'b0;
      if (arvalid && arready) held_q[arid] <= 1'b1;
      held_count_q <= 6'($countones(held_q));
    end
  end

  a_id_presented_free :
  assert property (arvalid |-> !held_q[arid] || (rvalid && rready && rlast && rid == arid));
  a_id_taken_free :
  assert property (arvalid && arready |-> !held_q[arid]);
  a_outst_held :
  assert property (outst == held_count_q);

  // The interconnect may answer held IDs only.
  a_r_held :
  assert property (rvalid && rready |-> held_q[rid]);

endmodule

bind hh_kvf_port hh_kvf_ids_chk u_ids_chk (.*);
