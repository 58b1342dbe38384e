// Proof harness of hh_seq_recq: every reader gets the pushed records in order, none lost or doubled.
module hh_seq_recq_prove (
    input clk,
    input rst_n,
    input in_valid,
    input [3:0] in_data,
    input [2:0] out_ready
);
  wire in_ready;
  wire [2:0] out_valid;
  wire [11:0] out_data;

  hh_seq_recq #(
      .WIDTH  (4),
      .DEPTH  (4),
      .READERS(3)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(in_valid),
      .in_ready(in_ready),
      .in_data(in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data(out_data)
  );

  // Sequence numbers: push k carries data k mod 16; reader r expects its own count.
  reg [3:0] pushed;
  reg [3:0] popped[0:2];
  reg init = 1'b1;

  always @(posedge clk) begin
    init <= 1'b0;
    if (!rst_n) begin
      pushed <= 0;
      popped[0] <= 0;
      popped[1] <= 0;
      popped[2] <= 0;
    end else begin
      if (in_valid && in_ready) pushed <= pushed + 1;
      for (int r = 0; r < 3; r++) if (out_valid[r] && out_ready[r]) popped[r] <= popped[r] + 1;
    end
  end

  wire [ 3:0] fill0 = pushed - popped[0];
  wire [ 3:0] fill1 = pushed - popped[1];
  wire [ 3:0] fill2 = pushed - popped[2];
  wire [11:0] fills = {fill2, fill1, fill0};

  always @* begin
    assume (rst_n == !init);
    if (in_valid) assume (in_data == pushed);
    if (rst_n && !init) begin
      for (int r = 0; r < 3; r++) begin
        if (out_valid[r]) assert (out_data[r*4+:4] == popped[r]);
        assert (fills[r*4+:4] <= 4);
        assert (out_valid[r] == (pushed != popped[r]));
      end
      assert (in_ready == ((fill0 != 4) && (fill1 != 4) && (fill2 != 4)));
    end
  end
endmodule
