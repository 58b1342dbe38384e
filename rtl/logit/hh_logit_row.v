// Soft cap of one row's score and the final add of its bias.
module hh_logit_row (
    clk,
    pass_softcap,
    pass_alibi,
    row_u,
    row_cap,
    row_bias,
    row_s
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"

  // STAGE BUDGET
  localparam IN_LAT = 1;  // score register
  localparam MUL_LAT = FP32_MUL_SPLIT_LAT;  // cap multiply
  localparam ADD_LAT = FP32_ADD_SPLIT_LAT;  // bias add
  localparam CAP_AT = IN_LAT + TANH_LAT;  // T(u) enters the cap multiply
  localparam SUM_AT = CAP_AT + MUL_LAT;  // capped score enters the add

  input clk;
  input pass_softcap;
  input pass_alibi;
  input [FP32_W-1:0] row_u;  // stage 0
  input [FP32_W-1:0] row_cap;  // stage CAP_AT
  input [FP32_W-1:0] row_bias;  // stage SUM_AT
  output [FP32_W-1:0] row_s;  // stage LOGIT_LAT

  // SCORE REGISTER
  // The first register also starts the delay of u for passes without a soft
  // cap.
  reg [FP32_W-1:0] u_q[1:SUM_AT];
  integer t;

  always @(posedge clk) begin
    u_q[1] <= row_u;
    for (t = 2; t <= SUM_AT; t = t + 1) begin
      u_q[t] <= u_q[t-1];
    end
  end

  // SOFT CAP
  wire [FP32_W-1:0] tanh_u;
  wire [FP32_W-1:0] capped;

  hh_logit_tanh u_tanh (
      .clk(clk),
      .u  (u_q[IN_LAT]),
      .t  (tanh_u)
  );

  hh_fp32_mul #(
      .PRODUCT_STAGES(2)
  ) u_cap (
      .clk(clk),
      .a  (row_cap),
      .b  (tanh_u),
      .p  (capped)
  );

  // Passes without a soft cap take u as it came.
  wire [FP32_W-1:0] c_s = pass_softcap ? capped : u_q[SUM_AT];

  // BIAS ADD
  wire [FP32_W-1:0] biased;

  hh_fp32_add #(
      .STAGES(3)
  ) u_add (
      .clk(clk),
      .a  (c_s),
      .b  (row_bias),
      .s  (biased)
  );

  // Passes without ALiBi take the capped score as it is.
  reg [FP32_W-1:0] c_q[1:ADD_LAT];

  always @(posedge clk) begin
    c_q[1] <= c_s;
    for (t = 2; t <= ADD_LAT; t = t + 1) begin
      c_q[t] <= c_q[t-1];
    end
  end

  assign row_s = pass_alibi ? biased : c_q[ADD_LAT];

endmodule
