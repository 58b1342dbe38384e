// Query load and cache element decode.
module hh_deq #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,
    cmd_abort,
    seq_deq_rec_valid,
    deq_rec_pop,
    seq_deq_rec,
    deq_m_arvalid,
    mp_deq_arready,
    deq_m_araddr,
    deq_m_arlen,
    mp_deq_rvalid,
    mp_deq_rdata,
    mp_deq_rresp,
    mp_deq_rlast,
    deq_q_we,
    deq_q_bank,
    deq_q_row,
    deq_q_beat,
    deq_q_data,
    deq_q_nonfinite,
    deq_q_loaded,
    score_bank_free,
    deq_tree_we,
    deq_tree_bank,
    deq_tree_bitmap,
    deq_tree_lo,
    deq_rope_cfg_we,
    deq_rope_cfg_bank,
    deq_rope_cfg_mode,
    deq_rope_cfg_dim,
    deq_rope_cfg_hd,
    deq_rope_cfg_kfirst,
    deq_rope_cfg_tree,
    deq_rope_cfg_prefix,
    deq_rope_cfg_tsize,
    deq_rope_cfg_alibi,
    deq_rope_f_we,
    deq_rope_f_bank,
    deq_rope_f_beat,
    deq_rope_f_data,
    deq_rope_map_we,
    deq_rope_map_bank,
    deq_rope_map_beat,
    deq_rope_map_data,
    deq_logit_cfg_we,
    deq_logit_cfg_bank,
    deq_logit_cfg_softcap,
    deq_logit_cfg_alibi,
    deq_logit_cap_we,
    deq_logit_cap_bank,
    deq_logit_cap,
    deq_logit_slope_we,
    deq_logit_slope_bank,
    deq_logit_slope,
    deq_logit_qpos_we,
    deq_logit_qpos_bank,
    deq_logit_qpos,
    logit_bank_free,
    kvf_k_valid,
    kvf_k_kind,
    kvf_k_tag,
    kvf_k_pos,
    kvf_k_chunk,
    kvf_k_last,
    kvf_k_data,
    kvf_k_scale,
    kvf_k_bscale,
    kvf_v_valid,
    kvf_v_chunk,
    kvf_v_data,
    kvf_v_scale,
    kvf_v_bscale,
    deq_k_valid,
    deq_k_kind,
    deq_k_tag,
    deq_k_pos,
    deq_k_chunk,
    deq_k_last,
    deq_k_elem,
    deq_k_scale,
    deq_k_nonfinite,
    deq_v_valid,
    deq_v_chunk,
    deq_v_elem,
    deq_v_scale,
    deq_v_nonfinite,
    deq_fault_valid,
    deq_fault_tag,
    deq_fault_code
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;

  // PASS RECORDS
  input seq_deq_rec_valid;
  output deq_rec_pop;
  input [REC_W-1:0] seq_deq_rec;

  // M PORT
  output deq_m_arvalid;
  input mp_deq_arready;
  output [ADDR_W-1:0] deq_m_araddr;
  output [AXI_LEN_W-1:0] deq_m_arlen;
  input mp_deq_rvalid;
  input [M_DATA_W-1:0] mp_deq_rdata;
  input [1:0] mp_deq_rresp;
  input mp_deq_rlast;

  // QUERY LOAD
  output deq_q_we;
  output deq_q_bank;
  output [ROW_W-1:0] deq_q_row;
  output [QBEAT_W-1:0] deq_q_beat;
  output [M_DATA_W-1:0] deq_q_data;
  output deq_q_nonfinite;
  output deq_q_loaded;
  input score_bank_free;

  // TREE-MASK LOAD
  output [NUM_ROWS-1:0] deq_tree_we;
  output deq_tree_bank;
  output [NUM_ROWS*MASK_WORD_W-1:0] deq_tree_bitmap;
  output [NUM_ROWS*POS_W-1:0] deq_tree_lo;

  // ROTATION BANK WRITES
  output deq_rope_cfg_we;
  output deq_rope_cfg_bank;
  output [RMODE_W-1:0] deq_rope_cfg_mode;
  output [RDIM_W-1:0] deq_rope_cfg_dim;
  output [HD_W-1:0] deq_rope_cfg_hd;
  output [POS_W-1:0] deq_rope_cfg_kfirst;
  output deq_rope_cfg_tree;
  output [POS_W-1:0] deq_rope_cfg_prefix;
  output [TSIZE_W-1:0] deq_rope_cfg_tsize;
  output deq_rope_cfg_alibi;
  output deq_rope_f_we;
  output deq_rope_f_bank;
  output [ROPE_FBEAT_W-1:0] deq_rope_f_beat;
  output [M_DATA_W-1:0] deq_rope_f_data;
  output deq_rope_map_we;
  output deq_rope_map_bank;
  output [ROPE_MBEAT_W-1:0] deq_rope_map_beat;
  output [M_DATA_W-1:0] deq_rope_map_data;

  // LOGIT BANK WRITES
  output deq_logit_cfg_we;
  output deq_logit_cfg_bank;
  output deq_logit_cfg_softcap;
  output deq_logit_cfg_alibi;
  output deq_logit_cap_we;
  output deq_logit_cap_bank;
  output [FP32_W-1:0] deq_logit_cap;
  output [NUM_ROWS-1:0] deq_logit_slope_we;
  output deq_logit_slope_bank;
  output [NUM_ROWS*FP32_W-1:0] deq_logit_slope;
  output [NUM_ROWS-1:0] deq_logit_qpos_we;
  output deq_logit_qpos_bank;
  output [NUM_ROWS*POS_W-1:0] deq_logit_qpos;
  input logit_bank_free;

  // KEYS AND VALUES IN
  input kvf_k_valid;
  input [KIND_W-1:0] kvf_k_kind;
  input [TAG_W-1:0] kvf_k_tag;
  input [POS_W-1:0] kvf_k_pos;
  input kvf_k_chunk;
  input kvf_k_last;
  input [DOT_WIDTH*16-1:0] kvf_k_data;
  input [FP32_W-1:0] kvf_k_scale;
  input [BSCALE_W-1:0] kvf_k_bscale;
  input kvf_v_valid;
  input kvf_v_chunk;
  input [DOT_WIDTH*16-1:0] kvf_v_data;
  input [FP32_W-1:0] kvf_v_scale;
  input [BSCALE_W-1:0] kvf_v_bscale;

  // DECODED KEYS AND VALUES OUT
  output deq_k_valid;
  output [KIND_W-1:0] deq_k_kind;
  output [TAG_W-1:0] deq_k_tag;
  output [POS_W-1:0] deq_k_pos;
  output deq_k_chunk;
  output deq_k_last;
  output [DOT_WIDTH*DEC_W-1:0] deq_k_elem;
  output [FP32_W-1:0] deq_k_scale;
  output deq_k_nonfinite;
  output deq_v_valid;
  output deq_v_chunk;
  output [DOT_WIDTH*DEC_W-1:0] deq_v_elem;
  output [FP32_W-1:0] deq_v_scale;
  output deq_v_nonfinite;

  // FAULTS
  output deq_fault_valid;
  output [TAG_W-1:0] deq_fault_tag;
  output [CODE_W-1:0] deq_fault_code;

  // PASS PARAMETER RECORD
  localparam PP_TAG_LSB = 0;
  localparam PP_DTYPE_LSB = PP_TAG_LSB + TAG_W;
  localparam PP_SMODE_LSB = PP_DTYPE_LSB + DTYPE_W;
  localparam PP_SMSCALE_LSB = PP_SMODE_LSB + SMODE_W;
  localparam PP_KSCALE_LSB = PP_SMSCALE_LSB + FP32_W;
  localparam PP_VSCALE_LSB = PP_KSCALE_LSB + FP32_W;
  localparam PP_BFMT_LSB = PP_VSCALE_LSB + FP32_W;
  localparam PP_HD_LSB = PP_BFMT_LSB + BFMT_W;
  localparam PP_W = PP_HD_LSB + HD_W;
  // One pass per query bank
  localparam PP_DEPTH = 2;

  // QUERY LOADER OUTPUTS
  wire [TAG_W-1:0] deq_ld_tag;
  wire [DTYPE_W-1:0] deq_ld_dtype;
  wire [SMODE_W-1:0] deq_ld_smode;
  wire [FP32_W-1:0] deq_ld_smscale;
  wire [FP32_W-1:0] deq_ld_kscale;
  wire [FP32_W-1:0] deq_ld_vscale;
  wire [BFMT_W-1:0] deq_ld_bfmt;
  wire [HD_W-1:0] deq_ld_hd;

  // PASS PARAMETER FIFO
  wire [PP_W-1:0] deq_pp_out;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire deq_pp_in_ready;
  wire deq_pp_valid;
  wire [$clog2(PP_DEPTH+1)-1:0] deq_pp_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire deq_k_start = kvf_k_valid && (kvf_k_kind == KIND_START);

  // CURRENT PASS
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  reg [TAG_W-1:0] deq_cur_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DTYPE_W-1:0] deq_cur_dtype_q;
  reg [SMODE_W-1:0] deq_cur_smode_q;
  reg [FP32_W-1:0] deq_cur_smscale_q;
  reg [FP32_W-1:0] deq_cur_kscale_q;
  reg [FP32_W-1:0] deq_cur_vscale_q;
  reg [BFMT_W-1:0] deq_cur_bfmt_q;
  reg [HD_W-1:0] deq_cur_hd_q;

  // K PIPELINE
  reg deq_k_valid_s1;
  reg [KIND_W-1:0] deq_k_kind_s1;
  reg [TAG_W-1:0] deq_k_tag_s1;
  reg [POS_W-1:0] deq_k_pos_s1;
  reg deq_k_chunk_s1;
  reg deq_k_last_s1;
  reg [FP32_W-1:0] deq_k_smscale_s1;
  reg [FP32_W-1:0] deq_k_kscale_s1;
  reg deq_k_valid_s2;
  reg [KIND_W-1:0] deq_k_kind_s2;
  reg [TAG_W-1:0] deq_k_tag_s2;
  reg [POS_W-1:0] deq_k_pos_s2;
  reg deq_k_chunk_s2;
  reg deq_k_last_s2;
  reg deq_k_scale_nonfinite_s2;
  reg deq_k_valid_s3;
  reg [KIND_W-1:0] deq_k_kind_s3;
  reg [TAG_W-1:0] deq_k_tag_s3;
  reg [POS_W-1:0] deq_k_pos_s3;
  reg deq_k_chunk_s3;
  reg deq_k_last_s3;
  reg deq_k_scale_nonfinite_s3;

  // V PIPELINE
  reg deq_v_valid_s1;
  reg deq_v_chunk_s1;
  reg [FP32_W-1:0] deq_v_scale_s1;
  reg deq_v_valid_s2;
  reg deq_v_chunk_s2;
  reg [FP32_W-1:0] deq_v_scale_s2;
  reg deq_v_scale_nonfinite_s2;
  reg deq_v_valid_s3;
  reg deq_v_chunk_s3;
  reg [FP32_W-1:0] deq_v_scale_s3;
  reg deq_v_scale_nonfinite_s3;

  // LOADER TO TREE AND LOGIT SLOTS
  wire deq_pop_slot;
  wire deq_pop_reads;
  wire [M_BEAT_LOG2-3:0] deq_pop_word;
  wire deq_rsp_ok;
  wire deq_rsp_mask;
  wire deq_rsp_cap;
  wire deq_rsp_slope;
  wire deq_rsp_slot;
  wire deq_rsp_bank;
  wire [ROPE_MBEAT_W-1:0] deq_rsp_beat;
  wire deq_tree_done;
  wire deq_tree_done_slot;
  wire [NUM_ROWS-1:0] deq_depth_we;
  wire deq_depth_slot;
  wire [NUM_ROWS*(TSIZE_W-1)-1:0] deq_depth;
  wire deq_done;
  wire deq_done_slot;
  wire deq_done_bank;
  wire [1:0] deq_logit_idle;

  // QUERY AND SCALE-TABLE LOAD
  hh_deq_qload #(
      .NUM_ROWS(NUM_ROWS)
  ) u_qload (
      .clk                (clk),
      .rst_n              (rst_n),
      .cmd_abort          (cmd_abort),
      .seq_deq_rec_valid  (seq_deq_rec_valid),
      .deq_rec_pop        (deq_rec_pop),
      .seq_deq_rec        (seq_deq_rec),
      .deq_m_arvalid      (deq_m_arvalid),
      .mp_deq_arready     (mp_deq_arready),
      .deq_m_araddr       (deq_m_araddr),
      .deq_m_arlen        (deq_m_arlen),
      .mp_deq_rvalid      (mp_deq_rvalid),
      .mp_deq_rdata       (mp_deq_rdata),
      .mp_deq_rresp       (mp_deq_rresp),
      .mp_deq_rlast       (mp_deq_rlast),
      .deq_q_we           (deq_q_we),
      .deq_q_bank         (deq_q_bank),
      .deq_q_row          (deq_q_row),
      .deq_q_beat         (deq_q_beat),
      .deq_q_data         (deq_q_data),
      .deq_q_nonfinite    (deq_q_nonfinite),
      .deq_q_loaded       (deq_q_loaded),
      .score_bank_free    (score_bank_free),
      .deq_rope_cfg_we    (deq_rope_cfg_we),
      .deq_rope_cfg_bank  (deq_rope_cfg_bank),
      .deq_rope_cfg_mode  (deq_rope_cfg_mode),
      .deq_rope_cfg_dim   (deq_rope_cfg_dim),
      .deq_rope_cfg_hd    (deq_rope_cfg_hd),
      .deq_rope_cfg_kfirst(deq_rope_cfg_kfirst),
      .deq_rope_cfg_tree  (deq_rope_cfg_tree),
      .deq_rope_cfg_prefix(deq_rope_cfg_prefix),
      .deq_rope_cfg_tsize (deq_rope_cfg_tsize),
      .deq_rope_cfg_alibi (deq_rope_cfg_alibi),
      .deq_rope_f_we      (deq_rope_f_we),
      .deq_rope_f_bank    (deq_rope_f_bank),
      .deq_rope_f_beat    (deq_rope_f_beat),
      .deq_rope_f_data    (deq_rope_f_data),
      .deq_rope_map_we    (deq_rope_map_we),
      .deq_rope_map_bank  (deq_rope_map_bank),
      .deq_rope_map_beat  (deq_rope_map_beat),
      .deq_rope_map_data  (deq_rope_map_data),
      .deq_pop_slot       (deq_pop_slot),
      .deq_pop_reads      (deq_pop_reads),
      .deq_pop_word       (deq_pop_word),
      .deq_rsp_ok         (deq_rsp_ok),
      .deq_rsp_mask       (deq_rsp_mask),
      .deq_rsp_cap        (deq_rsp_cap),
      .deq_rsp_slope      (deq_rsp_slope),
      .deq_rsp_slot       (deq_rsp_slot),
      .deq_rsp_bank       (deq_rsp_bank),
      .deq_rsp_beat       (deq_rsp_beat),
      .deq_tree_done      (deq_tree_done),
      .deq_tree_done_slot (deq_tree_done_slot),
      .deq_done           (deq_done),
      .deq_done_slot      (deq_done_slot),
      .deq_done_bank      (deq_done_bank),
      .deq_logit_idle     (deq_logit_idle),
      .deq_ld_tag         (deq_ld_tag),
      .deq_ld_dtype       (deq_ld_dtype),
      .deq_ld_smode       (deq_ld_smode),
      .deq_ld_smscale     (deq_ld_smscale),
      .deq_ld_kscale      (deq_ld_kscale),
      .deq_ld_vscale      (deq_ld_vscale),
      .deq_ld_bfmt        (deq_ld_bfmt),
      .deq_ld_hd          (deq_ld_hd),
      .deq_fault_valid    (deq_fault_valid),
      .deq_fault_tag      (deq_fault_tag),
      .deq_fault_code     (deq_fault_code)
  );

  // TREE-MASK BITMAPS
  hh_deq_tree #(
      .NUM_ROWS(NUM_ROWS)
  ) u_tree (
      .clk              (clk),
      .rst_n            (rst_n),
      .tree_capture     (deq_rec_pop),
      .tree_capture_slot(deq_pop_slot),
      .seq_deq_rec      (seq_deq_rec),
      .tree_beat_valid  (mp_deq_rvalid && deq_rsp_mask),
      .tree_beat_keep   (deq_rsp_ok),
      .tree_beat_last   (mp_deq_rlast),
      .tree_beat_slot   (deq_rsp_slot),
      .tree_beat_bank   (deq_rsp_bank),
      .tree_beat_index  (deq_rsp_beat),
      .tree_beat_data   (mp_deq_rdata),
      .tree_done        (deq_tree_done),
      .tree_done_slot   (deq_tree_done_slot),
      .tree_depth_we    (deq_depth_we),
      .tree_depth_slot  (deq_depth_slot),
      .tree_depth       (deq_depth),
      .deq_tree_we      (deq_tree_we),
      .deq_tree_bank    (deq_tree_bank),
      .deq_tree_bitmap  (deq_tree_bitmap),
      .deq_tree_lo      (deq_tree_lo)
  );

  // LOGIT RECORDS
  hh_deq_logit #(
      .NUM_ROWS(NUM_ROWS)
  ) u_logit (
      .clk                  (clk),
      .rst_n                (rst_n),
      .logit_capture        (deq_rec_pop),
      .logit_capture_slot   (deq_pop_slot),
      .logit_capture_loads  (deq_pop_reads),
      .logit_first_word     (deq_pop_word),
      .seq_deq_rec          (seq_deq_rec),
      .logit_cap_valid      (mp_deq_rvalid && deq_rsp_ok && deq_rsp_cap),
      .logit_slope_valid    (mp_deq_rvalid && deq_rsp_ok && deq_rsp_slope),
      .logit_beat_slot      (deq_rsp_slot),
      .logit_beat_index     (deq_rsp_beat[0]),
      .logit_beat_data      (mp_deq_rdata),
      .logit_depth_we       (deq_depth_we),
      .logit_depth_slot     (deq_depth_slot),
      .logit_depth          (deq_depth),
      .logit_write          (deq_done),
      .logit_write_slot     (deq_done_slot),
      .logit_write_bank     (deq_done_bank),
      .logit_bank_free      (logit_bank_free),
      .logit_bank_idle      (deq_logit_idle),
      .deq_logit_cfg_we     (deq_logit_cfg_we),
      .deq_logit_cfg_bank   (deq_logit_cfg_bank),
      .deq_logit_cfg_softcap(deq_logit_cfg_softcap),
      .deq_logit_cfg_alibi  (deq_logit_cfg_alibi),
      .deq_logit_cap_we     (deq_logit_cap_we),
      .deq_logit_cap_bank   (deq_logit_cap_bank),
      .deq_logit_cap        (deq_logit_cap),
      .deq_logit_slope_we   (deq_logit_slope_we),
      .deq_logit_slope_bank (deq_logit_slope_bank),
      .deq_logit_slope      (deq_logit_slope),
      .deq_logit_qpos_we    (deq_logit_qpos_we),
      .deq_logit_qpos_bank  (deq_logit_qpos_bank),
      .deq_logit_qpos       (deq_logit_qpos)
  );

  // PASS PARAMETERS IN START ORDER
  hh_fifo #(
      .WIDTH(PP_W),
      .DEPTH(PP_DEPTH)
  ) u_pass_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(deq_q_loaded),
      .in_ready(deq_pp_in_ready),
      .in_data({
        deq_ld_hd,
        deq_ld_bfmt,
        deq_ld_vscale,
        deq_ld_kscale,
        deq_ld_smscale,
        deq_ld_smode,
        deq_ld_dtype,
        deq_ld_tag
      }),
      .out_valid(deq_pp_valid),
      .out_ready(deq_k_start),
      .out_data(deq_pp_out),
      .count(deq_pp_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_cur_tag_q     <= {TAG_W{1'b0}};
      deq_cur_dtype_q   <= DTYPE_BF16;
      deq_cur_smode_q   <= SMODE_NONE;
      deq_cur_smscale_q <= FP32_ONE;
      deq_cur_kscale_q  <= FP32_ONE;
      deq_cur_vscale_q  <= FP32_ONE;
      deq_cur_bfmt_q    <= BFMT_MX;
      deq_cur_hd_q      <= HD_64;
    end else if (deq_k_start) begin
      deq_cur_tag_q     <= deq_pp_out[PP_TAG_LSB+:TAG_W];
      deq_cur_dtype_q   <= deq_pp_out[PP_DTYPE_LSB+:DTYPE_W];
      deq_cur_smode_q   <= deq_pp_out[PP_SMODE_LSB+:SMODE_W];
      deq_cur_smscale_q <= deq_pp_out[PP_SMSCALE_LSB+:FP32_W];
      deq_cur_kscale_q  <= deq_pp_out[PP_KSCALE_LSB+:FP32_W];
      deq_cur_vscale_q  <= deq_pp_out[PP_VSCALE_LSB+:FP32_W];
      deq_cur_bfmt_q    <= deq_pp_out[PP_BFMT_LSB+:BFMT_W];
      deq_cur_hd_q      <= deq_pp_out[PP_HD_LSB+:HD_W];
    end
  end

  // SCALE OPERANDS
  reg [FP32_W-1:0] deq_k_scale_sel;
  reg [FP32_W-1:0] deq_v_scale_sel;
  always @(*) begin
    case (deq_cur_smode_q)
      SMODE_HEAD: begin
        deq_k_scale_sel = deq_cur_kscale_q;
        deq_v_scale_sel = deq_cur_vscale_q;
      end
      SMODE_TOKEN: begin
        deq_k_scale_sel = kvf_k_scale;
        deq_v_scale_sel = kvf_v_scale;
      end
      default: begin
        deq_k_scale_sel = FP32_ONE;
        deq_v_scale_sel = FP32_ONE;
      end
    endcase
  end

  // K STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_k_valid_s1 <= 1'b0;
      deq_k_kind_s1  <= KIND_DATA;
    end else begin
      deq_k_valid_s1 <= kvf_k_valid;
      deq_k_kind_s1  <= kvf_k_kind;
    end
  end

  always @(posedge clk) begin
    deq_k_tag_s1     <= kvf_k_tag;
    deq_k_pos_s1     <= kvf_k_pos;
    deq_k_chunk_s1   <= kvf_k_chunk;
    deq_k_last_s1    <= kvf_k_last;
    deq_k_smscale_s1 <= deq_cur_smscale_q;
    deq_k_kscale_s1  <= deq_k_scale_sel;
  end

  // V STAGE 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_v_valid_s1 <= 1'b0;
    end else begin
      deq_v_valid_s1 <= kvf_v_valid;
    end
  end

  always @(posedge clk) begin
    deq_v_chunk_s1 <= kvf_v_chunk;
    deq_v_scale_s1 <= deq_v_scale_sel;
  end

  // ELEMENT DECODE
  wire deq_narrow = (deq_cur_hd_q == HD_64);
  wire [DOT_WIDTH*DEC_W-1:0] deq_k_elem_s3;
  wire deq_k_elem_nonfinite_s3;
  wire [DOT_WIDTH*DEC_W-1:0] deq_v_elem_s3;
  wire deq_v_elem_nonfinite_s3;

  hh_deq_chunk #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_k_chunk (
      .clk      (clk),
      .dtype    (deq_cur_dtype_q),
      .bfmt     (deq_cur_bfmt_q),
      .narrow   (deq_narrow),
      .data     (kvf_k_data),
      .bscale   (kvf_k_bscale),
      .elem     (deq_k_elem_s3),
      .nonfinite(deq_k_elem_nonfinite_s3)
  );

  hh_deq_chunk #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_v_chunk (
      .clk      (clk),
      .dtype    (deq_cur_dtype_q),
      .bfmt     (deq_cur_bfmt_q),
      .narrow   (deq_narrow),
      .data     (kvf_v_data),
      .bscale   (kvf_v_bscale),
      .elem     (deq_v_elem_s3),
      .nonfinite(deq_v_elem_nonfinite_s3)
  );

  // SCALE FLAGS
  // A non-finite softmax scale flags the rows in hh_score rather than the keys.
  wire deq_k_scale_nonfinite_s1 = &deq_k_kscale_s1[30:23];
  wire deq_v_scale_nonfinite_s1 = &deq_v_scale_s1[30:23];

  // K STAGES 2 AND 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_k_valid_s2 <= 1'b0;
      deq_k_kind_s2  <= KIND_DATA;
      deq_k_valid_s3 <= 1'b0;
      deq_k_kind_s3  <= KIND_DATA;
    end else begin
      deq_k_valid_s2 <= deq_k_valid_s1;
      deq_k_kind_s2  <= deq_k_kind_s1;
      deq_k_valid_s3 <= deq_k_valid_s2;
      deq_k_kind_s3  <= deq_k_kind_s2;
    end
  end

  always @(posedge clk) begin
    deq_k_tag_s2             <= deq_k_tag_s1;
    deq_k_pos_s2             <= deq_k_pos_s1;
    deq_k_chunk_s2           <= deq_k_chunk_s1;
    deq_k_last_s2            <= deq_k_last_s1;
    deq_k_scale_nonfinite_s2 <= deq_k_scale_nonfinite_s1;
    deq_k_tag_s3             <= deq_k_tag_s2;
    deq_k_pos_s3             <= deq_k_pos_s2;
    deq_k_chunk_s3           <= deq_k_chunk_s2;
    deq_k_last_s3            <= deq_k_last_s2;
    deq_k_scale_nonfinite_s3 <= deq_k_scale_nonfinite_s2;
  end

  // V STAGES 2 AND 3
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_v_valid_s2 <= 1'b0;
      deq_v_valid_s3 <= 1'b0;
    end else begin
      deq_v_valid_s2 <= deq_v_valid_s1;
      deq_v_valid_s3 <= deq_v_valid_s2;
    end
  end

  always @(posedge clk) begin
    deq_v_chunk_s2           <= deq_v_chunk_s1;
    deq_v_scale_s2           <= deq_v_scale_s1;
    deq_v_scale_nonfinite_s2 <= deq_v_scale_nonfinite_s1;
    deq_v_chunk_s3           <= deq_v_chunk_s2;
    deq_v_scale_s3           <= deq_v_scale_s2;
    deq_v_scale_nonfinite_s3 <= deq_v_scale_nonfinite_s2;
  end

  // SCORE SCALE
  hh_fp32_mul u_score_scale (
      .clk(clk),
      .a  (deq_k_smscale_s1),
      .b  (deq_k_kscale_s1),
      .p  (deq_k_scale)
  );

  // OUTPUTS
  assign deq_k_valid     = deq_k_valid_s3;
  assign deq_k_kind      = deq_k_kind_s3;
  assign deq_k_tag       = deq_k_tag_s3;
  assign deq_k_pos       = deq_k_pos_s3;
  assign deq_k_chunk     = deq_k_chunk_s3;
  assign deq_k_last      = deq_k_last_s3;
  assign deq_k_elem      = deq_k_elem_s3;
  assign deq_k_nonfinite = deq_k_elem_nonfinite_s3 || deq_k_scale_nonfinite_s3;

  assign deq_v_valid     = deq_v_valid_s3;
  assign deq_v_chunk     = deq_v_chunk_s3;
  assign deq_v_elem      = deq_v_elem_s3;
  assign deq_v_scale     = deq_v_scale_s3;
  assign deq_v_nonfinite = deq_v_elem_nonfinite_s3 || deq_v_scale_nonfinite_s3;

endmodule
