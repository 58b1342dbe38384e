// Proof harness of hh_fifo: order, nothing lost or duplicated, no overflow.
module hh_fifo_prove (
    input       clk,
    input       rst_n,
    input       in_valid,
    input [7:0] in_data,
    input       out_ready,
    input [4:0] pick_in
);

  localparam DEPTH = 3;

  wire in_ready;
  wire out_valid;
  wire [7:0] out_data;
  wire [1:0] count;

  hh_fifo #(
      .WIDTH(8),
      .DEPTH(DEPTH)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  // TRACKED ENTRY
  // One push in every 32, chosen freely in the first cycle, is followed
  // through the FIFO. Two of them are never held at once, so one copy of the
  // data is enough.
  reg  [4:0] pick;
  reg  [4:0] pushed_q;
  reg  [4:0] popped_q;
  reg  [7:0] tracked_q;
  reg        tracked_valid_q;
  reg        started_q;

  wire       push = in_valid && in_ready;
  wire       pop = out_valid && out_ready;

  initial started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) pick <= pick_in;
    if (!rst_n) begin
      pushed_q        <= 5'd0;
      popped_q        <= 5'd0;
      tracked_valid_q <= 1'b0;
    end else begin
      if (push) pushed_q <= pushed_q + 5'd1;
      if (pop) popped_q <= popped_q + 5'd1;
      if (push && pushed_q == pick) begin
        tracked_q       <= in_data;
        tracked_valid_q <= 1'b1;
      end
    end
  end

  // STORED COPY
  // The pointers wrap at DEPTH, which is not a power of two, so the slots
  // are counted modulo DEPTH here.
  wire [4:0] tracked_place = pick - popped_q;
  reg  [2:0] tracked_slot;
  reg  [2:0] write_slot;

  always @(*) begin
    tracked_slot = {1'b0, dut.rd_ptr_q} + tracked_place[2:0];
    if (tracked_slot >= DEPTH) tracked_slot = tracked_slot - DEPTH;
    write_slot = {1'b0, dut.rd_ptr_q} + {1'b0, count};
    if (write_slot >= DEPTH) write_slot = write_slot - DEPTH;
  end

  // PROPERTIES
  always @(posedge clk) begin
    assume (rst_n == started_q);
    if (started_q && rst_n) begin
      assert (count <= DEPTH);
      assert (count == pushed_q - popped_q);
      assert (in_ready == (count != DEPTH));
      assert (out_valid == (count != 0));
      if (pop && popped_q == pick) begin
        assert (tracked_valid_q);
        assert (out_data == tracked_q);
      end

      // induction invariants
      assert (dut.rd_ptr_q < DEPTH && dut.wr_ptr_q < DEPTH);
      assert (dut.wr_ptr_q == write_slot[1:0]);
      if (tracked_place < count) begin
        assert (tracked_valid_q);
        assert (dut.mem_q[tracked_slot[1:0]] == tracked_q);
      end
    end
  end

endmodule
