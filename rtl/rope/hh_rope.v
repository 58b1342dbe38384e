// Key rotation of RoPE passes between the element decode and the score array.
module hh_rope #(
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    deq_rope_cfg_we,
    deq_rope_cfg_bank,
    deq_rope_cfg_mode,
    deq_rope_cfg_dim,
    deq_rope_cfg_hd,
    deq_rope_cfg_kfirst,
    deq_rope_cfg_tree,
    deq_rope_cfg_alibi,
    deq_rope_cfg_prefix,
    deq_rope_cfg_tsize,
    deq_rope_f_we,
    deq_rope_f_bank,
    deq_rope_f_beat,
    deq_rope_f_data,
    deq_rope_map_we,
    deq_rope_map_bank,
    deq_rope_map_beat,
    deq_rope_map_data,
    deq_k_valid,
    deq_k_kind,
    deq_k_tag,
    deq_k_pos,
    deq_k_chunk,
    deq_k_last,
    deq_k_elem,
    deq_k_scale,
    deq_k_nonfinite,
    rope_k_valid,
    rope_k_kind,
    rope_k_tag,
    rope_k_pos,
    rope_k_position,
    rope_k_chunk,
    rope_k_last,
    rope_k_elem,
    rope_k_scale,
    rope_k_nonfinite
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"

  localparam LANES = DOT_WIDTH / 2;
  localparam LANE_BEAT_W = $clog2(LANES / RBEAT_WORDS);  // bits of a beat within a slot
  localparam PAIRS_W = 8;  // R / 2, up to 128
  localparam [PAIRS_W-1:0] PAIRS_R16 = 8'd8;  // R / 2 at R = 16
  localparam [PAIRS_W-1:0] PAIRS_R32 = 8'd16;
  localparam [PAIRS_W-1:0] PAIRS_R64 = 8'd32;

  input clk;
  input rst_n;

  // PASS SETTINGS WRITE
  input deq_rope_cfg_we;
  input deq_rope_cfg_bank;
  input [RMODE_W-1:0] deq_rope_cfg_mode;
  input [RDIM_W-1:0] deq_rope_cfg_dim;
  input [HD_W-1:0] deq_rope_cfg_hd;
  input [POS_W-1:0] deq_rope_cfg_kfirst;
  input deq_rope_cfg_tree;
  input deq_rope_cfg_alibi;
  input [POS_W-1:0] deq_rope_cfg_prefix;
  input [TSIZE_W-1:0] deq_rope_cfg_tsize;

  // FREQUENCY BEATS
  input deq_rope_f_we;
  input deq_rope_f_bank;
  input [ROPE_FBEAT_W-1:0] deq_rope_f_beat;
  input [M_DATA_W-1:0] deq_rope_f_data;

  // BITMAP BEATS
  input deq_rope_map_we;
  input deq_rope_map_bank;
  input [ROPE_MBEAT_W-1:0] deq_rope_map_beat;
  input [M_DATA_W-1:0] deq_rope_map_data;

  // DECODED KEYS
  input deq_k_valid;
  input [KIND_W-1:0] deq_k_kind;
  input [TAG_W-1:0] deq_k_tag;
  input [POS_W-1:0] deq_k_pos;
  input deq_k_chunk;
  input deq_k_last;
  input [DOT_WIDTH*DEC_W-1:0] deq_k_elem;
  input [FP32_W-1:0] deq_k_scale;
  input deq_k_nonfinite;

  // ROTATED KEYS
  output rope_k_valid;
  output [KIND_W-1:0] rope_k_kind;
  output [TAG_W-1:0] rope_k_tag;
  output [POS_W-1:0] rope_k_pos;
  output [POS_W-1:0] rope_k_position;  // p_k of a key chunk
  output rope_k_chunk;
  output rope_k_last;
  output [DOT_WIDTH*KEY_W-1:0] rope_k_elem;
  output [FP32_W-1:0] rope_k_scale;
  output rope_k_nonfinite;

  // SETTINGS BANKS
  reg [RMODE_W-1:0] cfg_mode_q[0:1];
  reg [RDIM_W-1:0] cfg_dim_q[0:1];
  reg [HD_W-1:0] cfg_hd_q[0:1];
  reg [POS_W-1:0] cfg_kfirst_q[0:1];
  reg cfg_tree_q[0:1];
  reg cfg_alibi_q[0:1];
  reg [POS_W-1:0] cfg_prefix_q[0:1];
  reg [TSIZE_W-1:0] cfg_tsize_q[0:1];

  // Settings that steer the path, the pairs and the tree keys are reset, the
  // operands KFIRST and N are not.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_mode_q[0]   <= RMODE_NONE;
      cfg_mode_q[1]   <= RMODE_NONE;
      cfg_dim_q[0]    <= RDIM_FULL;
      cfg_dim_q[1]    <= RDIM_FULL;
      cfg_hd_q[0]     <= {HD_W{1'b0}};
      cfg_hd_q[1]     <= {HD_W{1'b0}};
      cfg_tree_q[0]   <= 1'b0;
      cfg_tree_q[1]   <= 1'b0;
      cfg_alibi_q[0]  <= 1'b0;
      cfg_alibi_q[1]  <= 1'b0;
      cfg_prefix_q[0] <= {POS_W{1'b0}};
      cfg_prefix_q[1] <= {POS_W{1'b0}};
    end else if (deq_rope_cfg_we) begin
      cfg_mode_q[deq_rope_cfg_bank]   <= deq_rope_cfg_mode;
      cfg_dim_q[deq_rope_cfg_bank]    <= deq_rope_cfg_dim;
      cfg_hd_q[deq_rope_cfg_bank]     <= deq_rope_cfg_hd;
      cfg_tree_q[deq_rope_cfg_bank]   <= deq_rope_cfg_tree;
      cfg_alibi_q[deq_rope_cfg_bank]  <= deq_rope_cfg_alibi;
      cfg_prefix_q[deq_rope_cfg_bank] <= deq_rope_cfg_prefix;
    end
  end

  always @(posedge clk) begin
    if (deq_rope_cfg_we) begin
      cfg_kfirst_q[deq_rope_cfg_bank] <= deq_rope_cfg_kfirst;
      cfg_tsize_q[deq_rope_cfg_bank]  <= deq_rope_cfg_tsize;
    end
  end

  // PATH AND BANK COUNT
  // A tree pass with ALiBi takes the long path for its key positions even without
  // RoPE. Its lanes do not turn, so its elements leave as the short path maps them.
  wire [1:0] bank_long;
  wire [POS_W-1:0] key_position;
  wire path_start;
  wire path_take;
  wire path_bank;
  wire path_next;
  wire path_long;

  assign bank_long[0] = (cfg_mode_q[0] != RMODE_NONE) || (cfg_tree_q[0] && cfg_alibi_q[0]);
  assign bank_long[1] = (cfg_mode_q[1] != RMODE_NONE) || (cfg_tree_q[1] && cfg_alibi_q[1]);

  hh_rope_path u_path (
      .clk             (clk),
      .rst_n           (rst_n),
      .deq_k_valid     (deq_k_valid),
      .deq_k_kind      (deq_k_kind),
      .deq_k_tag       (deq_k_tag),
      .deq_k_pos       (deq_k_pos),
      .deq_k_chunk     (deq_k_chunk),
      .deq_k_last      (deq_k_last),
      .deq_k_scale     (deq_k_scale),
      .deq_k_nonfinite (deq_k_nonfinite),
      .key_position    (key_position),
      .bank_long       (bank_long),
      .path_start      (path_start),
      .path_take       (path_take),
      .path_bank       (path_bank),
      .path_next       (path_next),
      .path_long       (path_long),
      .rope_k_valid    (rope_k_valid),
      .rope_k_kind     (rope_k_kind),
      .rope_k_tag      (rope_k_tag),
      .rope_k_pos      (rope_k_pos),
      .rope_k_position (rope_k_position),
      .rope_k_chunk    (rope_k_chunk),
      .rope_k_last     (rope_k_last),
      .rope_k_scale    (rope_k_scale),
      .rope_k_nonfinite(rope_k_nonfinite)
  );

  // PASS SETTINGS
  // Loaded at START from the bank that the pass takes. Half pairs at d = 256 and
  // R = 256 cross the chunks, all other pairs lie within one chunk.
  wire [RMODE_W-1:0] start_mode = cfg_mode_q[path_next];
  wire [RDIM_W-1:0] start_dim = cfg_dim_q[path_next];
  wire [HD_W-1:0] start_hd = cfg_hd_q[path_next];
  wire start_wide = (start_hd == HD_256);
  wire [PAIRS_W-1:0] start_pairs = (PAIRS_R64 << start_hd) >> start_dim;

  reg pass_inter_q;  // interleaved pairs
  reg pass_half_q;  // half pairs within chunk 0
  reg pass_cross_q;  // half pairs across the chunks
  reg [PAIRS_W-1:0] pass_pairs_q;  // R / 2
  reg pass_tree_q;
  reg [POS_W-1:0] pass_prefix_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_inter_q  <= 1'b0;
      pass_half_q   <= 1'b0;
      pass_cross_q  <= 1'b0;
      pass_pairs_q  <= {PAIRS_W{1'b0}};
      pass_tree_q   <= 1'b0;
      pass_prefix_q <= {POS_W{1'b0}};
    end else if (path_start) begin
      pass_inter_q  <= (start_mode == RMODE_INTERLEAVED);
      pass_half_q   <= (start_mode == RMODE_HALF) && !(start_wide && (start_dim == RDIM_FULL));
      pass_cross_q  <= (start_mode == RMODE_HALF) && start_wide && (start_dim == RDIM_FULL);
      pass_pairs_q  <= start_pairs;
      pass_tree_q   <= cfg_tree_q[path_next];
      pass_prefix_q <= cfg_prefix_q[path_next];
    end
  end

  // FREQUENCY WRITE
  wire wr_valid;
  wire wr_bank;
  wire [ROPE_FBEAT_W-1:0] wr_beat;
  wire [RBEAT_WORDS*RPHASE_W-1:0] wr_freq;
  wire [RBEAT_WORDS*RPHASE_W-1:0] wr_base;

  hh_rope_wr u_wr (
      .clk        (clk),
      .rst_n      (rst_n),
      .f_we       (deq_rope_f_we),
      .f_bank     (deq_rope_f_bank),
      .f_beat     (deq_rope_f_beat),
      .f_data     (deq_rope_f_data),
      .bank_kfirst({cfg_kfirst_q[1], cfg_kfirst_q[0]}),
      .wr_valid   (wr_valid),
      .wr_bank    (wr_bank),
      .wr_beat    (wr_beat),
      .wr_freq    (wr_freq),
      .wr_base    (wr_base)
  );

  // TREE DEPTHS
  wire [RNODE_W-1:0] in_depth;
  wire [POS_W:0] in_offset = {1'b0, deq_k_pos} - {1'b0, pass_prefix_q};

  hh_rope_map u_map (
      .clk       (clk),
      .rst_n     (rst_n),
      .map_we    (deq_rope_map_we),
      .map_bank  (deq_rope_map_bank),
      .map_beat  (deq_rope_map_beat),
      .map_data  (deq_rope_map_data),
      .bank_tsize({cfg_tsize_q[1], cfg_tsize_q[0]}),
      .rd_bank   (path_bank),
      .rd_node   (in_offset[RNODE_W-1:0]),
      .rd_depth  (in_depth)
  );

  // ARRIVAL
  // Tree key j = PREFIX + m sits at p = j + (c_m - 1 - m), so its phase adds that
  // difference times F to the accumulator.
  wire in_data = path_take && (deq_k_kind == KIND_DATA);
  wire in_tree_key = pass_tree_q && !in_offset[POS_W] && (in_offset[POS_W-1:RNODE_W] == 0);
  wire [RDELTA_W-1:0] in_delta = in_tree_key ?
      ({1'b0, in_depth} - {1'b0, in_offset[RNODE_W-1:0]}) : {RDELTA_W{1'b0}};

  // KEY POSITION
  // PREFIX + c_m - 1 for a tree key, the key's own position for every other key.
  assign key_position = (in_data && in_tree_key) ?
      (pass_prefix_q + {{(POS_W - RNODE_W) {1'b0}}, in_depth}) : deq_k_pos;

  // INPUT REGISTERS
  // Chunks enter the lanes from the second register, so that half pairs across the
  // chunks can enter a cycle earlier and still leave on time.
  reg [DOT_WIDTH*DEC_W-1:0] elem_s1;
  reg [DOT_WIDTH*DEC_W-1:0] elem_s2;
  reg data_s1;
  reg data_s2;
  reg chunk_s1;
  reg chunk_s2;
  reg [RDELTA_W-1:0] delta_s1;
  reg [RDELTA_W-1:0] delta_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_s1 <= 1'b0;
      data_s2 <= 1'b0;
    end else begin
      data_s1 <= in_data;
      data_s2 <= data_s1;
    end
  end

  always @(posedge clk) begin
    elem_s1  <= deq_k_elem;
    elem_s2  <= elem_s1;
    chunk_s1 <= deq_k_chunk;
    chunk_s2 <= chunk_s1;
    delta_s1 <= in_delta;
    delta_s2 <= delta_s1;
  end

  // LANE BATCH
  // Crossing half pairs enter as pairs 0 to 63 with chunk 1 arriving and pairs 64
  // to 127 a cycle later. Other chunks enter from the second register.
  wire batch_first = pass_cross_q && in_data && deq_k_chunk;
  wire batch_second = pass_cross_q && data_s1 && chunk_s1;
  wire batch_plain = !pass_cross_q && data_s2;
  wire batch_valid = batch_first || batch_second || batch_plain;
  wire batch_slot = pass_cross_q ? batch_second : (pass_inter_q && chunk_s2);

  // Both chunks of a crossing key carry the same position, so the first register
  // holds the key's delta for either group. Pair sources follow that register too,
  // to keep the arriving item's valid out of the lanes' first stage.
  wire [RDELTA_W-1:0] batch_delta = pass_cross_q ? delta_s1 : delta_s2;
  wire cross_late = chunk_s1;

  // LANES
  wire [LANES*KEY_W-1:0] lane_out_x;
  wire [LANES*KEY_W-1:0] lane_out_y;

  genvar r;
  generate
    for (r = 0; r < LANES; r = r + 1) begin : g_lane
      localparam [PAIRS_W:0] LANE = r;
      localparam [PAIRS_W:0] LANE_HIGH = r + LANES;

      // Pair sources
      wire half_pair = pass_half_q && !chunk_s2 && (LANE < {1'b0, pass_pairs_q});
      reg [DEC_W-1:0] half_y;
      always @(*) begin
        case (pass_pairs_q)
          PAIRS_R16: half_y = elem_s2[((r+PAIRS_R16)%DOT_WIDTH)*DEC_W+:DEC_W];
          PAIRS_R32: half_y = elem_s2[((r+PAIRS_R32)%DOT_WIDTH)*DEC_W+:DEC_W];
          PAIRS_R64: half_y = elem_s2[((r+PAIRS_R64)%DOT_WIDTH)*DEC_W+:DEC_W];
          default:   half_y = elem_s2[((r+LANES)%DOT_WIDTH)*DEC_W+:DEC_W];
        endcase
      end

      wire [DEC_W-1:0] cross_x = cross_late ? elem_s2[(LANES+r)*DEC_W+:DEC_W] :
          elem_s1[r*DEC_W+:DEC_W];
      wire [DEC_W-1:0] cross_y = cross_late ? elem_s1[(LANES+r)*DEC_W+:DEC_W] :
          deq_k_elem[r*DEC_W+:DEC_W];
      wire [DEC_W-1:0] pair_x = pass_cross_q ? cross_x :
          half_pair ? elem_s2[r*DEC_W+:DEC_W] : elem_s2[(2*r)*DEC_W+:DEC_W];
      wire [DEC_W-1:0] pair_y = pass_cross_q ? cross_y :
          half_pair ? half_y : elem_s2[(2*r+1)*DEC_W+:DEC_W];
      wire inter_rot = (chunk_s2 ? LANE_HIGH : LANE) < {1'b0, pass_pairs_q};
      wire rot = pass_cross_q || (pass_inter_q && inter_rot) || half_pair;

      // Frequency words of this lane
      localparam integer LANE_BEAT = r / RBEAT_WORDS;
      wire lane_wr = wr_valid && (wr_beat[LANE_BEAT_W-1:0] == LANE_BEAT[LANE_BEAT_W-1:0]);

      hh_rope_lane u_lane (
          .clk      (clk),
          .wr_en    (lane_wr),
          .wr_bank  (wr_bank),
          .wr_slot  (wr_beat[LANE_BEAT_W]),
          .wr_freq  (wr_freq[(r%RBEAT_WORDS)*RPHASE_W+:RPHASE_W]),
          .wr_base  (wr_base[(r%RBEAT_WORDS)*RPHASE_W+:RPHASE_W]),
          .key_en   (batch_valid && rot),
          .key_bank (path_bank),
          .key_slot (batch_slot),
          .key_delta(batch_delta),
          .lane_rot (rot),
          .lane_x   (pair_x),
          .lane_y   (pair_y),
          .out_x    (lane_out_x[r*KEY_W+:KEY_W]),
          .out_y    (lane_out_y[r*KEY_W+:KEY_W])
      );
    end
  endgenerate

  // CROSSING HOLDS
  // Pairs 0 to 63 of a crossing key leave the lanes a cycle before pairs 64 to 127.
  // Their x waits one cycle for chunk 0, their y two cycles for chunk 1.
  reg [LANES*KEY_W-1:0] hold_x_q;
  reg [LANES*KEY_W-1:0] hold_y_q;
  reg [LANES*KEY_W-1:0] hold_y2_q;

  always @(posedge clk) begin
    hold_x_q  <= lane_out_x;
    hold_y_q  <= lane_out_y;
    hold_y2_q <= hold_y_q;
  end

  // OUTPUT ELEMENTS
  genvar e;
  generate
    for (e = 0; e < DOT_WIDTH; e = e + 1) begin : g_elem
      localparam [PAIRS_W:0] ELEM = e;
      localparam LOW = (e < LANES);

      wire [KEY_W-1:0] paired = (e % 2 == 1) ? lane_out_y[(e/2)*KEY_W+:KEY_W] :
          lane_out_x[(e/2)*KEY_W+:KEY_W];
      reg [KEY_W-1:0] half_second;
      always @(*) begin
        case (pass_pairs_q)
          PAIRS_R16: half_second = lane_out_y[((e+LANES-PAIRS_R16)%LANES)*KEY_W+:KEY_W];
          PAIRS_R32: half_second = lane_out_y[((e+LANES-PAIRS_R32)%LANES)*KEY_W+:KEY_W];
          PAIRS_R64: half_second = lane_out_y[((e+LANES-PAIRS_R64)%LANES)*KEY_W+:KEY_W];
          default:   half_second = lane_out_y[(e%LANES)*KEY_W+:KEY_W];
        endcase
      end
      wire [KEY_W-1:0] cross_first = LOW ? hold_x_q[(e%LANES)*KEY_W+:KEY_W] :
          lane_out_x[(e%LANES)*KEY_W+:KEY_W];
      wire [KEY_W-1:0] cross_second = LOW ? hold_y2_q[(e%LANES)*KEY_W+:KEY_W] :
          hold_y_q[(e%LANES)*KEY_W+:KEY_W];

      wire half_chunk = pass_half_q && !rope_k_chunk;
      wire in_first = (ELEM < {1'b0, pass_pairs_q});
      wire in_second = (ELEM < {pass_pairs_q, 1'b0});
      wire [KEY_W-1:0] rotated = pass_cross_q ? (rope_k_chunk ? cross_second : cross_first) :
          (half_chunk && in_first) ? lane_out_x[(e%LANES)*KEY_W+:KEY_W] :
          (half_chunk && in_second) ? half_second : paired;

      // Short path, mapped exactly
      wire [KEY_W-1:0] mapped = key_from_dec(deq_k_elem[e*DEC_W+:DEC_W]);

      assign rope_k_elem[e*KEY_W+:KEY_W] = path_long ? rotated : mapped;
    end
  endgenerate

endmodule
