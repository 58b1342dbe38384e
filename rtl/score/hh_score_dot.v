// Chunk dot product of one row.
module hh_score_dot #(
    parameter DOT_WIDTH = 128
) (
    clk,
    query,
    key,
    sign,
    magnitude,
    exponent
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  // WINDOW
  // Products are aligned 16 bits left of their exponent into a 40-bit window.
  localparam QMAG_W = 8;  // BF16 significand
  localparam PM_W = QMAG_W + KEY_MAG_W;
  localparam WIN_W = PM_W + 16;
  // Shifts of 40 to 63 empty the window by themselves, so only 64 and above
  // need the explicit clear.
  localparam SHIFT_SEL_W = 6;
  localparam SHIFT_CUT = 2 ** SHIFT_SEL_W;
  localparam SUM_W = 48;  // |S| < 2^47 for 128 products
  localparam TOP_W = SUM_W - WIN_W;
  localparam MAG_W = SUM_W - 1;
  localparam [MAG_W-1:0] ONE = 1;
  localparam PE_W = KEY_EXP_W + 1;
  localparam SH_W = PE_W + 1;
  localparam TERMS = DOT_WIDTH + 1;  // products and the negation correction
  localparam CSA_CUT = 1;
  localparam PARTS = DOT_WIDTH / 8;  // exponent maxima handed to stage 2
  localparam signed [PE_W-1:0] PE_NONE = {1'b1, {(PE_W - 1) {1'b0}}};

  input clk;
  input [DOT_WIDTH*BF16_W-1:0] query;
  input [DOT_WIDTH*KEY_W-1:0] key;
  output sign;  // of S, four cycles after the inputs
  output [MAG_W-1:0] magnitude;  // abs(S)
  output [PE_W-1:0] exponent;  // E + 134 of the same chunk

  // STAGE 1: PRODUCTS AND MAXIMA
  // Exponents are kept 134 high (the query's BF16 offset) to take a subtract out of
  // the compare tree. Only the final rounding removes it.
  wire [DOT_WIDTH*PM_W-1:0] dot_pm;
  wire [DOT_WIDTH*PE_W-1:0] dot_pe;
  wire [DOT_WIDTH-1:0] dot_neg;

  genvar j;
  generate
    for (j = 0; j < DOT_WIDTH; j = j + 1) begin : g_prod
      wire [BF16_W-1:0] q = query[j*BF16_W+:BF16_W];
      wire [KEY_W-1:0] k = key[j*KEY_W+:KEY_W];
      wire q_normal = (q[14:7] != 8'd0);
      wire [QMAG_W-1:0] q_mag = {q_normal, q[6:0]};
      wire [7:0] q_exp = q_normal ? q[14:7] : 8'd1;
      wire [KEY_MAG_W-1:0] k_mag = k[KEY_MAG_LSB+:KEY_MAG_W];
      wire signed [KEY_EXP_W-1:0] k_exp = k[KEY_EXP_LSB+:KEY_EXP_W];
      wire nonzero = (q_mag != 0) && (k_mag != 0);
      wire signed [PE_W-1:0] pe = {3'b000, q_exp} + {k_exp[KEY_EXP_W-1], k_exp};

      // The gate changes no value but keeps unset query flops past d out of the sum
      // in simulation.
      assign dot_pm[j*PM_W+:PM_W] = (q_mag * k_mag) & {PM_W{nonzero}};
      // Exclude zero products
      assign dot_pe[j*PE_W+:PE_W] = nonzero ? pe : PE_NONE;
      assign dot_neg[j] = nonzero && (q[15] ^ k[KEY_SIGN_BIT]);
    end
  endgenerate

  // Node DOT_WIDTH + i is the larger of nodes 2i and 2i + 1. Stage 1 ends at one
  // maximum per group of eight.
  localparam NODES = 2 * DOT_WIDTH - PARTS;
  wire [NODES*PE_W-1:0] dot_node;
  assign dot_node[DOT_WIDTH*PE_W-1:0] = dot_pe;
  generate
    for (j = 0; j < DOT_WIDTH - PARTS; j = j + 1) begin : g_max
      wire signed [PE_W-1:0] left = dot_node[(2*j)*PE_W+:PE_W];
      wire signed [PE_W-1:0] right = dot_node[(2*j+1)*PE_W+:PE_W];
      assign dot_node[(DOT_WIDTH+j)*PE_W+:PE_W] = (left > right) ? left : right;
    end
  endgenerate

  reg [DOT_WIDTH*PM_W-1:0] dot_pm_s1;
  reg [DOT_WIDTH*PE_W-1:0] dot_pe_s1;
  reg [DOT_WIDTH-1:0] dot_neg_s1;
  reg [PARTS*PE_W-1:0] dot_part_s1;
  always @(posedge clk) begin
    dot_pm_s1   <= dot_pm;
    dot_pe_s1   <= dot_pe;
    dot_neg_s1  <= dot_neg;
    dot_part_s1 <= dot_node[(NODES-PARTS)*PE_W+:PARTS*PE_W];
  end

  // STAGE 2: LARGEST EXPONENT
  wire [(2*PARTS-1)*PE_W-1:0] dot_root_node;
  assign dot_root_node[PARTS*PE_W-1:0] = dot_part_s1;
  generate
    for (j = 0; j < PARTS - 1; j = j + 1) begin : g_root
      wire signed [PE_W-1:0] left = dot_root_node[(2*j)*PE_W+:PE_W];
      wire signed [PE_W-1:0] right = dot_root_node[(2*j+1)*PE_W+:PE_W];
      assign dot_root_node[(PARTS+j)*PE_W+:PE_W] = (left > right) ? left : right;
    end
  endgenerate
  wire signed [PE_W-1:0] dot_emax = dot_root_node[(2*PARTS-2)*PE_W+:PE_W];

  // STAGE 2: ALIGNMENT
  // A_j = floor(pm_j * 2^16 / 2^(E - pe_j)). A negative term enters the tree
  // inverted inside the window only. One correction term completes every negation,
  // count - count * 2^40, so the compressors above the window see only carries.
  wire [TERMS*SUM_W-1:0] dot_terms;
  generate
    for (j = 0; j < DOT_WIDTH; j = j + 1) begin : g_align
      wire signed [PE_W-1:0] pe = dot_pe_s1[j*PE_W+:PE_W];
      wire signed [SH_W-1:0] shift = {dot_emax[PE_W-1], dot_emax} - {pe[PE_W-1], pe};
      wire far = (shift >= SHIFT_CUT);
      wire [WIN_W-1:0] window = {dot_pm_s1[j*PM_W+:PM_W], {(WIN_W - PM_W) {1'b0}}};
      wire [WIN_W-1:0] aligned = far ? {WIN_W{1'b0}} : (window >> shift[SHIFT_SEL_W-1:0]);
      assign dot_terms[j*SUM_W+:SUM_W] = {{TOP_W{1'b0}}, aligned ^ {WIN_W{dot_neg_s1[j]}}};
    end
  endgenerate

  // The count fits the bits above the window for up to 255 products.
  reg [TOP_W-1:0] dot_neg_count;
  integer c;
  always @(*) begin
    dot_neg_count = {TOP_W{1'b0}};
    for (c = 0; c < DOT_WIDTH; c = c + 1) begin
      dot_neg_count = dot_neg_count + {{(TOP_W - 1) {1'b0}}, dot_neg_s1[c]};
    end
  end
  wire [TOP_W-1:0] dot_neg_top = -dot_neg_count;
  assign dot_terms[DOT_WIDTH*SUM_W+:SUM_W] = {dot_neg_top, {(WIN_W - TOP_W) {1'b0}}, dot_neg_count};

  // STAGES 2 AND 3: TREE
  wire [SUM_W-1:0] dot_csa_sum;
  wire [SUM_W-1:0] dot_csa_carry;

  hh_score_csa #(
      .TERMS    (TERMS),
      .WIDTH    (SUM_W),
      .REG_AFTER(CSA_CUT)
  ) u_csa (
      .clk  (clk),
      .terms(dot_terms),
      .sum  (dot_csa_sum),
      .carry(dot_csa_carry)
  );

  // STAGE 3: FINAL ADD
  // The tree takes about half of stage 3, so S is completed here and stage 4
  // only forms its magnitude.
  reg [ PE_W-1:0] dot_emax_s2;
  reg [ PE_W-1:0] dot_emax_s3;
  reg [SUM_W-1:0] dot_total_s3;
  always @(posedge clk) begin
    dot_emax_s2  <= dot_emax;
    dot_emax_s3  <= dot_emax_s2;
    dot_total_s3 <= dot_csa_sum + dot_csa_carry;
  end

  // STAGE 4: MAGNITUDE
  wire dot_negative = dot_total_s3[SUM_W-1];
  wire [MAG_W-1:0] dot_negated = ~dot_total_s3[MAG_W-1:0] + ONE;
  reg dot_sign_s4;
  reg [MAG_W-1:0] dot_mag_s4;
  reg [PE_W-1:0] dot_emax_s4;
  always @(posedge clk) begin
    dot_sign_s4 <= dot_negative;
    dot_mag_s4  <= dot_negative ? dot_negated : dot_total_s3[MAG_W-1:0];
    dot_emax_s4 <= dot_emax_s3;
  end

  assign sign      = dot_sign_s4;
  assign magnitude = dot_mag_s4;
  assign exponent  = dot_emax_s4;

endmodule
