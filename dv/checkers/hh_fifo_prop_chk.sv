// Simulation form of the hh_fifo proof: order, nothing lost or duplicated, no overflow.
module hh_fifo_prop_chk #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic out_valid,
    input logic out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [$clog2(DEPTH+1)-1:0] count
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

  // STORED ENTRIES
  logic stored_ok;
  int   write_slot;

  always_comb begin
    int slot;
    stored_ok  = 1'b1;
    write_slot = (int'(hh_fifo.rd_ptr_q) + int'(count)) % DEPTH;
    for (int n = 0; n < DEPTH; n++) begin
      slot = (int'(hh_fifo.rd_ptr_q) + n) % DEPTH;
      if (n < expected.size() && hh_fifo.mem_q[slot] !== expected[n]) stored_ok = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (pop && expected.size() != 0) void'(expected.pop_front());
      if (push) expected.push_back(in_data);
    end
  end

  a_count :
  assert property (count == expected.size() && count <= DEPTH);
  a_ready_when_room :
  assert property (in_ready == (count != DEPTH));
  a_valid_when_held :
  assert property (out_valid == (count != 0));
  a_ptr_range :
  assert property (hh_fifo.rd_ptr_q < DEPTH && hh_fifo.wr_ptr_q < DEPTH);
  a_ptr_gap :
  assert property (int'(hh_fifo.wr_ptr_q) == write_slot);
  a_stored :
  assert property (stored_ok);
  a_order :
  assert property (out_valid |-> head_ok)
  else $error("%m: head %0d entries, out_data %h", expected.size(), out_data);

endmodule

bind hh_fifo hh_fifo_prop_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_prop_chk (.*);
