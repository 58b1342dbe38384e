// Add or subtract of two words, carry-select in two halves.
module hh_rope_add #(
    parameter WIDTH = 22
) (
    sub,
    a,
    b,
    sum
);

  localparam LOW_W = WIDTH / 2;
  localparam HIGH_W = WIDTH - LOW_W;

  input sub;  // a - b, otherwise a + b
  input [WIDTH-1:0] a;
  input [WIDTH-1:0] b;
  output [WIDTH-1:0] sum;

  // The high half is formed for both carries, so the carry chain is half a word
  // long. Two adds of a micro-rotation follow each other in one stage.
  wire [WIDTH-1:0] b_signed = b ^ {WIDTH{sub}};
  wire [LOW_W:0] low = {1'b0, a[LOW_W-1:0]} + {1'b0, b_signed[LOW_W-1:0]} + {{LOW_W{1'b0}}, sub};
  wire [HIGH_W-1:0] high_carry0 = a[WIDTH-1:LOW_W] + b_signed[WIDTH-1:LOW_W];
  wire [HIGH_W-1:0] high_carry1 = a[WIDTH-1:LOW_W] + b_signed[WIDTH-1:LOW_W] + 1'b1;

  assign sum = {low[LOW_W] ? high_carry1 : high_carry0, low[LOW_W-1:0]};

endmodule
