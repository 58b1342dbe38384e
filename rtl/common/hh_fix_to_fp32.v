// Exact FP32 value of the fixed-point weight v * 2^-24.
module hh_fix_to_fp32 (
    input  [24:0] v,
    output [31:0] f
);

  localparam [7:0] EXP_HALF = 8'd126;

  function [4:0] lead_zeros;
    input [23:0] value;
    integer i;
    begin
      lead_zeros = 5'd24;
      for (i = 0; i < 24; i = i + 1) begin
        if (value[i]) begin
          lead_zeros = 5'd23 - i[4:0];
        end
      end
    end
  endfunction

  wire [ 4:0] zeros = lead_zeros(v[23:0]);
  wire [22:0] frac = v[22:0] << zeros;
  wire [ 7:0] exponent = EXP_HALF - {3'd0, zeros};

  assign f = v[24] ? 32'h3F80_0000 : (v[23:0] == 24'd0) ? 32'd0 : {1'b0, exponent, frac};

endmodule
