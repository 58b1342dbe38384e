// Simulation form of the entry-gate progress proof of hh_kvf.
module hh_kvf_gate_prop_chk (
    input logic clk,
    input logic rst_n
);

  `include "hh_pipe.vh"

  localparam int START_WAIT_MAX = V_DELAY + ROPE_LAT + LOGIT_LAT + 2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // WAITS
  wire key_ready = hh_kvf.u_gate.head_data && hh_kvf.u_gate.key_resident
      && hh_kvf.u_gate.scales_ready;
  wire start_ready = hh_kvf.u_gate.item_valid && (hh_kvf.u_gate.head_kind == 2'd1)
      && (hh_kvf.u_gate.credit_q != 3'd0) && hh_kvf.u_gate.released && !hh_kvf.u_gate.key_busy_q;

  logic [1:0] busy_run_q;
  logic [5:0] start_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_run_q   <= '0;
      start_wait_q <= '0;
    end else begin
      if (!hh_kvf.u_gate.key_busy_q) busy_run_q <= '0;
      else if (busy_run_q != 2'd3) busy_run_q <= busy_run_q + 2'd1;
      if (!start_ready || hh_kvf.u_gate.start_go) start_wait_q <= '0;
      else if (start_wait_q != 6'd63) start_wait_q <= start_wait_q + 6'd1;
    end
  end

  // A key whose beats and scales are all in has its first beat read at once.
  a_key_goes :
  assert property (key_ready |-> hh_kvf.u_gate.key_go || hh_kvf.u_gate.key_busy_q);

  // Its beats are read on consecutive cycles, at most four of them.
  a_key_beats :
  assert property (hh_kvf.u_gate.key_busy_q |-> busy_run_q < 2'd3);

  // A START with its query credit, after the previous pass's release, waits
  // only for the V line to drain.
  a_start_goes :
  assert property (start_wait_q <= START_WAIT_MAX);

endmodule

bind hh_kvf hh_kvf_gate_prop_chk u_gate_prop_chk (
    .clk  (clk),
    .rst_n(rst_n)
);
