// Simulation form of the hh_mport progress proof: every pending request is granted within a bound.
module hh_mport_progress_chk (
    input logic clk,
    input logic rst_n
);

  localparam int NUM_RD = 5;
  localparam int AR_WAIT_MAX = 5;
  localparam int AW_WAIT_MAX = 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WAITS
  // Cycles in which a request waits in its client slot while the arbiter
  // could pass one on, which it does only while the port is live. The slot is
  // taken exactly while the client's ready is low.
  logic [NUM_RD-1:0] ar_ready;
  logic [1:0] aw_ready;
  logic [3:0] ar_wait_q[NUM_RD];
  logic [3:0] aw_wait_q[2];
  logic bus_ready_q;  // ARREADY high in every cycle since reset

  assign ar_ready = {
    hh_mport.mp_kvf_arready,
    hh_mport.mp_mrg_arready,
    hh_mport.mp_deq_arready,
    hh_mport.mp_bt_arready,
    hh_mport.mp_cmd_arready
  };
  assign aw_ready = {hh_mport.mp_mrg_awready, hh_mport.mp_cmd_awready};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bus_ready_q <= 1'b1;
      for (int c = 0; c < NUM_RD; c++) ar_wait_q[c] <= '0;
      for (int w = 0; w < 2; w++) aw_wait_q[w] <= '0;
    end else begin
      bus_ready_q <= bus_ready_q && hh_mport.mg_arready;
      for (int c = 0; c < NUM_RD; c++) begin
        if (ar_ready[c]) ar_wait_q[c] <= '0;
        else if (hh_mport.ar_in_ready && hh_mport.live && ar_wait_q[c] != 4'd15)
          ar_wait_q[c] <= ar_wait_q[c] + 4'd1;
      end
      for (int w = 0; w < 2; w++) begin
        if (aw_ready[w]) aw_wait_q[w] <= '0;
        else if (hh_mport.aw_in_ready && hh_mport.wq_in_ready && hh_mport.live &&
                 aw_wait_q[w] != 4'd15)
          aw_wait_q[w] <= aw_wait_q[w] + 4'd1;
      end
    end
  end

  a_ar_granted :
  assert property (ar_wait_q[0] <= AR_WAIT_MAX && ar_wait_q[1] <= AR_WAIT_MAX
                   && ar_wait_q[2] <= AR_WAIT_MAX && ar_wait_q[3] <= AR_WAIT_MAX
                   && ar_wait_q[4] <= AR_WAIT_MAX);
  // While the bus has accepted every request, the AR queue has room, so the
  // read bound is then a bound in cycles.
  a_ar_room :
  assert property (bus_ready_q && hh_mport.mg_arready |-> hh_mport.ar_in_ready);

  a_aw_granted :
  assert property (aw_wait_q[0] <= AW_WAIT_MAX && aw_wait_q[1] <= AW_WAIT_MAX);

endmodule

bind hh_mport hh_mport_progress_chk u_progress_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
