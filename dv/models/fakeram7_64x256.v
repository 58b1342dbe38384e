// Behavioural model of the ASAP7 fakeram7_64x256 one-port macro.
module fakeram7_64x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  5:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  localparam WORDS = 64;

  reg [255:0] mem  [0:WORDS-1];
  reg [255:0] rd_q;

  assign rd_out = rd_q;

  // The output is unknown after a write so that a read of it is seen in four-state runs.
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_q <= {256{1'bx}};
      end else begin
        rd_q <= mem[addr_in];
      end
    end
  end

endmodule
