// FP32 to BF16 with saturation to the largest finite value.
module hh_mrg_bf16 (
    input  [31:0] value,
    output [15:0] rounded
);

  localparam [15:0] BF16_MAX_MAG = 16'h7F7F;
  localparam [15:0] BF16_NAN = 16'h7FC0;

  wire is_nan = (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
  wire is_inf = (value[30:23] == 8'hFF) && (value[22:0] == 23'd0);
  wire is_tiny = (value[30:23] == 8'd0);

  wire round_up = value[15] && ((|value[14:0]) || value[16]);
  wire [15:0] sum = value[31:16] + {15'd0, round_up};

  // A carry into exponent 255 is an overflow and saturates.
  wire overflow = is_inf || (sum[14:7] == 8'hFF);

  assign rounded = is_nan ? BF16_NAN :
                   is_tiny ? {value[31], 15'd0} :
                   overflow ? {value[31], BF16_MAX_MAG[14:0]} : sum;

endmodule
