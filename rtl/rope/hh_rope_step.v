// One micro-rotation of the pair rotator, in the direction given.
module hh_rope_step #(
    parameter STEP = 1
) (
    rot,
    up,
    x_in,
    y_in,
    x_out,
    y_out
);

  `include "hh_arith.vh"

  input rot;  // clear for elements that pass unchanged
  input up;  // turn counterclockwise, z was not negative
  input signed [RWORD_W-1:0] x_in;
  input signed [RWORD_W-1:0] y_in;
  output signed [RWORD_W-1:0] x_out;
  output signed [RWORD_W-1:0] y_out;

  wire signed [RWORD_W-1:0] y_floor = y_in >>> STEP;
  wire signed [RWORD_W-1:0] x_floor = x_in >>> STEP;
  wire [RWORD_W-1:0] y_shift = rot ? y_floor : {RWORD_W{1'b0}};
  wire [RWORD_W-1:0] x_shift = rot ? x_floor : {RWORD_W{1'b0}};

  // The direction of a lane that passes unchanged comes from a phase that was never
  // written, so it is gated too, and an unknown direction cannot reach the sum.

  hh_rope_add #(
      .WIDTH(RWORD_W)
  ) u_x (
      .sub(up && rot),
      .a  (x_in),
      .b  (y_shift),
      .sum(x_out)
  );

  hh_rope_add #(
      .WIDTH(RWORD_W)
  ) u_y (
      .sub(!up && rot),
      .a  (y_in),
      .b  (x_shift),
      .sum(y_out)
  );

endmodule
