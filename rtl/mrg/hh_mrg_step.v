// Merge weight of two non-empty states.
module hh_mrg_step (
    input             clk,
    input             rst_n,
    input             step_start,
    input      [31:0] a_s,
    input      [31:0] a_lnw,
    input      [31:0] b_s,
    input      [31:0] b_lnw,
    output            step_done,
    output reg        res_copy,    // x > 11: the result is b
    output reg        res_hold,    // x < -20: the result is a
    output reg [31:0] res_lnw,
    output     [31:0] res_w,
    output reg [31:0] res_omw
);

  localparam STEP_LAT = 9;
  localparam X_W = 34;
  localparam signed [X_W-1:0] TAKE_FIX = 34'sd11 <<< 24;
  localparam signed [X_W-1:0] TAIL_FIX = -(34'sd6 <<< 24);
  localparam signed [X_W-1:0] DROP_FIX = -(34'sd20 <<< 24);
  localparam signed [X_W+1:0] L_MAX = 36'sh0_7FFF_FFFF;
  localparam signed [X_W+1:0] L_MIN = -36'sh0_8000_0000;

  // CONTROL
  reg [STEP_LAT-1:0] busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= {STEP_LAT{1'b0}};
    end else begin
      busy_q <= {busy_q[STEP_LAT-2:0], step_start};
    end
  end

  assign step_done = busy_q[STEP_LAT-1];

  // OPERANDS
  reg [31:0] neg_a_s_s1;
  reg [31:0] b_s_s1;
  reg [31:0] a_lnw_s1;
  reg [31:0] b_lnw_s1;

  always @(posedge clk) begin
    if (step_start) begin
      neg_a_s_s1 <= {~a_s[31], a_s[30:0]};
      b_s_s1     <= b_s;
      a_lnw_s1   <= a_lnw;
      b_lnw_s1   <= b_lnw;
    end
  end

  // D = R32(s_b - s_a), x = X(D) + L_a - L_b
  wire [31:0] diff_s3;
  wire [X_W-1:0] diff_x;

  hh_fp32_add u_diff (
      .clk(clk),
      .a  (b_s_s1),
      .b  (neg_a_s_s1),
      .s  (diff_s3)
  );

  hh_fp32_to_x u_to_x (
      .f(diff_s3),
      .x(diff_x)
  );

  wire signed [X_W-1:0] a_lnw_x = {{2{a_lnw_s1[31]}}, a_lnw_s1};
  wire signed [X_W-1:0] b_lnw_x = {{2{b_lnw_s1[31]}}, b_lnw_s1};

  reg signed  [X_W-1:0] x_s4;
  reg signed  [X_W-1:0] x_s5;
  reg signed  [X_W-1:0] x_s6;

  always @(posedge clk) begin
    x_s4 <= $signed(diff_x) + a_lnw_x - b_lnw_x;
    x_s5 <= x_s4;
    x_s6 <= x_s5;
  end

  // WEIGHT FUNCTIONS
  wire [23:0] sig_w;
  wire [31:0] lns_y;
  wire [22:0] tail_frac;
  wire [ 5:0] tail_n;
  wire [15:0] tail_r;
  wire [22:0] tail2_frac;
  wire [ 6:0] tail2_n;
  wire [ 5:0] tail_q;

  hh_wfunc u_wfunc (
      .clk       (clk),
      .x         (x_s4),
      .sig_w     (sig_w),
      .lns_y     (lns_y),
      .tail_frac (tail_frac),
      .tail_n    (tail_n),
      .tail_r    (tail_r),
      .tail2_frac(tail2_frac),
      .tail2_n   (tail2_n),
      .tail_q    (tail_q)
  );

  // CASE AND KEPT STATE
  wire take = (x_s6 > TAKE_FIX);
  wire drop = (x_s6 < DROP_FIX);
  wire tail = !drop && (x_s6 < TAIL_FIX);

  wire [15:0] tail_lb = tail_r - {10'd0, tail_q};
  wire signed [X_W+1:0] lnw_b_wide = {{4{b_lnw_s1[31]}}, b_lnw_s1};
  wire signed [X_W+1:0] lnw_sum = tail ?
      (lnw_b_wide + {{2{x_s6[X_W-1]}}, x_s6} - {20'd0, tail_lb}) :
      (lnw_b_wide + {{4{lns_y[31]}}, lns_y});
  wire [31:0] lnw_sat = (lnw_sum > L_MAX) ? 32'h7FFF_FFFF :
                        (lnw_sum < L_MIN) ? 32'h8000_0000 : lnw_sum[31:0];

  wire [24:0] w_fix = {1'b0, sig_w};
  wire [24:0] omw_fix = 25'h100_0000 - (tail ? ({9'd0, tail_lb} - {19'd0, tail_q}) : w_fix);
  wire [31:0] w_sig_fp;
  wire [31:0] omw_fp;
  wire [7:0] e1_exp = {{2{tail_n[5]}}, tail_n} + 8'd127;
  wire [7:0] e2_exp = {tail2_n[6], tail2_n} + 8'd128;

  hh_fix_to_fp32 u_w_fp (
      .v(w_fix),
      .f(w_sig_fp)
  );

  hh_fix_to_fp32 u_omw_fp (
      .v(omw_fix),
      .f(omw_fp)
  );

  reg copy_s7;
  reg hold_s7;
  reg tail_s7;
  reg [31:0] lnw_s7;
  reg [31:0] w_s7;
  reg [31:0] omw_s7;
  reg [31:0] e1_s7;
  reg [31:0] e2_twice_neg_s7;

  always @(posedge clk) begin
    copy_s7         <= take;
    hold_s7         <= drop;
    tail_s7         <= tail;
    lnw_s7          <= lnw_sat;
    w_s7            <= w_sig_fp;
    omw_s7          <= omw_fp;
    e1_s7           <= {1'b0, e1_exp, tail_frac};
    e2_twice_neg_s7 <= {1'b1, e2_exp, tail2_frac};
  end

  // SECOND-ORDER TAIL WEIGHT
  wire [31:0] tail_w;

  hh_fp32_add u_tail_w (
      .clk(clk),
      .a  (e1_s7),
      .b  (e2_twice_neg_s7),
      .s  (tail_w)
  );

  reg copy_s8;
  reg hold_s8;
  reg tail_s8;
  reg [31:0] lnw_s8;
  reg [31:0] w_s8;
  reg [31:0] omw_s8;

  reg tail_s9;
  reg [31:0] w_s9;

  always @(posedge clk) begin
    copy_s8  <= copy_s7;
    hold_s8  <= hold_s7;
    tail_s8  <= tail_s7;
    lnw_s8   <= lnw_s7;
    w_s8     <= w_s7;
    omw_s8   <= omw_s7;
    res_copy <= copy_s8;
    res_hold <= hold_s8;
    res_lnw  <= lnw_s8;
    tail_s9  <= tail_s8;
    w_s9     <= w_s8;
    res_omw  <= omw_s8;
  end

  // The adder's result register is the last stage of the tail weight.
  assign res_w = tail_s9 ? tail_w : w_s9;

endmodule
