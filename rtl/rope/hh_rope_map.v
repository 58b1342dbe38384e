// Depth tables of tree passes, counted from the bitmap beats as they are written.
module hh_rope_map (
    clk,
    rst_n,
    map_we,
    map_bank,
    map_beat,
    map_data,
    bank_tsize,
    rd_bank,
    rd_node,
    rd_depth
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  input clk;
  input rst_n;

  // BITMAP BEAT
  input map_we;
  input map_bank;
  input [ROPE_MBEAT_W-1:0] map_beat;  // nodes 4 beat to 4 beat + 3
  input [RBEAT_WORDS*MASK_WORD_W-1:0] map_data;
  input [2*TSIZE_W-1:0] bank_tsize;  // tree size N of banks 0 and 1

  // DEPTH READ
  // c_m - 1, where c_m is the count of set bits below N of node m's bitmap, at least 1
  input rd_bank;
  input [RNODE_W-1:0] rd_node;
  output [RNODE_W-1:0] rd_depth;

  // STAGE 1: BEAT REGISTER AND TREE-SIZE MASK
  reg map_valid_s1;
  reg map_bank_s1;
  reg [ROPE_MBEAT_W-1:0] map_beat_s1;
  reg [RBEAT_WORDS*MASK_WORD_W-1:0] map_data_s1;
  reg [MASK_WORD_W-1:0] map_below_s1;

  wire [TSIZE_W-1:0] map_tsize = bank_tsize[map_bank*TSIZE_W+:TSIZE_W];
  reg [MASK_WORD_W-1:0] map_below;
  integer b;
  always @(*) begin
    for (b = 0; b < MASK_WORD_W; b = b + 1) begin
      map_below[b] = (b < map_tsize);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid_s1 <= 1'b0;
    end else begin
      map_valid_s1 <= map_we;
    end
  end

  always @(posedge clk) begin
    map_bank_s1  <= map_bank;
    map_beat_s1  <= map_beat;
    map_data_s1  <= map_data;
    map_below_s1 <= map_below;
  end

  // STAGE 2: COUNTS INTO THE TABLE
  reg [RNODE_W-1:0] map_depth_q[0:2*TREE_MAX-1];  // entry {bank, node}

  wire [RBEAT_WORDS*RNODE_W-1:0] map_depth;

  genvar w;
  generate
    for (w = 0; w < RBEAT_WORDS; w = w + 1) begin : g_word
      wire [TSIZE_W-1:0] count;

      hh_deq_popcount u_count (
          .bits (map_data_s1[w*MASK_WORD_W+:MASK_WORD_W] & map_below_s1),
          .count(count)
      );

      // An empty bitmap counts as one, so its depth is 0 as well. A count of 64
      // wraps to 0 in six bits and gives 63.
      wire [RNODE_W-1:0] depth = (count == 0) ? {RNODE_W{1'b0}} : count[RNODE_W-1:0] - 1'b1;
      assign map_depth[w*RNODE_W+:RNODE_W] = depth;
    end
  endgenerate

  integer n;
  always @(posedge clk) begin
    if (map_valid_s1) begin
      for (n = 0; n < RBEAT_WORDS; n = n + 1) begin
        map_depth_q[{map_bank_s1, map_beat_s1, n[1:0]}] <= map_depth[n*RNODE_W+:RNODE_W];
      end
    end
  end

  assign rd_depth = map_depth_q[{rd_bank, rd_node}];

endmodule
