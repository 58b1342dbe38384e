// One row of the output array.
module hh_out_row #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    clear_s1,
    op_s1,
    word_s1,
    word_b_s1,
    w_s0,
    w_s1,
    omw_s1,
    v_scale_s0,
    v_elem_s3,
    rd_slice,
    row_rd_data
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  localparam WORDS = 4;
  localparam LANE_GROUPS = DOT_WIDTH / RD_LANES;

  input clk;
  input rst_n;
  input clear_s1;
  input [OP_W-1:0] op_s1;
  input [1:0] word_s1;
  input [1:0] word_b_s1;
  input [FP32_W-1:0] w_s0;  // the value w_s1 takes next
  input [FP32_W-1:0] w_s1;
  input [FP32_W-1:0] omw_s1;
  input [FP32_W-1:0] v_scale_s0;  // the value v_scale_s1 takes next
  input [DOT_WIDTH*DEC_W-1:0] v_elem_s3;
  input [SLICE_W-1:0] rd_slice;
  output [RD_LANES*FP32_W-1:0] row_rd_data;

  // W x V_SCALE
  // OP_TAKE carries w = 1.0, so its product is v_scale itself. The multiply starts a
  // cycle ahead of s1 with a two-stage product, because one stage behind the fanout
  // of v_scale missed the clock.
  wire [FP32_W-1:0] v_scaled_s3;

  hh_fp32_mul #(
      .PRODUCT_STAGES(2)
  ) u_scale_mul (
      .clk(clk),
      .a  (w_s0),
      .b  (v_scale_s0),
      .p  (v_scaled_s3)
  );

  // OPERATION DECODE
  reg [OP_W-1:0] op_s2;
  reg [OP_W-1:0] op_s3;
  reg [1:0] word_s2;
  reg [1:0] word_s3;
  reg [1:0] word_b_s2;
  reg [1:0] word_b_s3;
  reg [FP32_W-1:0] b_s2;
  reg [FP32_W-1:0] b_s3;
  reg [FP32_W-1:0] b_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_s2 <= OP_HOLD;
      op_s3 <= OP_HOLD;
    end else begin
      op_s2 <= op_s1;
      op_s3 <= op_s2;
    end
  end

  always @(posedge clk) begin
    word_s2   <= word_s1;
    word_s3   <= word_s2;
    word_b_s2 <= word_b_s1;
    word_b_s3 <= word_b_s2;
    b_s2      <= (op_s1 == OP_SCALE) ? w_s1 : omw_s1;
    b_s3      <= b_s2;
    b_s4      <= b_s3;
  end

  reg we_s4;
  reg [1:0] a_word_s4;
  reg [1:0] c_word_s4;
  reg c_from_v_s4;
  reg prod_on_s4;
  reg c_on_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_s4 <= 1'b0;
    end else begin
      we_s4 <= (op_s3 == OP_UPDATE) || (op_s3 == OP_TAKE) || (op_s3 == OP_SCALE) ||
               (op_s3 == OP_MERGE) || (op_s3 == OP_COPY);
    end
  end

  always @(posedge clk) begin
    a_word_s4   <= (op_s3 == OP_SCALE) ? word_b_s3 : word_s3;
    c_word_s4   <= word_b_s3;
    c_from_v_s4 <= (op_s3 == OP_UPDATE) || (op_s3 == OP_TAKE);
    prod_on_s4  <= (op_s3 == OP_UPDATE) || (op_s3 == OP_SCALE) || (op_s3 == OP_MERGE);
    c_on_s4     <= (op_s3 != OP_SCALE);
  end

  // WRITE STAGE
  reg we_s5;
  reg we_s6;
  reg we_s7;
  reg [1:0] dst_s5;
  reg [1:0] dst_s6;
  reg [1:0] dst_s7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      we_s5 <= 1'b0;
      we_s6 <= 1'b0;
      we_s7 <= 1'b0;
    end else begin
      we_s5 <= we_s4;
      we_s6 <= we_s5;
      we_s7 <= we_s6;
    end
  end

  always @(posedge clk) begin
    dst_s5 <= a_word_s4;
    dst_s6 <= dst_s5;
    dst_s7 <= dst_s6;
  end

  // LANES
  wire [DOT_WIDTH*WORDS*32-1:0] lane_state;

  genvar l;
  generate
    for (l = 0; l < DOT_WIDTH; l = l + 1) begin : g_lane
      hh_out_lane u_lane (
          .clk        (clk),
          .clear_s1   (clear_s1),
          .v_elem_s3  (v_elem_s3[l*DEC_W+:DEC_W]),
          .v_scaled_s3(v_scaled_s3),
          .a_word_s4  (a_word_s4),
          .c_word_s4  (c_word_s4),
          .c_from_v_s4(c_from_v_s4),
          .prod_on_s4 (prod_on_s4),
          .c_on_s4    (c_on_s4),
          .b_s4       (b_s4),
          .we_s7      (we_s7),
          .dst_word_s7(dst_s7),
          .state      (lane_state[l*WORDS*32+:WORDS*32])
      );
    end
  endgenerate

  // READ-OUT SELECT
  // Slices past the lane groups read word 1, which holds the upper chunk at d = 256.
  localparam SEL_W = (LANE_GROUPS > 1) ? $clog2(LANE_GROUPS) : 1;
  localparam [SLICE_W-1:0] GROUPS = LANE_GROUPS[SLICE_W-1:0];
  wire [SEL_W-1:0] group_sel = (LANE_GROUPS > 1) ? rd_slice[SEL_W-1:0] : {SEL_W{1'b0}};
  wire word_sel = (rd_slice >= GROUPS);

  genvar j;
  generate
    for (j = 0; j < RD_LANES; j = j + 1) begin : g_rd
      wire [63:0] lane_words = lane_state[(group_sel*RD_LANES+j)*WORDS*32+:64];
      assign row_rd_data[j*32+:32] = word_sel ? lane_words[32+:32] : lane_words[0+:32];
    end
  endgenerate

endmodule
