// Simulation form of the hh_kvf_port ID and store proofs.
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
    input logic [5:0] outst,
    input logic [31:0] id_free_q,
    input logic skid_valid,
    input logic [4:0] skid_id,
    input logic cap_valid_q,
    input logic cap_last_q,
    input logic [4:0] cap_id_q,
    input logic [2:0] wq_start_q
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // IDS HELD ON THE BUS
  logic [31:0] held_q;
  logic [ 5:0] held_count_q;  // one cycle late, as the port counts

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

  // INDUCTION INVARIANTS OF THE STORE PROOF
  // An ID held on the bus, presented, waiting in the skid register or named by
  // a beat in the capture register is never free.
  a_held_taken :
  assert property ((held_q & id_free_q) == '0);
  a_ar_id_taken :
  assert property (arvalid |-> !id_free_q[arid] && !held_q[arid]);
  a_skid_id_taken :
  assert property (skid_valid |-> arvalid && !id_free_q[skid_id] && !held_q[skid_id]
      && skid_id != arid);
  a_cap_last_id :
  assert property (cap_valid_q && cap_last_q |-> !held_q[cap_id_q] && !id_free_q[cap_id_q]);
  a_cap_open_id :
  assert property (cap_valid_q && !cap_last_q |-> held_q[cap_id_q]);
  a_cap_id_apart :
  assert property (cap_valid_q |-> !(arvalid && arid == cap_id_q)
      && !(skid_valid && skid_id == cap_id_q));
  a_wq_start :
  assert property (wq_start_q < 3'd6);

  // The interconnect may answer held IDs only.
  a_r_held :
  assert property (rvalid && rready |-> held_q[rid]);

endmodule

bind hh_kvf_port hh_kvf_ids_chk u_ids_chk (
    .skid_valid(u_ar_slice.skid_valid_q),
    .skid_id(u_ar_slice.skid_data_q[ADDR_W+AXI_LEN_W+:KV_ID_W]),
    .*
);
