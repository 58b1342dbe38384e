// Entry gate with one reorder-buffer read per cycle.
module hh_kvf_gate #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    abort_vec,
    tag_busy,
    item_valid,
    item_pop,
    item,
    resident_k,
    resident_v,
    skey_valid,
    skey_data,
    sval_valid,
    sval_data,
    scale_pop,
    deq_q_loaded,
    out_release,
    vline_busy,
    cmd_valid,
    cmd_kind,
    cmd_tag,
    cmd_pos,
    cmd_read,
    cmd_addr,
    cmd_clear,
    cmd_op,
    cmd_part,
    cmd_chunk,
    cmd_last,
    cmd_block,
    cmd_kscale,
    cmd_vscale,
    two_chunks,
    rope_pass,
    logit_pass,
    job_end_valid,
    job_end_tag
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_kvf_item.vh"
  `include "hh_kvf_cmd.vh"

  localparam SBEAT_W = M_DATA_W;
  localparam SWORD_W = BSCALE_W;  // scale word of one chunk
  localparam SWORD_HALF_W = SWORD_W / 2;  // 4 scale bytes
  localparam SWORD_QUARTER_W = SWORD_W / 4;  // 2 scale bytes
  localparam TSCALE_W = 2 * BSCALE_W;  // scale bytes of one token, 16 at most
  localparam SB_LOG2_W = 3;  // scale bytes per token, log2, 1 to 4
  localparam SB_MASK_W = M_BEAT_LOG2 - 1;  // token within a scale beat, 16 at most
  localparam CW_LOG2_W = 2;  // scale bytes per chunk, log2, 1 to 3

  // KEY LAYOUTS
  localparam LAYOUT_W = 3;
  localparam [LAYOUT_W-1:0] LAYOUT_HALF = 3'd0;  // 8-bit, d = 64: two keys per beat
  localparam [LAYOUT_W-1:0] LAYOUT_SINGLE = 3'd1;  // one beat, one chunk
  localparam [LAYOUT_W-1:0] LAYOUT_DUAL = 3'd2;  // 8-bit, d = 256: two beats, two chunks
  localparam [LAYOUT_W-1:0] LAYOUT_PAIR = 3'd3;  // BF16, d = 128: two beats, one chunk
  localparam [LAYOUT_W-1:0] LAYOUT_QUAD = 3'd4;  // BF16, d = 256: four beats, two chunks
  localparam [LAYOUT_W-1:0] LAYOUT_FP4_QUARTER = 3'd5;  // FP4, d = 64: four keys per beat
  localparam [LAYOUT_W-1:0] LAYOUT_FP4_HALF = 3'd6;  // FP4, d = 128: two keys per beat
  localparam [LAYOUT_W-1:0] LAYOUT_FP4_SPLIT = 3'd7;  // FP4, d = 256: one beat, two chunks

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  input [NUM_TAGS-1:0] tag_busy;

  input item_valid;
  output item_pop;
  input [ITEM_W-1:0] item;
  input [ROB_BEATS-1:0] resident_k;
  input [ROB_BEATS-1:0] resident_v;
  input skey_valid;
  input [SBEAT_W-1:0] skey_data;
  input sval_valid;
  input [SBEAT_W-1:0] sval_data;
  output scale_pop;
  input deq_q_loaded;
  input out_release;
  input vline_busy;

  output cmd_valid;
  output [KIND_W-1:0] cmd_kind;
  output [TAG_W-1:0] cmd_tag;
  output [POS_W-1:0] cmd_pos;
  output cmd_read;
  output [ROB_ADDR_W-1:0] cmd_addr;
  output cmd_clear;
  output [LOP_W-1:0] cmd_op;
  output [CMD_PART_W-1:0] cmd_part;
  output cmd_chunk;
  output cmd_last;
  output cmd_block;
  output [SWORD_W-1:0] cmd_kscale;
  output [SWORD_W-1:0] cmd_vscale;
  output two_chunks;
  output rope_pass;
  output logit_pass;
  output job_end_valid;
  output [TAG_W-1:0] job_end_tag;

  // HEAD ITEM
  wire [KIND_W-1:0] head_kind = item[I_KIND_LSB+:KIND_W];
  wire [TAG_W-1:0] head_tag = item[I_TAG_LSB+:TAG_W];
  wire [TOFF_W-1:0] head_tfirst = item[I_TFIRST_LSB+:TOFF_W];
  wire [TOFF_W-1:0] head_tlast = item[I_TLAST_LSB+:TOFF_W];
  wire [ROB_ADDR_W-1:0] head_rob = item[I_ROB_LSB+:ROB_ADDR_W];
  wire [POS_W-1:0] head_kpos = item[I_KPOS_LSB+:POS_W];
  wire [DTYPE_W-1:0] head_dtype = item[I_DTYPE_LSB+:DTYPE_W];
  wire [HD_W-1:0] head_hd = item[I_HD_LSB+:HD_W];
  wire [SMODE_W-1:0] head_smode = item[I_SMODE_LSB+:SMODE_W];
  wire head_rope = item[I_ROPE_BIT];
  wire head_logit = item[I_LOGIT_BIT];
  wire [BFMT_W-1:0] head_bfmt = item[I_BFMT_LSB+:BFMT_W];

  // PASS MODE
  reg [LAYOUT_W-1:0] layout_q;
  reg ring_scales_q;
  reg block_q;
  reg [SB_LOG2_W-1:0] sb_log2_q;
  reg [SB_MASK_W-1:0] sb_mask_q;  // tokens per scale beat minus one
  reg [CW_LOG2_W-1:0] cw_log2_q;
  reg rope_q;
  reg logit_q;
  reg [LAYOUT_W-1:0] head_layout;
  reg [SB_LOG2_W-1:0] head_sb_log2;

  always @(*) begin
    if (head_dtype == DTYPE_BF16) begin
      case (head_hd)
        HD_64:   head_layout = LAYOUT_SINGLE;
        HD_128:  head_layout = LAYOUT_PAIR;
        default: head_layout = LAYOUT_QUAD;
      endcase
    end else if (head_dtype == DTYPE_FP4) begin
      case (head_hd)
        HD_64:   head_layout = LAYOUT_FP4_QUARTER;
        HD_128:  head_layout = LAYOUT_FP4_HALF;
        default: head_layout = LAYOUT_FP4_SPLIT;
      endcase
    end else begin
      case (head_hd)
        HD_64:   head_layout = LAYOUT_HALF;
        HD_128:  head_layout = LAYOUT_SINGLE;
        default: head_layout = LAYOUT_DUAL;
      endcase
    end
  end

  // FP4 scales are d / 32 (MX) or d / 16 (NV) bytes a token, per-token scales four.
  always @(*) begin
    if (head_dtype == DTYPE_FP4) begin
      head_sb_log2 = {1'b0, head_hd} + ((head_bfmt == BFMT_NV) ? 3'd2 : 3'd1);
    end else begin
      head_sb_log2 = 3'd2;
    end
  end

  reg [CW_LOG2_W-1:0] head_cw_log2;
  always @(*) begin
    case (head_sb_log2)
      3'd1: head_cw_log2 = 2'd1;
      3'd2: head_cw_log2 = 2'd2;
      3'd3: head_cw_log2 = (head_layout == LAYOUT_FP4_SPLIT) ? 2'd2 : 2'd3;
      default: head_cw_log2 = 2'd3;
    endcase
  end

  // Cycles per key minus one. An FP4 key at d = 256 reads its one beat twice.
  reg [1:0] beats_m1;
  always @(*) begin
    case (layout_q)
      LAYOUT_DUAL, LAYOUT_PAIR, LAYOUT_FP4_SPLIT: beats_m1 = 2'd1;
      LAYOUT_QUAD: beats_m1 = 2'd3;
      default: beats_m1 = 2'd0;
    endcase
  end

  assign two_chunks = (layout_q == LAYOUT_DUAL) || (layout_q == LAYOUT_QUAD)
      || (layout_q == LAYOUT_FP4_SPLIT);
  assign rope_pass = rope_q;
  assign logit_pass = logit_q;

  // GATE STATE
  reg [2:0] credit_q;
  reg wait_release_q;
  reg page_active_q;
  reg [TOFF_W-1:0] token_q;
  reg [ROB_ADDR_W-1:0] rob_ptr_q;
  reg key_busy_q;
  reg [1:0] beat_q;
  reg [TAG_W-1:0] key_tag_q;
  reg [POS_W-1:0] key_pos_q;
  reg key_drop_q;
  reg [SWORD_W-1:0] key_kscale_q;
  reg [SWORD_W-1:0] key_vscale_q;

  // Current token in the page
  wire [TOFF_W-1:0] token = page_active_q ? token_q : head_tfirst;
  wire [ROB_ADDR_W-1:0] rob_ptr = (key_busy_q || page_active_q) ? rob_ptr_q : head_rob;
  wire [TOFF_W-1:0] token_index = token - head_tfirst;
  wire token_is_last = (token == head_tlast);
  wire head_data = item_valid && (head_kind == KIND_DATA);

  // RESIDENCY OF THE NEXT KEY
  wire [ROB_ADDR_W-1:0] rob_ptr_1 = rob_ptr + 9'd1;
  wire [ROB_ADDR_W-1:0] rob_ptr_2 = rob_ptr + 9'd2;
  wire [ROB_ADDR_W-1:0] rob_ptr_3 = rob_ptr + 9'd3;
  wire beat0_in = resident_k[rob_ptr] && resident_v[rob_ptr];
  wire beat1_in = resident_k[rob_ptr_1] && resident_v[rob_ptr_1];
  wire beat2_in = resident_k[rob_ptr_2] && resident_v[rob_ptr_2];
  wire beat3_in = resident_k[rob_ptr_3] && resident_v[rob_ptr_3];
  wire one_beat = (beats_m1 == 2'd0) || (layout_q == LAYOUT_FP4_SPLIT);
  wire key_resident = beat0_in && (one_beat || beat1_in)
      && (beats_m1 != 2'd3 || (beat2_in && beat3_in));
  wire scales_ready = !ring_scales_q || (skey_valid && sval_valid);

  // DECISIONS
  wire idle = !key_busy_q;
  // The release pulse opens the gate in its own cycle, one earlier than the wait flag.
  wire released = !wait_release_q || out_release;
  // A pass starts only with no V command in flight because it may change the V delay.
  // Its keys then take their own paths through hh_rope and hh_logit, and the datapath
  // is empty because the previous END waited for its release.
  wire start_go = idle && item_valid && (head_kind == KIND_START) && (credit_q != 3'd0)
      && released && !vline_busy;
  wire end_go = idle && item_valid && (head_kind == KIND_END);
  wire job_end_go = idle && item_valid && (head_kind == KIND_JOB_END) && released
      && !tag_busy[head_tag];
  wire key_go = idle && head_data && key_resident && scales_ready;
  wire marker_go = start_go || end_go || job_end_go;

  // Last beat of the key
  wire key_finish = (key_go && (beats_m1 == 2'd0)) || (key_busy_q && (beat_q == beats_m1));
  wire page_finish = key_go && token_is_last;

  // Item and scale pops
  assign item_pop = marker_go || page_finish;
  assign job_end_valid = job_end_go;
  assign job_end_tag = head_tag;

  wire [SB_MASK_W-1:0] token_in_beat = token[SB_MASK_W-1:0] & sb_mask_q;
  assign scale_pop = key_go && ring_scales_q && ((token_in_beat == sb_mask_q) || token_is_last);

  // BEAT OPERATION
  wire [1:0] beat = key_go ? 2'd0 : beat_q;
  reg [LOP_W-1:0] op;
  reg [CMD_PART_W-1:0] part;
  reg chunk;
  reg last;

  always @(*) begin
    op = LOP_SINGLE;
    part = {1'b0, token[0]};
    chunk = 1'b0;
    last = 1'b1;
    case (layout_q)
      LAYOUT_HALF: op = LOP_HALF;
      LAYOUT_FP4_QUARTER: begin
        op   = LOP_NIB_QUARTER;
        part = token[1:0];
      end
      LAYOUT_FP4_HALF: op = LOP_NIB_HALF;
      LAYOUT_FP4_SPLIT: begin
        op    = LOP_NIB_HALF;
        part  = {1'b0, beat[0]};
        chunk = beat[0];
        last  = beat[0];
      end
      LAYOUT_DUAL: begin
        chunk = beat[0];
        last  = beat[0];
      end
      LAYOUT_PAIR: begin
        op   = beat[0] ? LOP_PAIR : LOP_STORE;
        last = beat[0];
      end
      LAYOUT_QUAD: begin
        case (beat)
          2'd0: op = LOP_STORE;
          2'd1: op = LOP_HOLD;
          2'd2: op = LOP_FLUSH;
          default: op = LOP_PAIR;
        endcase
        chunk = (beat == 2'd3);
        last  = (beat == 2'd3);
      end
      default: op = LOP_SINGLE;
    endcase
  end

  // Beat release of keys that share a beat. The first read of an FP4 key at d = 256
  // keeps its beat for the second.
  reg first_advance;
  always @(*) begin
    case (layout_q)
      LAYOUT_HALF, LAYOUT_FP4_HALF: first_advance = token[0] || token_is_last;
      LAYOUT_FP4_QUARTER: first_advance = (token[1:0] == 2'd3) || token_is_last;
      LAYOUT_FP4_SPLIT: first_advance = 1'b0;
      default: first_advance = 1'b1;
    endcase
  end

  wire beat_go = key_go || key_busy_q;
  wire [TAG_W-1:0] beat_tag = key_go ? head_tag : key_tag_q;
  wire beat_drop = key_go ? abort_vec[head_tag] : key_drop_q;

  // SCALE WORDS
  // A token's scale bytes start at a multiple of their count in the ring beat. A
  // chunk takes all of them, or one half each for FP4 at d = 256.
  wire [M_BEAT_LOG2-1:0] scale_byte = {1'b0, token_in_beat} << sb_log2_q;
  // Bytes past the token's own unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SBEAT_W-1:0] kscale_shifted = skey_data >> {scale_byte, 3'd0};
  wire [SBEAT_W-1:0] vscale_shifted = sval_data >> {scale_byte, 3'd0};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TSCALE_W-1:0] token_kscales = kscale_shifted[TSCALE_W-1:0];
  wire [TSCALE_W-1:0] token_vscales = vscale_shifted[TSCALE_W-1:0];
  reg [SWORD_W-1:0] word_mask;

  always @(*) begin
    if (!ring_scales_q) begin
      word_mask = {SWORD_W{1'b0}};
    end else begin
      case (cw_log2_q)
        2'd1: word_mask = {{(SWORD_W - SWORD_QUARTER_W) {1'b0}}, {SWORD_QUARTER_W{1'b1}}};
        2'd2: word_mask = {{(SWORD_W - SWORD_HALF_W) {1'b0}}, {SWORD_HALF_W{1'b1}}};
        default: word_mask = {SWORD_W{1'b1}};
      endcase
    end
  end

  wire split_scales = (layout_q == LAYOUT_FP4_SPLIT);
  wire [SWORD_W-1:0] kscale_first = token_kscales[SWORD_W-1:0] & word_mask;
  wire [SWORD_W-1:0] vscale_first = token_vscales[SWORD_W-1:0] & word_mask;
  wire [SWORD_W-1:0] kscale_second = (cw_log2_q == 2'd2) ?
      {{(SWORD_W - SWORD_HALF_W) {1'b0}}, token_kscales[SWORD_HALF_W+:SWORD_HALF_W]} :
      token_kscales[SWORD_W+:SWORD_W];
  wire [SWORD_W-1:0] vscale_second = (cw_log2_q == 2'd2) ?
      {{(SWORD_W - SWORD_HALF_W) {1'b0}}, token_vscales[SWORD_HALF_W+:SWORD_HALF_W]} :
      token_vscales[SWORD_W+:SWORD_W];
  wire [SWORD_W-1:0] beat_kscale = key_go ? kscale_first : key_kscale_q;
  wire [SWORD_W-1:0] beat_vscale = key_go ? vscale_first : key_vscale_q;

  wire [POS_W-1:0] beat_pos = key_go ? head_kpos + {{(POS_W - TOFF_W) {1'b0}}, token_index} :
      key_pos_q;
  wire beat_advance = beat_go && (key_busy_q || first_advance);

  // CONTROL STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layout_q       <= LAYOUT_SINGLE;
      ring_scales_q  <= 1'b0;
      block_q        <= 1'b0;
      sb_log2_q      <= 3'd2;
      sb_mask_q      <= 4'd7;
      cw_log2_q      <= 2'd2;
      rope_q         <= 1'b0;
      logit_q        <= 1'b0;
      credit_q       <= 3'd0;
      wait_release_q <= 1'b0;
      page_active_q  <= 1'b0;
      token_q        <= {TOFF_W{1'b0}};
      rob_ptr_q      <= {ROB_ADDR_W{1'b0}};
      key_busy_q     <= 1'b0;
      beat_q         <= 2'd0;
      key_tag_q      <= {TAG_W{1'b0}};
      key_drop_q     <= 1'b0;
    end else begin
      if (start_go) begin
        layout_q      <= head_layout;
        ring_scales_q <= (head_dtype == DTYPE_FP4) || (head_smode == SMODE_TOKEN);
        block_q       <= (head_dtype == DTYPE_FP4);
        sb_log2_q     <= head_sb_log2;
        sb_mask_q     <= {SB_MASK_W{1'b1}} >> (head_sb_log2 - 3'd1);
        cw_log2_q     <= head_cw_log2;
        rope_q        <= head_rope;
        logit_q       <= head_logit;
      end
      case ({
        deq_q_loaded, start_go
      })
        2'b10:   credit_q <= credit_q + 1'b1;
        2'b01:   credit_q <= credit_q - 1'b1;
        default: credit_q <= credit_q;
      endcase
      if (end_go) begin
        wait_release_q <= 1'b1;
      end else if (out_release) begin
        wait_release_q <= 1'b0;
      end
      if (key_go) begin
        page_active_q <= !token_is_last;
        token_q <= token + 1'b1;
        key_tag_q <= head_tag;
        key_drop_q <= abort_vec[head_tag];
      end
      if (beat_advance) begin
        rob_ptr_q <= rob_ptr + 1'b1;
      end else if (key_go) begin
        rob_ptr_q <= rob_ptr;
      end
      if (key_finish) begin
        key_busy_q <= 1'b0;
        beat_q <= 2'd0;
      end else if (beat_go) begin
        key_busy_q <= 1'b1;
        beat_q <= beat + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (key_go) begin
      key_pos_q    <= beat_pos;
      key_kscale_q <= split_scales ? kscale_second : kscale_first;
      key_vscale_q <= split_scales ? vscale_second : vscale_first;
    end
  end

  // COMMAND REGISTER
  reg cmd_valid_q;
  reg [KIND_W-1:0] cmd_kind_q;
  reg [TAG_W-1:0] cmd_tag_q;
  reg cmd_read_q;
  reg cmd_clear_q;
  reg [POS_W-1:0] cmd_pos_q;
  reg [ROB_ADDR_W-1:0] cmd_addr_q;
  reg [LOP_W-1:0] cmd_op_q;
  reg [CMD_PART_W-1:0] cmd_part_q;
  reg cmd_chunk_q;
  reg cmd_last_q;
  reg cmd_block_q;
  reg [SWORD_W-1:0] cmd_kscale_q;
  reg [SWORD_W-1:0] cmd_vscale_q;

  // A dropped key is sent as a command with no read because it must still clear its beats.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_valid_q <= 1'b0;
      cmd_kind_q  <= KIND_DATA;
      cmd_tag_q   <= {TAG_W{1'b0}};
      cmd_read_q  <= 1'b0;
      cmd_clear_q <= 1'b0;
    end else begin
      cmd_valid_q <= marker_go || (beat_go && !beat_drop);
      cmd_kind_q  <= marker_go ? head_kind : KIND_DATA;
      cmd_tag_q   <= marker_go ? head_tag : beat_tag;
      cmd_read_q  <= beat_go && !beat_drop;
      cmd_clear_q <= beat_advance;
    end
  end

  always @(posedge clk) begin
    cmd_pos_q    <= beat_pos;
    cmd_addr_q   <= rob_ptr;
    cmd_op_q     <= op;
    cmd_part_q   <= part;
    cmd_chunk_q  <= chunk;
    cmd_last_q   <= last;
    cmd_block_q  <= block_q;
    cmd_kscale_q <= beat_kscale;
    cmd_vscale_q <= beat_vscale;
  end

  assign cmd_valid  = cmd_valid_q;
  assign cmd_kind   = cmd_kind_q;
  assign cmd_tag    = cmd_tag_q;
  assign cmd_pos    = cmd_pos_q;
  assign cmd_read   = cmd_read_q;
  assign cmd_addr   = cmd_addr_q;
  assign cmd_clear  = cmd_clear_q;
  assign cmd_op     = cmd_op_q;
  assign cmd_part   = cmd_part_q;
  assign cmd_chunk  = cmd_chunk_q;
  assign cmd_last   = cmd_last_q;
  assign cmd_block  = cmd_block_q;
  assign cmd_kscale = cmd_kscale_q;
  assign cmd_vscale = cmd_vscale_q;

endmodule
