// ALiBi bias of one row: the key's distance from the row's query times the row's slope.
module hh_logit_bias (
    clk,
    key_position,
    row_qpos,
    row_slope,
    bias
);

  `include "hh_defs.vh"

  // The distance of two positions has abs(D) < 2^POS_W, which the 24-bit FP32
  // significand holds whole.
  localparam EXP_W = 8;  // FP32 exponent field
  localparam [EXP_W-1:0] EXP_TOP = 8'd127 + POS_W - 1;  // exponent of a distance at bit POS_W - 1
  localparam ZEROS_W = 5;

  input clk;
  input [POS_W-1:0] key_position;  // stage 0
  input [POS_W-1:0] row_qpos;  // stage 0
  input [FP32_W-1:0] row_slope;  // stage 2
  output [FP32_W-1:0] bias;  // stage 5

  // STAGE 1: DISTANCE
  // Both differences are formed at once, so the magnitude needs no negation.
  wire [POS_W:0] ahead = {1'b0, key_position} - {1'b0, row_qpos};
  wire [POS_W-1:0] behind = row_qpos - key_position;

  reg dist_sign_s1;
  reg [POS_W-1:0] dist_mag_s1;

  always @(posedge clk) begin
    dist_sign_s1 <= ahead[POS_W];
    dist_mag_s1  <= ahead[POS_W] ? behind : ahead[POS_W-1:0];
  end

  // STAGE 2: EXACT FP32 DISTANCE
  function [ZEROS_W-1:0] lead_zeros;
    input [POS_W-1:0] value;
    integer i;
    begin
      lead_zeros = POS_W[ZEROS_W-1:0];
      for (i = 0; i < POS_W; i = i + 1) begin
        if (value[i]) begin
          lead_zeros = POS_W[ZEROS_W-1:0] - 1'b1 - i[ZEROS_W-1:0];
        end
      end
    end
  endfunction

  wire [ZEROS_W-1:0] dist_zeros = lead_zeros(dist_mag_s1);
  /* verilator lint_off UNUSEDSIGNAL */
  // Implied one at bit POS_W - 1
  wire [POS_W-1:0] dist_norm = dist_mag_s1 << dist_zeros;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EXP_W-1:0] dist_exp = EXP_TOP - {{(EXP_W - ZEROS_W) {1'b0}}, dist_zeros};

  reg [FP32_W-1:0] dist_s2;

  always @(posedge clk) begin
    if (dist_mag_s1 == {POS_W{1'b0}}) begin
      dist_s2 <= {FP32_W{1'b0}};
    end else begin
      dist_s2 <= {dist_sign_s1, dist_exp, dist_norm[POS_W-2:0]};
    end
  end

  // STAGES 3 TO 5: PRODUCT
  hh_fp32_mul #(
      .PRODUCT_STAGES(2)
  ) u_mul (
      .clk(clk),
      .a  (row_slope),
      .b  (dist_s2),
      .p  (bias)
  );

endmodule
