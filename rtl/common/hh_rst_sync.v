// Reset synchronizer with asynchronous assertion and two-flop release.
module hh_rst_sync (
    input  clk,
    input  rst_in_n,
    output rst_out_n,
    output rst_port_n
);

  reg [1:0] sync_q;
  reg port_q;  // copy of the last stage for port readies that rise with the release

  always @(posedge clk or negedge rst_in_n) begin
    if (!rst_in_n) begin
      sync_q <= 2'b00;
      port_q <= 1'b0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
      port_q <= sync_q[0];
    end
  end

  assign rst_out_n  = sync_q[1];
  assign rst_port_n = port_q;

endmodule
