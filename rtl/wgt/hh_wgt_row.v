// One row of the weight unit.
module hh_wgt_row #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    in_start,
    in_key,
    in_merge,
    in_sub,
    in_sub_b,
    in_s,
    in_attend,
    in_qflag,
    in_kflag,
    out_sel,
    out_slot,
    slot_write,
    slot_index,
    row_op,
    row_attend,
    row_w,
    row_omw
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_stream.vh"

  // FORMATS AND THRESHOLDS
  localparam TAIL_R_W = 16;
  localparam TAIL_Q_W = 6;
  localparam WFIX_W = 24;
  localparam SUBS = 4;
  localparam signed [X_W-1:0] X_TAKE = 34'sd11 <<< FIX_FRAC;
  localparam signed [X_W-1:0] X_TAIL = -(34'sd6 <<< FIX_FRAC);
  localparam signed [X_W-1:0] X_DROP = -(34'sd20 <<< FIX_FRAC);
  localparam signed [X_W-1:0] L_MAX = 34'sh0_7FFF_FFFF;
  localparam signed [X_W-1:0] L_MIN = -34'sh0_8000_0000;
  localparam [WFIX_W:0] FIX_ONE = 25'h100_0000;
  localparam [7:0] EXP_BIAS = 8'd127;

  // KEY AND MERGE ACTIONS
  localparam ACTION_W = 2;
  localparam [ACTION_W-1:0] ACT_HOLD = 2'd0;
  localparam [ACTION_W-1:0] ACT_TAKE = 2'd1;
  localparam [ACTION_W-1:0] ACT_SIGMOID = 2'd2;
  localparam [ACTION_W-1:0] ACT_TAIL = 2'd3;

  // OUTPUT SELECT
  localparam SEL_W = 2;  // 0 selects the pipeline
  localparam [SEL_W-1:0] SEL_SECOND = 2'd1;
  localparam [SEL_W-1:0] SEL_END = 2'd2;

  input clk;
  input rst_n;

  // ITEM IN
  input in_start;
  input in_key;
  input in_merge;
  input [1:0] in_sub;
  input [1:0] in_sub_b;
  input [FP32_W-1:0] in_s;
  input in_attend;
  input in_qflag;
  input in_kflag;

  // ITEM OUT CONTROL
  input [SEL_W-1:0] out_sel;
  input out_slot;
  input slot_write;
  input slot_index;

  // ITEM OUT
  output reg [OP_W-1:0] row_op;
  output reg row_attend;
  output reg [FP32_W-1:0] row_w;
  output reg [FP32_W-1:0] row_omw;

  integer j;

  // SUBSTREAM STATE
  reg [FP32_W-1:0] state_s_q[0:SUBS-1];
  reg [L_W-1:0] state_la_q[0:SUBS-1];  // ln w is la - lb, and lb is R - Q in the tail
  reg [TAIL_R_W-1:0] state_lb_q[0:SUBS-1];
  reg [SUBS-1:0] empty_q;
  reg poison_q;
  reg [L_W-1:0] final_l_q;

  // STAGE 1: INPUT REGISTERS
  reg key_s1;
  reg merge_s1;
  reg [1:0] sub_s1;
  reg [1:0] sub_b_s1;
  reg [FP32_W-1:0] s_s1;
  reg attend_s1;
  reg flag_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s1   <= 1'b0;
      merge_s1 <= 1'b0;
    end else begin
      key_s1   <= in_key;
      merge_s1 <= in_merge;
    end
  end

  always @(posedge clk) begin
    sub_s1    <= in_sub;
    sub_b_s1  <= in_sub_b;
    s_s1      <= in_merge ? state_s_q[in_sub_b] : in_s;
    attend_s1 <= in_attend && in_key;
    flag_s1   <= in_qflag || in_kflag;
  end

  // STAGES 1 TO 2: SCORE DIFFERENCE
  // A key reads its substream's s in stage 1, which already holds the previous key's
  // stage-4 decision. A merge takes s_b into s_s1 so that the adder inputs need no
  // merge select.
  wire [FP32_W-1:0] diff_b = state_s_q[sub_s1];
  wire [FP32_W-1:0] diff;

  hh_fp32_add u_diff (
      .clk(clk),
      .a  (s_s1),
      .b  ({~diff_b[31], diff_b[30:0]}),
      .s  (diff)
  );

  reg key_s2;
  reg merge_s2;
  reg [1:0] sub_s2;
  reg [1:0] sub_b_s2;
  reg [FP32_W-1:0] s_s2;
  reg attend_s2;
  reg flag_s2;
  reg key_s3;
  reg merge_s3;
  reg [1:0] sub_s3;
  reg [1:0] sub_b_s3;
  reg [FP32_W-1:0] s_s3;
  reg attend_s3;
  reg flag_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s2   <= 1'b0;
      merge_s2 <= 1'b0;
      key_s3   <= 1'b0;
      merge_s3 <= 1'b0;
    end else begin
      key_s2   <= key_s1;
      merge_s2 <= merge_s1;
      key_s3   <= key_s2;
      merge_s3 <= merge_s2;
    end
  end

  always @(posedge clk) begin
    sub_s2    <= sub_s1;
    sub_b_s2  <= sub_b_s1;
    s_s2      <= s_s1;
    attend_s2 <= attend_s1;
    flag_s2   <= flag_s1;
    sub_s3    <= sub_s2;
    sub_b_s3  <= sub_b_s2;
    s_s3      <= s_s2;
    attend_s3 <= attend_s2;
    flag_s3   <= flag_s2;
  end

  // STAGE 3: FIXED POINT
  wire [X_W-1:0] diff_fix;

  hh_fp32_to_x u_to_x (
      .f(diff),
      .x(diff_fix)
  );

  wire [X_W-1:0] la_a = {{2{state_la_q[sub_s3][L_W-1]}}, state_la_q[sub_s3]};
  wire [X_W-1:0] la_b = {{2{state_la_q[sub_b_s3][L_W-1]}}, state_la_q[sub_b_s3]};
  wire [X_W-1:0] lb_a = {{(X_W - TAIL_R_W) {1'b0}}, state_lb_q[sub_s3]};
  wire [X_W-1:0] lb_b = {{(X_W - TAIL_R_W) {1'b0}}, state_lb_q[sub_b_s3]};
  wire [X_W-1:0] lnw_b = la_b - lb_b;

  reg key_s4;
  reg merge_s4;
  reg [1:0] sub_s4;
  reg [1:0] sub_b_s4;
  reg [FP32_W-1:0] s_s4;
  reg attend_s4;
  reg poison_hit_s4;  // this key poisons the row
  reg a_empty_s4;
  reg b_empty_s4;
  reg [X_W-1:0] diff_fix_s4;
  reg [X_W-1:0] lnw_diff_s4;  // merge: ln w_a - ln w_b
  reg [X_W-1:0] lnw_b_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s4   <= 1'b0;
      merge_s4 <= 1'b0;
    end else begin
      key_s4   <= key_s3;
      merge_s4 <= merge_s3;
    end
  end

  always @(posedge clk) begin
    sub_s4        <= sub_s3;
    sub_b_s4      <= sub_b_s3;
    s_s4          <= s_s3;
    attend_s4     <= attend_s3;
    poison_hit_s4 <= attend_s3 && flag_s3;
    a_empty_s4    <= empty_q[sub_s3];
    b_empty_s4    <= empty_q[sub_b_s3];
    diff_fix_s4   <= diff_fix;
    lnw_diff_s4   <= la_a - lb_a - lnw_b;
    lnw_b_s4      <= lnw_b;
  end

  // STAGE 4: ARGUMENT AND ACTION
  // The loop closes here. ln w of the previous key of the substream is written at the
  // end of stage 7 and read in stage 4 of the next key, four cycles on.
  wire [X_W-1:0] la_now = {{2{state_la_q[sub_s4][L_W-1]}}, state_la_q[sub_s4]};
  wire [X_W-1:0] lb_now = {{(X_W - TAIL_R_W) {1'b0}}, state_lb_q[sub_s4]};
  wire [X_W-1:0] x_add = merge_s4 ? lnw_diff_s4 : la_now;
  wire [X_W-1:0] x_sub = merge_s4 ? {X_W{1'b0}} : lb_now;
  wire signed [X_W-1:0] x_now = diff_fix_s4 + x_add - x_sub;
  wire x_above = (x_now > X_TAKE);
  wire x_tail = (x_now < X_TAIL);
  wire x_drop = (x_now < X_DROP);
  wire hold_now = merge_s4 ? (poison_q || b_empty_s4) : (!attend_s4 || poison_hit_s4 || poison_q);

  reg [ACTION_W-1:0] action_now;

  always @(*) begin
    if (hold_now) begin
      action_now = ACT_HOLD;
    end else if (a_empty_s4 || x_above) begin
      action_now = ACT_TAKE;
    end else if (x_drop) begin
      action_now = ACT_HOLD;
    end else if (x_tail) begin
      action_now = ACT_TAIL;
    end else begin
      action_now = ACT_SIGMOID;
    end
  end

  reg key_s5;
  reg merge_s5;
  reg [1:0] sub_s5;
  reg [1:0] sub_b_s5;
  reg [ACTION_W-1:0] action_s5;
  reg attend_s5;
  reg [X_W-1:0] x_s5;
  reg [X_W-1:0] lnw_b_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s5   <= 1'b0;
      merge_s5 <= 1'b0;
    end else begin
      key_s5   <= key_s4;
      merge_s5 <= merge_s4;
    end
  end

  always @(posedge clk) begin
    sub_s5    <= sub_s4;
    sub_b_s5  <= sub_b_s4;
    action_s5 <= action_now;
    attend_s5 <= attend_s4;
    x_s5      <= x_now;
    lnw_b_s5  <= lnw_b_s4;
  end

  // STAGES 5 TO 7: FUNCTIONS
  wire [WFIX_W-1:0] sig_w;
  wire [L_W-1:0] lns_y;
  wire [WFIX_W-2:0] tail_frac;
  wire [5:0] tail_n;
  wire [TAIL_R_W-1:0] tail_r;
  wire [WFIX_W-2:0] tail2_frac;
  wire [6:0] tail2_n;
  wire [TAIL_Q_W-1:0] tail_q;

  hh_wfunc u_wfunc (
      .clk       (clk),
      .x         (x_s5),
      .sig_w     (sig_w),
      .lns_y     (lns_y),
      .tail_frac (tail_frac),
      .tail_n    (tail_n),
      .tail_r    (tail_r),
      .tail2_frac(tail2_frac),
      .tail2_n   (tail2_n),
      .tail_q    (tail_q)
  );

  wire [TAIL_R_W-1:0] tail_lb = tail_r - {{(TAIL_R_W - TAIL_Q_W) {1'b0}}, tail_q};

  reg key_s6;
  reg merge_s6;
  reg [1:0] sub_s6;
  reg [1:0] sub_b_s6;
  reg [ACTION_W-1:0] action_s6;
  reg attend_s6;
  reg [X_W-1:0] x_s6;
  reg [X_W-1:0] lnw_b_s6;
  reg key_s7;
  reg merge_s7;
  reg [1:0] sub_s7;
  reg [1:0] sub_b_s7;
  reg [ACTION_W-1:0] action_s7;
  reg attend_s7;
  reg [X_W-1:0] x_s7;
  reg [X_W-1:0] lnw_b_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_s6   <= 1'b0;
      merge_s6 <= 1'b0;
      key_s7   <= 1'b0;
      merge_s7 <= 1'b0;
    end else begin
      key_s6   <= key_s5;
      merge_s6 <= merge_s5;
      key_s7   <= key_s6;
      merge_s7 <= merge_s6;
    end
  end

  always @(posedge clk) begin
    sub_s6    <= sub_s5;
    sub_b_s6  <= sub_b_s5;
    action_s6 <= action_s5;
    attend_s6 <= attend_s5;
    x_s6      <= x_s5;
    lnw_b_s6  <= lnw_b_s5;
    sub_s7    <= sub_s6;
    sub_b_s7  <= sub_b_s6;
    action_s7 <= action_s6;
    attend_s7 <= attend_s6;
    x_s7      <= x_s6;
    lnw_b_s7  <= lnw_b_s6;
  end

  reg merge_s8;
  reg [1:0] sub_s8;
  reg [1:0] sub_b_s8;
  reg [ACTION_W-1:0] action_s8;
  reg attend_s8;
  reg [X_W-1:0] x_s8;
  reg [X_W-1:0] lnw_b_s8;
  reg [WFIX_W-1:0] w_fix_s8;
  reg [L_W-1:0] y_s8;
  reg [WFIX_W-2:0] m_s8;  // fraction of e1, the leading one implied
  reg [5:0] n_s8;
  reg [WFIX_W-2:0] m2_s8;  // fraction of e2
  reg [6:0] n2_s8;
  reg [TAIL_R_W-1:0] lb_s8;
  reg [TAIL_Q_W-1:0] q_s8;
  reg item_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_s8  <= 1'b0;
      merge_s8 <= 1'b0;
    end else begin
      item_s8  <= key_s7 || merge_s7;
      merge_s8 <= merge_s7;
    end
  end

  always @(posedge clk) begin
    sub_s8    <= sub_s7;
    sub_b_s8  <= sub_b_s7;
    action_s8 <= action_s7;
    attend_s8 <= attend_s7;
    x_s8      <= x_s7;
    lnw_b_s8  <= lnw_b_s7;
    w_fix_s8  <= sig_w;
    y_s8      <= lns_y;
    m_s8      <= tail_frac;
    n_s8      <= tail_n;
    m2_s8     <= tail2_frac;
    n2_s8     <= tail2_n;
    lb_s8     <= tail_lb;
    q_s8      <= tail_q;
  end

  // STAGE 8: WEIGHTS AND MERGE
  // In the tail, 1 - w is 1 - R + 2Q, and lb already holds R - Q.
  wire [WFIX_W-1:0] tail_w_fix = {8'd0, lb_s8} - {{(WFIX_W - TAIL_Q_W) {1'b0}}, q_s8};
  wire [WFIX_W-1:0] w_fix = (action_s8 == ACT_TAIL) ? tail_w_fix : w_fix_s8;
  wire [WFIX_W:0] omw_fix = FIX_ONE - {1'b0, w_fix};
  wire [FP32_W-1:0] w_sig_fp;
  wire [FP32_W-1:0] omw_fp;
  wire [7:0] e1_exp = EXP_BIAS + {{2{n_s8[5]}}, n_s8};
  wire [7:0] e2_exp = EXP_BIAS + 8'd1 + {n2_s8[6], n2_s8};
  wire [FP32_W-1:0] e1_fp = {1'b0, e1_exp, m_s8};
  wire [FP32_W-1:0] e2_twice_neg_fp = {1'b1, e2_exp, m2_s8};

  hh_fix_to_fp32 u_w_fp (
      .v({1'b0, w_fix_s8}),
      .f(w_sig_fp)
  );

  hh_fix_to_fp32 u_omw_fp (
      .v(omw_fix),
      .f(omw_fp)
  );

  wire mixes = (action_s8 == ACT_SIGMOID) || (action_s8 == ACT_TAIL);

  reg [OP_W-1:0] op_now;
  reg [OP_W-1:0] op2_now;
  reg [FP32_W-1:0] w_now;
  reg [FP32_W-1:0] omw_now;

  always @(*) begin
    op2_now = OP_HOLD;
    if (mixes) begin
      op_now  = merge_s8 ? OP_SCALE : OP_UPDATE;
      op2_now = OP_MERGE;
      w_now   = w_sig_fp;
      omw_now = omw_fp;
    end else if ((action_s8 == ACT_TAKE) && !merge_s8) begin
      op_now  = OP_TAKE;
      w_now   = FP32_ONE;
      omw_now = 32'd0;
    end else begin
      op_now  = OP_HOLD;
      w_now   = 32'd0;
      omw_now = FP32_ONE;
      if (action_s8 == ACT_TAKE) begin
        op2_now = OP_COPY;
      end
    end
  end

  // ln w of a merge result is ln w_b + ln sigma(x), limited to format L.
  wire [X_W-1:0] lns_x = (action_s8 == ACT_TAIL) ? (x_s8 - {{(X_W - TAIL_R_W) {1'b0}}, lb_s8}) :
      {{2{y_s8[L_W-1]}}, y_s8};
  wire signed [X_W-1:0] l_sum = lnw_b_s8 + lns_x;
  wire [L_W-1:0] l_result = (l_sum > L_MAX) ? L_MAX[L_W-1:0] :
      (l_sum < L_MIN) ? L_MIN[L_W-1:0] : l_sum[L_W-1:0];

  // STATE WRITES
  wire key_write_s4 = key_s4 && (action_now != ACT_HOLD);
  wire key_write_s7 = key_s7 && ((action_s7 == ACT_SIGMOID) || (action_s7 == ACT_TAIL));
  wire merge_write_s8 = merge_s8 && (action_s8 != ACT_HOLD);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      empty_q  <= {SUBS{1'b1}};
      poison_q <= 1'b0;
    end else if (in_start) begin
      empty_q  <= {SUBS{1'b1}};
      poison_q <= 1'b0;
    end else begin
      if (key_s4) begin
        poison_q <= poison_q || poison_hit_s4;
      end
      if (key_write_s4) begin
        empty_q[sub_s4] <= 1'b0;
      end
      if (merge_write_s8) begin
        empty_q[sub_s8] <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_start) begin
      for (j = 0; j < SUBS; j = j + 1) begin
        state_s_q[j]  <= 32'd0;
        state_la_q[j] <= {L_W{1'b0}};
        state_lb_q[j] <= {TAIL_R_W{1'b0}};
      end
    end else begin
      if (key_write_s4) begin
        state_s_q[sub_s4] <= s_s4;
      end
      if (key_write_s4 && (action_now == ACT_TAKE)) begin
        state_la_q[sub_s4] <= {L_W{1'b0}};
        state_lb_q[sub_s4] <= {TAIL_R_W{1'b0}};
      end
      if (key_write_s7) begin
        state_la_q[sub_s7] <= (action_s7 == ACT_TAIL) ? x_s7[L_W-1:0] : lns_y;
        state_lb_q[sub_s7] <= (action_s7 == ACT_TAIL) ? tail_lb : {TAIL_R_W{1'b0}};
      end
      if (merge_write_s8) begin
        state_s_q[sub_s8]  <= state_s_q[sub_b_s8];
        state_la_q[sub_s8] <= mixes ? l_result : state_la_q[sub_b_s8];
        state_lb_q[sub_s8] <= mixes ? {TAIL_R_W{1'b0}} : state_lb_q[sub_b_s8];
      end
    end
    final_l_q <= state_la_q[0] - {{(L_W - TAIL_R_W) {1'b0}}, state_lb_q[0]};
  end

  // STAGES 9 AND 10: TAIL WEIGHT
  wire [FP32_W-1:0] tail_w_fp;

  hh_fp32_add u_tail_w (
      .clk(clk),
      .a  (e1_fp),
      .b  (e2_twice_neg_fp),
      .s  (tail_w_fp)
  );

  // STAGES 9 TO 11: LATENCY ALIGNMENT
  reg tail_s9;
  reg tail_s10;
  reg item_s9;
  reg item_s10;
  reg item_s11;
  reg [OP_W-1:0] op_s9;
  reg [OP_W-1:0] op_s10;
  reg [OP_W-1:0] op_s11;
  reg [OP_W-1:0] op2_s9;
  reg [OP_W-1:0] op2_s10;
  reg [OP_W-1:0] op2_s11;
  reg attend_s9;
  reg attend_s10;
  reg attend_s11;
  reg [FP32_W-1:0] w_s9;
  reg [FP32_W-1:0] w_s10;
  reg [FP32_W-1:0] w_s11;
  reg [FP32_W-1:0] omw_s9;
  reg [FP32_W-1:0] omw_s10;
  reg [FP32_W-1:0] omw_s11;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_s9  <= 1'b0;
      item_s10 <= 1'b0;
      item_s11 <= 1'b0;
    end else begin
      item_s9  <= item_s8;
      item_s10 <= item_s9;
      item_s11 <= item_s10;
    end
  end

  always @(posedge clk) begin
    tail_s9    <= (action_s8 == ACT_TAIL);
    tail_s10   <= tail_s9;
    op_s9      <= op_now;
    op2_s9     <= op2_now;
    attend_s9  <= attend_s8;
    w_s9       <= w_now;
    omw_s9     <= omw_now;
    op_s10     <= op_s9;
    op2_s10    <= op2_s9;
    attend_s10 <= attend_s9;
    w_s10      <= w_s9;
    omw_s10    <= omw_s9;
    op_s11     <= op_s10;
    op2_s11    <= op2_s10;
    attend_s11 <= attend_s10;
    w_s11      <= tail_s10 ? tail_w_fp : w_s10;
    omw_s11    <= omw_s10;
  end

  // SECOND MERGE ITEMS
  reg [  OP_W-1:0] slot_op_q [0:1];
  reg [FP32_W-1:0] slot_w_q  [0:1];
  reg [FP32_W-1:0] slot_omw_q[0:1];

  always @(posedge clk) begin
    if (slot_write) begin
      slot_op_q[slot_index]  <= op2_s11;
      slot_w_q[slot_index]   <= w_s11;
      slot_omw_q[slot_index] <= omw_s11;
    end
  end

  wire [OP_W-1:0] second_op = slot_op_q[out_slot];
  wire second_merge = (second_op == OP_MERGE);
  wire second_copy = (second_op == OP_COPY);

  // OUTPUT REGISTER
  wire end_empty = empty_q[0] && !poison_q;
  wire end_blank = empty_q[0] || poison_q;

  always @(posedge clk) begin
    case (out_sel)
      SEL_SECOND: begin
        row_op     <= second_op;
        row_attend <= 1'b0;
        row_w      <= second_merge ? slot_w_q[out_slot] : second_copy ? FP32_ONE : 32'd0;
        row_omw    <= second_merge ? slot_omw_q[out_slot] : second_copy ? 32'd0 : FP32_ONE;
      end
      SEL_END: begin
        row_op <= {OP_W{1'b0}};
        row_op[FIN_EMPTY_BIT] <= end_empty;
        row_op[FIN_POISON_BIT] <= poison_q;
        row_attend <= 1'b0;
        row_w <= end_blank ? 32'd0 : state_s_q[0];
        row_omw <= end_blank ? 32'd0 : final_l_q;
      end
      default: begin
        row_op     <= item_s11 ? op_s11 : {OP_W{1'b0}};
        row_attend <= item_s11 && attend_s11;
        row_w      <= item_s11 ? w_s11 : 32'd0;
        row_omw    <= item_s11 ? omw_s11 : 32'd0;
      end
    endcase
  end

endmodule
