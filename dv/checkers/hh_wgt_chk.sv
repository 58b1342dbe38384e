// Bound checker of hh_wgt: latency, marker order, weight ranges and merge-item spacing.
module hh_wgt_chk #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    input logic clk,
    input logic rst_n,
    input logic seq_wgt_rec_valid,
    input logic score_valid,
    input logic [1:0] score_kind,
    input logic [1:0] score_tag,
    input logic wgt_valid,
    input logic [1:0] wgt_kind,
    input logic [1:0] wgt_tag,
    input logic [1:0] wgt_sub,
    input logic [1:0] wgt_sub_b,
    input logic [NUM_ROWS*3-1:0] wgt_op,
    input logic [NUM_ROWS*32-1:0] wgt_w,
    input logic [NUM_ROWS*32-1:0] wgt_omw,
    input logic seq_busy_q
);

  localparam logic [2:0] OP_HOLD = 3'd0;
  localparam logic [2:0] OP_UPDATE = 3'd1;
  localparam logic [2:0] OP_TAKE = 3'd2;
  localparam logic [2:0] OP_SCALE = 3'd3;
  localparam logic [2:0] OP_MERGE = 3'd4;
  localparam logic [2:0] OP_COPY = 3'd5;
  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_START = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam logic [1:0] KIND_JOB_END = 2'd3;
  localparam logic [31:0] ONE = 32'h3F80_0000;
  localparam int WGT_LAT = 12;
  localparam int OUT_OP_LAT = 4;

  // WEIGHT WORDS
  // A mixing op carries 0 < w < 1 and 0 < 1 - w <= 1, a take or copy carries
  // exactly 1 and 0, and a hold exactly 0 and 1.
  function automatic logic weights_ok(input logic [NUM_ROWS*3-1:0] ops,
                                      input logic [NUM_ROWS*32-1:0] ws,
                                      input logic [NUM_ROWS*32-1:0] omws);
    weights_ok = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      logic [31:0] w;
      logic [31:0] omw;
      w   = ws[r*32+:32];
      omw = omws[r*32+:32];
      case (ops[r*3+:3])
        OP_UPDATE, OP_SCALE, OP_MERGE: begin
          if (w[31] || w[30:0] == 0 || w >= ONE) weights_ok = 1'b0;
          if (omw[31] || omw[30:0] == 0 || omw > ONE) weights_ok = 1'b0;
        end
        OP_TAKE, OP_COPY: if (w != ONE || omw != 0) weights_ok = 1'b0;
        OP_HOLD: if (w != 0 || omw != ONE) weights_ok = 1'b0;
        default: weights_ok = 1'b0;
      endcase
    end
  endfunction

  a_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && wgt_kind == KIND_DATA |-> weights_ok(
      wgt_op, wgt_w, wgt_omw
  ))
  else $error("hh_wgt: weight words out of range for their op");

  // The two words of a mixing op add up to one within 1.5 units of 2^-24, the
  // rounding of the second-order tail. The sum is formed exactly in fixed point
  // with 60 fraction bits, because shortreal conversions differ between
  // simulators.
  localparam int FIX_FRAC = 60;
  localparam logic signed [63:0] FIX_ONE = 64'sd1 <<< FIX_FRAC;
  localparam logic signed [63:0] SUM_SLACK = 64'sd3 <<< (FIX_FRAC - 25);

  // Value of a word in [0, 1] times 2^60, truncated.
  function automatic logic signed [63:0] word_fix(input logic [31:0] word);
    logic [63:0] mant;
    int shift;
    mant  = {40'd0, word[30:23] != 8'd0, word[22:0]};
    shift = int'(word[30:23] == 8'd0 ? 8'd1 : word[30:23]) - 150 + FIX_FRAC;
    word_fix = (shift >= 0) ? signed'(mant << shift) : signed'(mant >> -shift);
  endfunction

  function automatic logic sums_ok(input logic [NUM_ROWS*3-1:0] ops,
                                   input logic [NUM_ROWS*32-1:0] ws,
                                   input logic [NUM_ROWS*32-1:0] omws);
    logic signed [63:0] excess;
    sums_ok = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (ops[r*3+:3] inside {OP_UPDATE, OP_SCALE, OP_MERGE}) begin
        excess = word_fix(ws[r*32+:32]) + word_fix(omws[r*32+:32]) - FIX_ONE;
        if (excess > SUM_SLACK || excess < -SUM_SLACK) sums_ok = 1'b0;
      end
    end
  endfunction

  a_weights_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && wgt_kind == KIND_DATA |-> sums_ok(
      wgt_op, wgt_w, wgt_omw
  ))
  else $error("hh_wgt: w and 1 - w of a mixing op do not add up to one");

  a_markers_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && (wgt_kind == KIND_START || wgt_kind == KIND_JOB_END) |->
      wgt_op == 0 && wgt_w == 0 && wgt_omw == 0 && wgt_sub == 0 && wgt_sub_b == 0)
  else $error("hh_wgt: marker item with nonzero fields");

  // LATENCY
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid && score_kind != KIND_END |-> ##WGT_LAT
      wgt_valid && wgt_kind == $past(
      score_kind, WGT_LAT
  ) && wgt_tag == $past(
      score_tag, WGT_LAT
  ))
  else $error("hh_wgt: item not out exactly WGT_LAT cycles after its score");

  // INPUT RULES
  a_record_at_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      score_valid && score_kind == KIND_START |-> seq_wgt_rec_valid)
  else $error("hh_wgt: START without a pass record");

  a_quiet_during_merge :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy_q |-> !score_valid)
  else $error("hh_wgt: score item while the substream merge runs");

  // MARKER ORDER
  logic in_pass_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_pass_q <= 1'b0;
    else if (wgt_valid && wgt_kind == KIND_START) in_pass_q <= 1'b1;
    else if (wgt_valid && wgt_kind == KIND_END) in_pass_q <= 1'b0;
  end

  a_start_outside :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && (wgt_kind == KIND_START || wgt_kind == KIND_JOB_END) |-> !in_pass_q)
  else $error("hh_wgt: START or JOB_END inside a pass");

  a_data_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && (wgt_kind == KIND_DATA || wgt_kind == KIND_END) |-> in_pass_q)
  else $error("hh_wgt: item or END outside a pass");

  // MERGE ITEMS
  // Merge items and END come at least two cycles apart, and no item reads a
  // substream word sooner than OUT_OP_LAT cycles after an item wrote it.
  a_merge_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      wgt_valid && (wgt_kind == KIND_END || (wgt_kind == KIND_DATA && wgt_sub_b != 0)) |->
      !$past(
      wgt_valid
  ))
  else $error("hh_wgt: merge item or END right behind another item");

  logic [3:0] since_write_q[4];
  logic [3:0] reads;
  logic [3:0] writes;

  always_comb begin
    reads  = '0;
    writes = '0;
    if (wgt_valid && wgt_kind == KIND_DATA) begin
      for (int r = 0; r < NUM_ROWS; r++) begin
        case (wgt_op[r*3+:3])
          OP_UPDATE: begin
            reads[wgt_sub]  = 1'b1;
            writes[wgt_sub] = 1'b1;
          end
          OP_TAKE: writes[wgt_sub] = 1'b1;
          OP_SCALE: begin
            reads[wgt_sub_b]  = 1'b1;
            writes[wgt_sub_b] = 1'b1;
          end
          OP_MERGE: begin
            reads[wgt_sub]   = 1'b1;
            reads[wgt_sub_b] = 1'b1;
            writes[wgt_sub]  = 1'b1;
          end
          OP_COPY: begin
            reads[wgt_sub_b] = 1'b1;
            writes[wgt_sub]  = 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    for (int j = 0; j < 4; j++) begin
      if (!rst_n) since_write_q[j] <= 4'd15;
      else if (writes[j]) since_write_q[j] <= 4'd1;
      else if (since_write_q[j] != 4'd15) since_write_q[j] <= since_write_q[j] + 4'd1;
    end
  end

  logic hazard;

  always_comb begin
    hazard = 1'b0;
    for (int j = 0; j < 4; j++) begin
      if (reads[j] && since_write_q[j] < OUT_OP_LAT) hazard = 1'b1;
    end
  end

  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) !hazard)
  else $error("hh_wgt: substream word read within OUT_OP_LAT of its write");

  // COVERAGE
  c_merge_mix :
  cover property (@(posedge clk) wgt_valid && wgt_kind == KIND_DATA && wgt_sub_b != 0 &&
      wgt_op[2:0] == OP_MERGE);
  c_copy :
  cover property (@(posedge clk) wgt_valid && wgt_kind == KIND_DATA && wgt_op[2:0] == OP_COPY);

endmodule

bind hh_wgt hh_wgt_chk #(
    .NUM_ROWS (NUM_ROWS),
    .DOT_WIDTH(DOT_WIDTH)
) u_chk (.*);
