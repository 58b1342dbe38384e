// Two-stage 32 x 32 multiplier with the low 48 product bits.
module hh_kvf_mul (
    input         clk,
    input         enable,
    input  [31:0] a,
    input  [31:0] b,
    output [47:0] product
);

  // PARTIAL PRODUCTS
  reg [31:0] pp_ll_s1;
  reg [31:0] pp_lh_s1;
  reg [31:0] pp_hl_s1;
  reg [15:0] pp_hh_s1;

  always @(posedge clk) begin
    if (enable) begin
      pp_ll_s1 <= a[15:0] * b[15:0];
      pp_lh_s1 <= a[15:0] * b[31:16];
      pp_hl_s1 <= a[31:16] * b[15:0];
      pp_hh_s1 <= a[31:16] * b[31:16];
    end
  end

  // SUM
  reg [47:0] product_s2;

  always @(posedge clk) begin
    if (enable) begin
      product_s2 <= {16'd0, pp_ll_s1} + {pp_lh_s1, 16'd0} + {pp_hl_s1, 16'd0} + {pp_hh_s1, 32'd0};
    end
  end

  assign product = product_s2;

endmodule
