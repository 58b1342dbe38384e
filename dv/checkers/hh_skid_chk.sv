// Bound checker of hh_skid: order, nothing lost or duplicated, outputs held, registered ready.
module hh_skid_chk #(
    parameter WIDTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic out_taken
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // REFERENCE QUEUE
  logic [WIDTH-1:0] expected[$];
  logic head_ok;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  always_comb head_ok = (expected.size() != 0) && (expected[0] === out_data);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(in_data);
    end
  end

  a_held :
  assert property (expected.size() <= 2);
  a_ready_when_room :
  assert property (in_ready == (expected.size() < 2));
  a_valid_when_held :
  assert property (out_valid == (expected.size() != 0));
  a_order :
  assert property (out_valid |-> head_ok)
  else $error("%m: head %0d entries, out_data %h", expected.size(), out_data);

  // OUTPUTS HELD UNTIL TAKEN
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));
  a_taken :
  assert property (out_taken == $past(pop));

  // The output and the ready are flops of the slice.
  a_out_registered :
  assert property (out_valid === hh_skid.main_valid_q && out_data === hh_skid.main_data_q);
  a_ready_registered :
  assert property (in_ready === !hh_skid.skid_valid_q);

endmodule

bind hh_skid hh_skid_chk #(.WIDTH(WIDTH)) u_chk (.*);
