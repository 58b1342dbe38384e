// Score array with the query banks and per-row dot products.
module hh_score #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    seq_score_rec_valid,
    score_rec_pop,
    seq_score_rec,
    deq_q_we,
    deq_q_bank,
    deq_q_row,
    deq_q_beat,
    deq_q_data,
    deq_q_nonfinite,
    deq_tree_we,
    deq_tree_bank,
    deq_tree_bitmap,
    deq_tree_lo,
    score_bank_free,
    deq_k_valid,
    deq_k_kind,
    deq_k_tag,
    deq_k_pos,
    deq_k_position,
    deq_k_chunk,
    deq_k_last,
    deq_k_elem,
    deq_k_scale,
    deq_k_nonfinite,
    score_valid,
    score_kind,
    score_tag,
    score_s,
    score_attend,
    score_qnonfinite,
    score_knonfinite,
    score_position
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"

  input clk;
  input rst_n;

  // PASS RECORDS
  // Mask, size and scale only
  /* verilator lint_off UNUSEDSIGNAL */
  input seq_score_rec_valid;
  input [REC_W-1:0] seq_score_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  output score_rec_pop;

  // QUERY LOAD
  input deq_q_we;
  input deq_q_bank;
  input [ROW_W-1:0] deq_q_row;
  input [QBEAT_W-1:0] deq_q_beat;
  input [M_DATA_W-1:0] deq_q_data;
  input deq_q_nonfinite;
  input [NUM_ROWS-1:0] deq_tree_we;
  input deq_tree_bank;
  input [NUM_ROWS*MASK_WORD_W-1:0] deq_tree_bitmap;
  input [NUM_ROWS*POS_W-1:0] deq_tree_lo;
  output score_bank_free;

  // KEYS
  input deq_k_valid;
  input [KIND_W-1:0] deq_k_kind;
  input [TAG_W-1:0] deq_k_tag;
  input [POS_W-1:0] deq_k_pos;
  input [POS_W-1:0] deq_k_position;  // p_k of the key
  input deq_k_chunk;
  input deq_k_last;
  input [DOT_WIDTH*KEY_W-1:0] deq_k_elem;
  input [FP32_W-1:0] deq_k_scale;
  input deq_k_nonfinite;

  // SCORES
  output score_valid;
  output [KIND_W-1:0] score_kind;
  output [TAG_W-1:0] score_tag;
  output [NUM_ROWS*FP32_W-1:0] score_s;
  output [NUM_ROWS-1:0] score_attend;
  output [NUM_ROWS-1:0] score_qnonfinite;
  output score_knonfinite;
  output [POS_W-1:0] score_position;

  // STAGE BUDGET
  localparam IN_LAT = 1;  // key chunk register
  localparam DOT_LAT = 6;  // products to FP32 chunk value
  localparam ADD_LAT = FP32_ADD_SPLIT_LAT;  // chunk add
  localparam MUL_LAT = FP32_MUL_SPLIT_LAT;  // scale multiply
  localparam SIDE_LAT = IN_LAT + DOT_LAT + ADD_LAT + MUL_LAT;  // SCORE_LAT
  localparam COMB_AT = IN_LAT + DOT_LAT;  // chunk values leave the rounding
  localparam TREE_AT = SCORE_TREE_LAT;  // attend bits meet the tree rule
  localparam MUL_AT = COMB_AT + ADD_LAT;  // key sums enter the multiply
  localparam DIM_W = 9;
  localparam DOT_MAG_W = 47;
  localparam DOT_EXP_W = KEY_EXP_W + 1;
  localparam QELEM_W = BF16_W;
  localparam QSEL_W = 4;  // one-hot {bank, chunk}
  localparam [QSEL_W-1:0] ONE_SEL = 1;

  // SIDE PIPELINE RECORD
  localparam SIDE_OUT_BIT = 0;  // item leaves as a score item
  localparam SIDE_DATA_BIT = 1;  // chunk of a key
  localparam SIDE_LAST_BIT = 2;
  localparam SIDE_CHUNK_BIT = 3;
  localparam SIDE_KIND_LSB = 4;
  localparam SIDE_TAG_LSB = SIDE_KIND_LSB + KIND_W;
  localparam SIDE_KEY_NONFINITE_BIT = SIDE_TAG_LSB + TAG_W;
  localparam SIDE_ATTEND_LSB = SIDE_KEY_NONFINITE_BIT + 1;
  localparam SIDE_QUERY_NONFINITE_LSB = SIDE_ATTEND_LSB + NUM_ROWS;
  localparam SIDE_POSITION_LSB = SIDE_QUERY_NONFINITE_LSB + NUM_ROWS;
  localparam SIDE_W = SIDE_POSITION_LSB + POS_W;

  // RECORD FIELDS
  wire [HD_W-1:0] rec_hd = seq_score_rec[R_HD_LSB+:HD_W];
  wire [NUM_ROWS-1:0] rec_rows = seq_score_rec[R_ROWS_LSB+:NUM_ROWS];
  wire [NUM_ROWS*POS_W-1:0] rec_lo = seq_score_rec[R_LO_LSB+:NUM_ROWS*POS_W];
  wire [NUM_ROWS*POS_W-1:0] rec_hi = seq_score_rec[R_HI_LSB+:NUM_ROWS*POS_W];
  wire [7:0] rec_smscale_exp = seq_score_rec[R_SMSCALE_LSB+23+:8];
  wire rec_tree = seq_score_rec[R_TREE_BIT];
  wire [POS_W-1:0] rec_prefix = seq_score_rec[R_PREFIX_LSB+:POS_W];

  // ELEMENT MASKS
  reg [DIM_W-1:0] rec_dim;
  always @(*) begin
    case (rec_hd)
      HD_64:   rec_dim = 9'd64;
      HD_128:  rec_dim = 9'd128;
      default: rec_dim = 9'd256;
    endcase
  end

  wire [DOT_WIDTH-1:0] score_start_mask0;
  wire [DOT_WIDTH-1:0] score_start_mask1;
  genvar e;
  generate
    for (e = 0; e < DOT_WIDTH; e = e + 1) begin : g_mask
      assign score_start_mask0[e] = (e < rec_dim);
      assign score_start_mask1[e] = (DOT_WIDTH + e < rec_dim);
    end
  endgenerate

  // INPUT ITEM
  wire score_in_start = deq_k_valid && (deq_k_kind == KIND_START);
  wire score_in_end = deq_k_valid && (deq_k_kind == KIND_END);
  wire score_in_data = deq_k_valid && (deq_k_kind == KIND_DATA);

  // CURRENT PASS
  reg [NUM_ROWS*POS_W-1:0] score_start_lo;  // bounds loaded at START
  reg score_bank_next_q;
  reg score_bank_q;
  reg [NUM_ROWS-1:0] score_rows_q;
  reg [DOT_WIDTH-1:0] score_mask0_q;  // elements of chunk 0 inside d
  reg [DOT_WIDTH-1:0] score_mask1_q;
  reg [NUM_ROWS*POS_W-1:0] score_lo_q;
  reg [NUM_ROWS*POS_W-1:0] score_hi_q;
  reg score_bank_free_q;
  reg score_key_flag_q;  // a non-finite earlier chunk of the key
  reg score_sm_nonfinite_q;  // a non-finite softmax scale flags every row
  reg score_tree_q;
  reg [POS_W-1:0] score_prefix_q;

  assign score_rec_pop = score_in_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      score_bank_next_q    <= 1'b0;
      score_bank_q         <= 1'b0;
      score_rows_q         <= {NUM_ROWS{1'b0}};
      score_mask0_q        <= {DOT_WIDTH{1'b0}};
      score_mask1_q        <= {DOT_WIDTH{1'b0}};
      score_bank_free_q    <= 1'b0;
      score_key_flag_q     <= 1'b0;
      score_sm_nonfinite_q <= 1'b0;
      score_tree_q         <= 1'b0;
    end else begin
      if (score_in_start) begin
        score_sm_nonfinite_q <= (rec_smscale_exp == 8'hFF);
        score_bank_q         <= score_bank_next_q;
        score_bank_next_q    <= ~score_bank_next_q;
        score_rows_q         <= rec_rows;
        score_mask0_q        <= score_start_mask0;
        score_mask1_q        <= score_start_mask1;
        score_tree_q         <= rec_tree;
      end
      // The bank is read only by chunks before the END, so it is free once END is in.
      score_bank_free_q <= score_in_end;
      if (score_in_data) begin
        score_key_flag_q <= !deq_k_last && (score_key_flag_q || deq_k_nonfinite);
      end
    end
  end

  // Bounds are data flops, meaningful from the START that loads them.
  always @(posedge clk) begin
    if (score_in_start) begin
      score_lo_q     <= score_start_lo;
      score_hi_q     <= rec_hi;
      score_prefix_q <= rec_prefix;
    end
  end

  assign score_bank_free = score_bank_free_q;

  // KEY CHUNK REGISTER
  // The key enters from flops of its own so that the products and the exponent tree
  // take the whole next cycle. Key elements past d are cleared here to make
  // their products zero whatever the query flops hold.
  integer r;
  wire [DOT_WIDTH-1:0] score_in_mask = deq_k_chunk ? score_mask1_q : score_mask0_q;
  wire [DOT_WIDTH*KEY_W-1:0] score_in_elem;
  generate
    for (e = 0; e < DOT_WIDTH; e = e + 1) begin : g_kmask
      assign score_in_elem[e*KEY_W+:KEY_W] = deq_k_elem[e*KEY_W+:KEY_W] & {KEY_W{score_in_mask[e]}};
    end
  endgenerate

  // Every row has its own select flops to split the fanout across the array.
  reg [QSEL_W*NUM_ROWS-1:0] score_in_sel;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      score_in_sel[QSEL_W*r+:QSEL_W] =
          {QSEL_W{score_rows_q[r]}} & (ONE_SEL << {score_bank_q, deq_k_chunk});
    end
  end

  reg [DOT_WIDTH*KEY_W-1:0] score_k_elem_s0;
  reg [QSEL_W*NUM_ROWS-1:0] score_sel_s0;
  always @(posedge clk) begin
    score_k_elem_s0 <= score_in_elem;
    score_sel_s0    <= score_in_sel;
  end

  // QUERY BANKS
  wire [NUM_ROWS*DOT_WIDTH*QELEM_W-1:0] score_query;
  wire [NUM_ROWS-1:0] score_query_nonfinite;
  wire [NUM_ROWS*MASK_WORD_W-1:0] score_row_bitmap;
  wire [NUM_ROWS*POS_W-1:0] score_row_lo;  // bank of the next START

  hh_score_qbank #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_qbank (
      .clk               (clk),
      .rst_n             (rst_n),
      .deq_q_we          (deq_q_we),
      .deq_q_bank        (deq_q_bank),
      .deq_q_row         (deq_q_row),
      .deq_q_beat        (deq_q_beat),
      .deq_q_data        (deq_q_data),
      .deq_q_nonfinite   (deq_q_nonfinite),
      .deq_tree_we       (deq_tree_we),
      .deq_tree_bank     (deq_tree_bank),
      .deq_tree_bitmap   (deq_tree_bitmap),
      .deq_tree_lo       (deq_tree_lo),
      .score_clear       (score_in_end),
      .score_clear_bank  (score_bank_q),
      .score_rd_bank     (score_bank_q),
      .score_rd_sel      (score_sel_s0),
      .score_rd_rows     (score_rows_q),
      .score_rd_query    (score_query),
      .score_rd_nonfinite(score_query_nonfinite),
      .score_rd_bitmap   (score_row_bitmap),
      .score_lo_bank     (score_bank_next_q),
      .score_rd_lo       (score_row_lo)
  );

  // ROW LOWER BOUNDS
  // A tree row takes its own bound in place of the pass's. The own bound is never
  // below the job's, and no key of the pass comes before the pass's first key, so
  // a partition's cut needs no compare here.
  always @(*) begin
    score_start_lo = rec_tree ? score_row_lo : rec_lo;
  end

  // ATTEND BITS
  reg [NUM_ROWS-1:0] score_in_attend;
  always @(*) begin
    for (r = 0; r < NUM_ROWS; r = r + 1) begin
      score_in_attend[r] = score_rows_q[r] &&
          (deq_k_pos >= score_lo_q[r*POS_W+:POS_W]) && (deq_k_pos <= score_hi_q[r*POS_W+:POS_W]);
    end
  end

  // TREE RULE
  // The bounds above stay in the key's entry stage. The tree rule takes TREE_AT
  // stages of its own and joins the attend bits on their way to stage TREE_AT + 1.
  wire [NUM_ROWS-1:0] score_tree_keep;

  hh_score_tree #(
      .NUM_ROWS(NUM_ROWS)
  ) u_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .key_valid  (score_in_data),
      .key_pos    (deq_k_pos),
      .pass_tree  (score_tree_q),
      .pass_prefix(score_prefix_q),
      .row_bitmap (score_row_bitmap),
      .tree_keep  (score_tree_keep)
  );

  // SIDE PIPELINE
  wire [SIDE_W-1:0] score_side_in;
  assign score_side_in[SIDE_OUT_BIT] = deq_k_valid && (!score_in_data || deq_k_last);
  assign score_side_in[SIDE_DATA_BIT] = score_in_data;
  assign score_side_in[SIDE_LAST_BIT] = deq_k_last;
  assign score_side_in[SIDE_CHUNK_BIT] = deq_k_chunk;
  assign score_side_in[SIDE_KIND_LSB+:KIND_W] = deq_k_kind;
  assign score_side_in[SIDE_TAG_LSB+:TAG_W] = deq_k_tag;
  assign score_side_in[SIDE_KEY_NONFINITE_BIT] = score_in_data && (score_key_flag_q || deq_k_nonfinite);
  assign score_side_in[SIDE_ATTEND_LSB+:NUM_ROWS] = score_in_attend & {NUM_ROWS{score_in_data}};
  assign score_side_in[SIDE_QUERY_NONFINITE_LSB+:NUM_ROWS] =
      score_query_nonfinite | (score_rows_q & {NUM_ROWS{score_sm_nonfinite_q}});
  assign score_side_in[SIDE_POSITION_LSB+:POS_W] = deq_k_position;

  // Valid bits are reset, the rest of each record is not.
  reg [1:0] score_side_control_q[1:SIDE_LAT];
  reg [SIDE_W-1:SIDE_LAST_BIT] score_side_data_q[1:SIDE_LAT];
  reg [FP32_W-1:0] score_scale_q[1:MUL_AT];
  integer t;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (t = 1; t <= SIDE_LAT; t = t + 1) begin
        score_side_control_q[t] <= 2'b00;
      end
    end else begin
      score_side_control_q[1] <= score_side_in[SIDE_DATA_BIT:SIDE_OUT_BIT];
      for (t = 2; t <= SIDE_LAT; t = t + 1) begin
        score_side_control_q[t] <= score_side_control_q[t-1];
      end
    end
  end

  wire [NUM_ROWS-1:0] score_base_attend = score_side_data_q[TREE_AT][SIDE_ATTEND_LSB+:NUM_ROWS];
  reg [SIDE_W-1:SIDE_LAST_BIT] score_side_join;
  always @(*) begin
    score_side_join = score_side_data_q[TREE_AT];
    score_side_join[SIDE_ATTEND_LSB+:NUM_ROWS] = score_base_attend & score_tree_keep;
  end

  always @(posedge clk) begin
    score_side_data_q[1] <= score_side_in[SIDE_W-1:SIDE_LAST_BIT];
    for (t = 2; t <= SIDE_LAT; t = t + 1) begin
      if (t == TREE_AT + 1) begin
        score_side_data_q[t] <= score_side_join;
      end else begin
        score_side_data_q[t] <= score_side_data_q[t-1];
      end
    end
    score_scale_q[1] <= deq_k_scale;
    for (t = 2; t <= MUL_AT; t = t + 1) begin
      score_scale_q[t] <= score_scale_q[t-1];
    end
  end

  wire [SIDE_W-1:0] score_at_comb = {score_side_data_q[COMB_AT], score_side_control_q[COMB_AT]};
  wire score_comb_data = score_at_comb[SIDE_DATA_BIT];
  wire score_comb_first = score_comb_data && !score_at_comb[SIDE_LAST_BIT];
  wire score_comb_pair = score_at_comb[SIDE_CHUNK_BIT];
  wire [FP32_W-1:0] score_mul_scale = score_scale_q[MUL_AT];

  // ROWS
  genvar g;
  generate
    for (g = 0; g < NUM_ROWS; g = g + 1) begin : g_row
      wire dot_sign;
      wire [DOT_MAG_W-1:0] dot_mag;
      wire [DOT_EXP_W-1:0] dot_exp;
      wire [FP32_W-1:0] chunk_sum;

      hh_score_dot #(
          .DOT_WIDTH(DOT_WIDTH)
      ) u_dot (
          .clk      (clk),
          .query    (score_query[g*DOT_WIDTH*QELEM_W+:DOT_WIDTH*QELEM_W]),
          .key      (score_k_elem_s0),
          .sign     (dot_sign),
          .magnitude(dot_mag),
          .exponent (dot_exp)
      );

      hh_score_norm u_norm (
          .clk      (clk),
          .sign     (dot_sign),
          .magnitude(dot_mag),
          .exponent (dot_exp),
          .value    (chunk_sum)
      );

      wire [FP32_W-1:0] row_score;

      hh_score_post u_post (
          .clk       (clk),
          .comb_first(score_comb_first),
          .comb_pair (score_comb_pair),
          .chunk_sum (chunk_sum),
          .scale     (score_mul_scale),
          .score     (row_score)
      );

      // Rows outside the pass read query flops of no defined value, so their
      // scores leave as +0.
      assign score_s[g*FP32_W+:FP32_W] = row_score & {FP32_W{score_rows_q[g]}};
    end
  endgenerate

  // OUTPUT
  wire [SIDE_W-1:0] score_at_out = {score_side_data_q[SIDE_LAT], score_side_control_q[SIDE_LAT]};

  assign score_valid      = score_at_out[SIDE_OUT_BIT];
  assign score_kind       = score_at_out[SIDE_KIND_LSB+:KIND_W];
  assign score_tag        = score_at_out[SIDE_TAG_LSB+:TAG_W];
  assign score_attend     = score_at_out[SIDE_ATTEND_LSB+:NUM_ROWS];
  assign score_qnonfinite = score_at_out[SIDE_QUERY_NONFINITE_LSB+:NUM_ROWS];
  assign score_knonfinite = score_at_out[SIDE_KEY_NONFINITE_BIT];
  assign score_position   = score_at_out[SIDE_POSITION_LSB+:POS_W];

endmodule
