// Query and scale-table loader.
module hh_deq_qload #(
    parameter NUM_ROWS = 8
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
    deq_pop_slot,
    deq_pop_reads,
    deq_pop_word,
    deq_rsp_ok,
    deq_rsp_mask,
    deq_rsp_cap,
    deq_rsp_slope,
    deq_rsp_slot,
    deq_rsp_bank,
    deq_rsp_beat,
    deq_tree_done,
    deq_tree_done_slot,
    deq_done,
    deq_done_slot,
    deq_done_bank,
    deq_logit_idle,
    deq_ld_tag,
    deq_ld_dtype,
    deq_ld_smode,
    deq_ld_smscale,
    deq_ld_kscale,
    deq_ld_vscale,
    deq_ld_bfmt,
    deq_ld_hd,
    deq_fault_valid,
    deq_fault_tag,
    deq_fault_code
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_stream.vh"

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

  // QUERY BANK WRITES
  output deq_q_we;
  output deq_q_bank;
  output [ROW_W-1:0] deq_q_row;
  output [QBEAT_W-1:0] deq_q_beat;
  output [M_DATA_W-1:0] deq_q_data;
  output deq_q_nonfinite;
  output deq_q_loaded;
  input score_bank_free;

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

  // RECORD POP, FOR THE TREE AND LOGIT SLOTS
  output deq_pop_slot;
  output deq_pop_reads;  // the pass reads its queries
  output [M_BEAT_LOG2-3:0] deq_pop_word;  // FP32 word of slope q0 in its beat

  // RESPONSE BEAT, WITH mp_deq_rvalid
  output deq_rsp_ok;  // response good and job not aborted
  output deq_rsp_mask;
  output deq_rsp_cap;
  output deq_rsp_slope;
  output deq_rsp_slot;
  output deq_rsp_bank;
  output [ROPE_MBEAT_W-1:0] deq_rsp_beat;  // beat within the burst

  // BITMAP BURST DONE, WITH ITS ROWS WRITTEN
  input deq_tree_done;
  input deq_tree_done_slot;

  // PASS COMPLETE, AND FREE LOGIT BANKS
  output deq_done;
  output deq_done_slot;
  output deq_done_bank;
  input [1:0] deq_logit_idle;

  // PASS PARAMETERS, VALID WITH deq_q_loaded
  output [TAG_W-1:0] deq_ld_tag;
  output [DTYPE_W-1:0] deq_ld_dtype;
  output [SMODE_W-1:0] deq_ld_smode;
  output [FP32_W-1:0] deq_ld_smscale;
  output [FP32_W-1:0] deq_ld_kscale;
  output [FP32_W-1:0] deq_ld_vscale;
  output [BFMT_W-1:0] deq_ld_bfmt;
  output [HD_W-1:0] deq_ld_hd;

  // FAULTS
  output deq_fault_valid;
  output [TAG_W-1:0] deq_fault_tag;
  output [CODE_W-1:0] deq_fault_code;

  // LOCAL SIZES
  localparam BURST_DEPTH = 16;
  localparam BURST_CNT_W = 5;
  localparam ROWCNT_W = ROW_W + 1;
  localparam SEL_W = 2;  // scale pair within a 32-byte beat
  localparam MLEN_W = R_MLEN_W;  // bitmap burst of 1 to 16 beats
  localparam FLEN_W = ROPE_FBEAT_W;  // frequency burst of 2 to 32 beats
  localparam BEAT_W = ROPE_FBEAT_W;  // beat within any burst
  localparam Q0_W = KVH_W + GROUP_W;  // first query head of a pass, 0 to 504
  localparam LANE_W = M_BEAT_LOG2 - 2;  // FP32 word within a beat
  localparam [GROUP_W-1:0] SLOPES_PER_BEAT = 1 << LANE_W;
  localparam LADDR_LSB = R_LADDR_LSB + LOGIT_REC_LOG2;  // logit records are 4 KB aligned
  localparam BURST_W = 1 + 1 + 1 + 1 + 1 + 1 + SEL_W + ROW_W;
  localparam BF_ROW_LSB = 0;
  localparam BF_SEL_LSB = BF_ROW_LSB + ROW_W;
  localparam BF_SCALE_BIT = BF_SEL_LSB + SEL_W;
  localparam BF_MASK_BIT = BF_SCALE_BIT + 1;
  localparam BF_FREQ_BIT = BF_MASK_BIT + 1;
  localparam BF_CAP_BIT = BF_FREQ_BIT + 1;
  localparam BF_SLOPE_BIT = BF_CAP_BIT + 1;
  localparam BF_SLOT_BIT = BF_SLOPE_BIT + 1;
  localparam integer LAST_ROW = NUM_ROWS - 1;
  localparam BF16_PER_BEAT = M_DATA_W / BF16_W;

  // ISSUE STATES
  localparam ST_IDLE = 1'b0;
  localparam ST_ISSUE = 1'b1;

  // RECORD FIELDS
  wire [TAG_W-1:0] rec_tag = seq_deq_rec[R_TAG_LSB+:TAG_W];
  wire [JOB_TYPE_W-1:0] rec_type = seq_deq_rec[R_TYPE_LSB+:JOB_TYPE_W];
  wire [DTYPE_W-1:0] rec_dtype = seq_deq_rec[R_DTYPE_LSB+:DTYPE_W];
  wire [SMODE_W-1:0] rec_smode = seq_deq_rec[R_SMODE_LSB+:SMODE_W];
  wire [HD_W-1:0] rec_hd = seq_deq_rec[R_HD_LSB+:HD_W];
  wire [BFMT_W-1:0] rec_bfmt = seq_deq_rec[R_BFMT_LSB+:BFMT_W];
  wire rec_empty = seq_deq_rec[R_EMPTY_BIT];
  wire [NUM_ROWS-1:0] rec_rows = seq_deq_rec[R_ROWS_LSB+:NUM_ROWS];
  wire [FP32_W-1:0] rec_smscale = seq_deq_rec[R_SMSCALE_LSB+:FP32_W];
  wire [ADDR_W-1:0] rec_qaddr = seq_deq_rec[R_QADDR_LSB+:ADDR_W];
  wire [ADDR_W-1:3] rec_aux = seq_deq_rec[R_AUX_LSB+3+:ADDR_W-3];
  wire rec_tree = seq_deq_rec[R_TREE_BIT];
  wire [ADDR_W-1:5] rec_maddr = seq_deq_rec[R_MADDR_LSB+5+:ADDR_W-5];
  wire [MLEN_W-1:0] rec_mlen = seq_deq_rec[R_MLEN_LSB+:R_MLEN_W];
  wire [POS_W-1:0] rec_kfirst = seq_deq_rec[R_KFIRST_LSB+:POS_W];
  wire [TSIZE_W-1:0] rec_tsize = seq_deq_rec[R_TSIZE_LSB+:TSIZE_W];
  wire [POS_W-1:0] rec_prefix = seq_deq_rec[R_PREFIX_LSB+:POS_W];
  wire [RMODE_W-1:0] rec_rmode = seq_deq_rec[R_RMODE_LSB+:RMODE_W];
  wire [RDIM_W-1:0] rec_rdim = seq_deq_rec[R_RDIM_LSB+:RDIM_W];
  wire [ADDR_W-1:5] rec_raddr = seq_deq_rec[R_RADDR_LSB+5+:ADDR_W-5];
  wire rec_rope = (rec_rmode != RMODE_NONE);
  wire rec_softcap = seq_deq_rec[R_SOFTCAP_BIT];
  wire rec_alibi = seq_deq_rec[R_ALIBI_BIT];
  wire [ADDR_W-1:LOGIT_REC_LOG2] rec_laddr = seq_deq_rec[LADDR_LSB+:ADDR_W-LOGIT_REC_LOG2];
  wire [KVH_W-1:0] rec_kvh = seq_deq_rec[R_KVH_LSB+:KVH_W];
  wire [GROUP_W-1:0] rec_group = seq_deq_rec[R_GROUP_LSB+:GROUP_W];
  // A RoPE or ALiBi tree pass takes its key positions from the bitmaps of all nodes.
  wire rec_depth = rec_tree && (rec_rope || rec_alibi);

  // ISSUE STATE
  reg deq_live_q;  // no record is taken in reset
  reg deq_state_q;
  reg deq_bank_next_q;
  reg [1:0] deq_bank_busy_q;
  reg deq_bank_free_ptr_q;
  reg deq_cur_slot_q;
  reg [TAG_W-1:0] deq_cur_tag_q;
  reg [HD_W-1:0] deq_cur_hd_q;
  reg [NUM_ROWS-1:0] deq_cur_rows_q;
  reg [ADDR_W-1:0] deq_cur_qaddr_q;
  reg [ADDR_W-1:3] deq_cur_aux_q;  // scale pair address
  reg deq_cur_scale_due_q;
  reg deq_cur_mask_due_q;
  reg [ADDR_W-1:5] deq_cur_maddr_q;  // first beat of the bitmap burst
  reg [MLEN_W-1:0] deq_cur_mlen_q;
  reg deq_cur_freq_due_q;
  reg [ADDR_W-1:5] deq_cur_faddr_q;  // frequency record
  reg [FLEN_W-1:0] deq_cur_flen_q;
  reg deq_cur_cap_due_q;
  reg deq_cur_slope_due_q;
  reg [ADDR_W-1:LOGIT_REC_LOG2] deq_cur_laddr_q;  // logit record
  reg [LOGIT_BEAT_W-1:0] deq_cur_sbeat_q;  // first slope beat
  reg deq_cur_slen_q;  // slopes span two beats
  reg [ROWCNT_W-1:0] deq_cur_row_q;
  reg [NUM_TAGS-1:0] deq_err_seen_q;

  // AR REGISTER
  reg deq_arvalid_q;
  reg [ADDR_W-1:0] deq_araddr_q;
  reg [AXI_LEN_W-1:0] deq_arlen_q;

  // PASS SLOTS
  reg [1:0] deq_slot_valid_q;
  reg [1:0] deq_slot_closed_q;
  reg deq_slot_wr_q;
  reg deq_slot_rd_q;
  reg [TAG_W-1:0] deq_slot_tag_q[0:1];
  reg deq_slot_bank_q[0:1];
  reg deq_slot_depth_q[0:1];  // RoPE or ALiBi tree pass, its bitmaps give the key depths
  reg [DTYPE_W-1:0] deq_slot_dtype_q[0:1];
  reg [SMODE_W-1:0] deq_slot_smode_q[0:1];
  reg [BFMT_W-1:0] deq_slot_bfmt_q[0:1];
  reg [HD_W-1:0] deq_slot_hd_q[0:1];
  reg [FP32_W-1:0] deq_slot_smscale_q[0:1];
  reg [FP32_W-1:0] deq_slot_kscale_q[0:1];
  reg [FP32_W-1:0] deq_slot_vscale_q[0:1];
  reg [BURST_CNT_W-1:0] deq_slot_issued_q[0:1];
  reg [BURST_CNT_W-1:0] deq_slot_done_q[0:1];

  // RESPONSE STATE
  reg [BEAT_W-1:0] deq_beat_q;
  reg deq_we_q;
  reg deq_f_we_q;
  reg deq_map_we_q;
  reg deq_wbank_q;
  reg [ROW_W-1:0] deq_wrow_q;
  reg [BEAT_W-1:0] deq_wbeat_q;
  reg deq_cfg_we_q;
  reg deq_cfg_bank_q;
  reg [RMODE_W-1:0] deq_cfg_mode_q;
  reg [RDIM_W-1:0] deq_cfg_dim_q;
  reg [HD_W-1:0] deq_cfg_hd_q;
  reg [POS_W-1:0] deq_cfg_kfirst_q;
  reg deq_cfg_tree_q;
  reg [POS_W-1:0] deq_cfg_prefix_q;
  reg [TSIZE_W-1:0] deq_cfg_tsize_q;
  reg deq_cfg_alibi_q;
  reg [M_DATA_W-1:0] deq_wdata_q;
  reg deq_wnonfinite_q;
  reg deq_loaded_q;
  reg [TAG_W-1:0] deq_ld_tag_q;
  reg [DTYPE_W-1:0] deq_ld_dtype_q;
  reg [SMODE_W-1:0] deq_ld_smode_q;
  reg [FP32_W-1:0] deq_ld_smscale_q;
  reg [FP32_W-1:0] deq_ld_kscale_q;
  reg [FP32_W-1:0] deq_ld_vscale_q;
  reg [BFMT_W-1:0] deq_ld_bfmt_q;
  reg [HD_W-1:0] deq_ld_hd_q;
  reg deq_fault_valid_q;
  reg [TAG_W-1:0] deq_fault_tag_q;
  reg [CODE_W-1:0] deq_fault_code_q;

  // BURST FIFO
  wire deq_bf_push;
  wire deq_bf_ready;
  wire [BURST_W-1:0] deq_bf_in;
  wire deq_bf_pop;
  wire [BURST_W-1:0] deq_bf_out;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  wire deq_bf_valid;
  wire [$clog2(BURST_DEPTH+1)-1:0] deq_bf_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ISSUE-SIDE ABORT
  // A read error stops issue at once, before the abort vector reflects it.
  wire [NUM_TAGS-1:0] deq_stop = cmd_abort | deq_err_seen_q;

  // RECORD POP
  wire deq_pop = deq_live_q && (deq_state_q == ST_IDLE) && seq_deq_rec_valid &&
      !deq_bank_busy_q[deq_bank_next_q] && !deq_slot_valid_q[deq_slot_wr_q];
  wire deq_pop_load = (rec_type != JOB_MERGE) && !rec_empty && !deq_stop[rec_tag];

  assign deq_rec_pop = deq_pop;

  // NEXT REQUEST
  wire deq_ar_free = !deq_arvalid_q || mp_deq_arready;
  wire deq_issue_slot = (deq_state_q == ST_ISSUE) && deq_ar_free && deq_bf_ready;
  wire deq_issue_stop = deq_issue_slot && deq_stop[deq_cur_tag_q];
  wire deq_issue_scale = deq_issue_slot && !deq_issue_stop && deq_cur_scale_due_q;
  wire deq_issue_mask = deq_issue_slot && !deq_issue_stop && !deq_cur_scale_due_q &&
      deq_cur_mask_due_q;
  wire deq_issue_freq = deq_issue_slot && !deq_issue_stop && !deq_cur_scale_due_q &&
      !deq_cur_mask_due_q && deq_cur_freq_due_q;
  wire deq_issue_after_tables = deq_issue_slot && !deq_issue_stop && !deq_cur_scale_due_q &&
      !deq_cur_mask_due_q && !deq_cur_freq_due_q;
  wire deq_issue_cap = deq_issue_after_tables && deq_cur_cap_due_q;
  wire deq_issue_slope = deq_issue_after_tables && !deq_cur_cap_due_q && deq_cur_slope_due_q;
  wire deq_issue_row_step = deq_issue_after_tables && !deq_cur_cap_due_q && !deq_cur_slope_due_q;
  wire [ROW_W-1:0] deq_cur_row = deq_cur_row_q[ROW_W-1:0];
  wire deq_issue_row = deq_issue_row_step && deq_cur_rows_q[deq_cur_row];
  wire deq_issue_last = deq_issue_row_step && (deq_cur_row_q == LAST_ROW[ROWCNT_W-1:0]);
  wire deq_issue_close = deq_issue_stop || deq_issue_last;
  wire deq_issue_any = deq_issue_scale || deq_issue_mask || deq_issue_freq || deq_issue_cap ||
      deq_issue_slope || deq_issue_row;

  // Frequency words 0 to R / 2 - 1 are R / 8 beats, 2^(3 + HEAD_DIM - ROPE_DIM)
  wire [FLEN_W-1:0] deq_freq_len = {FLEN_W{1'b1}} >> (3'd2 - {1'b0, rec_hd} + {1'b0, rec_rdim});

  // Slopes q0 to q0 + G - 1 are in beats 1 + q0 / 8 to 1 + (q0 + G - 1) / 8.
  wire [Q0_W-1:0] deq_q0 = rec_kvh * rec_group;
  wire [LOGIT_BEAT_W-1:0] deq_slope_beat = deq_q0[Q0_W-1:LANE_W] + 1'b1;
  wire deq_slope_two = ({1'b0, deq_q0[LANE_W-1:0]} + rec_group) > SLOPES_PER_BEAT;

  reg [ADDR_W-1:0] deq_row_offset;
  reg [AXI_LEN_W-1:0] deq_row_len;
  always @(*) begin
    case (deq_cur_hd_q)
      HD_64: begin
        deq_row_offset = {{(ADDR_W - ROW_W - 7) {1'b0}}, deq_cur_row, 7'd0};
        deq_row_len    = 8'd3;
      end
      HD_128: begin
        deq_row_offset = {{(ADDR_W - ROW_W - 8) {1'b0}}, deq_cur_row, 8'd0};
        deq_row_len    = 8'd7;
      end
      default: begin
        deq_row_offset = {{(ADDR_W - ROW_W - 9) {1'b0}}, deq_cur_row, 9'd0};
        deq_row_len    = 8'd15;
      end
    endcase
  end

  assign deq_bf_push = deq_issue_any;
  assign deq_bf_in = {
    deq_cur_slot_q,
    deq_issue_slope,
    deq_issue_cap,
    deq_issue_freq,
    deq_issue_mask,
    deq_issue_scale,
    deq_cur_aux_q[4:3],
    deq_issue_scale ? {ROW_W{1'b0}} : deq_cur_row
  };

  // RESPONSE DECODE
  wire deq_bf_slot = deq_bf_out[BF_SLOT_BIT];
  wire deq_bf_scale = deq_bf_out[BF_SCALE_BIT];
  wire deq_bf_mask = deq_bf_out[BF_MASK_BIT];
  wire deq_bf_freq = deq_bf_out[BF_FREQ_BIT];
  wire deq_bf_cap = deq_bf_out[BF_CAP_BIT];
  wire deq_bf_slope = deq_bf_out[BF_SLOPE_BIT];
  wire deq_bf_logit = deq_bf_cap || deq_bf_slope;
  wire deq_bf_bank = deq_slot_bank_q[deq_bf_slot];
  wire deq_bf_query = !deq_bf_scale && !deq_bf_mask && !deq_bf_freq && !deq_bf_logit;
  wire [SEL_W-1:0] deq_bf_sel = deq_bf_out[BF_SEL_LSB+:SEL_W];
  wire [ROW_W-1:0] deq_bf_row = deq_bf_out[BF_ROW_LSB+:ROW_W];
  wire [TAG_W-1:0] deq_rsp_tag = deq_slot_tag_q[deq_bf_slot];
  wire deq_rsp_bad = (mp_deq_rresp == AXI_RESP_SLVERR) || (mp_deq_rresp == AXI_RESP_DECERR);
  wire deq_rsp_err = mp_deq_rvalid && deq_rsp_bad;
  wire [CODE_W-1:0] deq_rsp_code = deq_bf_mask ? ERR_MASK_READ : deq_bf_freq ? ERR_ROPE_READ :
      deq_bf_logit ? ERR_LOGIT_READ : ERR_Q_READ;
  wire deq_rsp_keep = mp_deq_rvalid && !deq_rsp_bad && !cmd_abort[deq_rsp_tag];
  wire [2*FP32_W-1:0] deq_rsp_pair = mp_deq_rdata[deq_bf_sel*2*FP32_W+:2*FP32_W];

  assign deq_bf_pop = mp_deq_rvalid && mp_deq_rlast;

  // BF16 non-finite check
  reg deq_rsp_nonfinite;
  integer e;
  always @(*) begin
    deq_rsp_nonfinite = 1'b0;
    for (e = 0; e < BF16_PER_BEAT; e = e + 1) begin
      deq_rsp_nonfinite = deq_rsp_nonfinite | (&mp_deq_rdata[e*BF16_W+7+:8]);
    end
  end

  wire [NUM_TAGS-1:0] deq_rsp_err_tag;
  genvar g;
  generate
    for (g = 0; g < NUM_TAGS; g = g + 1) begin : g_err_tag
      assign deq_rsp_err_tag[g] = deq_rsp_err && (deq_rsp_tag == g);
    end
  endgenerate

  // PASS COMPLETION
  // A pass also waits until its logit bank is free, because it writes that bank
  // in the cycle of its credit.
  wire deq_complete = deq_slot_valid_q[deq_slot_rd_q] && deq_slot_closed_q[deq_slot_rd_q] &&
      (deq_slot_done_q[deq_slot_rd_q] == deq_slot_issued_q[deq_slot_rd_q]) &&
      deq_logit_idle[deq_slot_bank_q[deq_slot_rd_q]];

  // ISSUE AND BANKS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_live_q          <= 1'b0;
      deq_state_q         <= ST_IDLE;
      deq_bank_next_q     <= 1'b0;
      deq_bank_busy_q     <= 2'b00;
      deq_bank_free_ptr_q <= 1'b0;
      deq_cur_slot_q      <= 1'b0;
      deq_cur_tag_q       <= {TAG_W{1'b0}};
      deq_cur_hd_q        <= HD_64;
      deq_cur_rows_q      <= {NUM_ROWS{1'b0}};
      deq_cur_scale_due_q <= 1'b0;
      deq_cur_mask_due_q  <= 1'b0;
      deq_cur_freq_due_q  <= 1'b0;
      deq_cur_cap_due_q   <= 1'b0;
      deq_cur_slope_due_q <= 1'b0;
      deq_cur_row_q       <= {ROWCNT_W{1'b0}};
      deq_err_seen_q      <= {NUM_TAGS{1'b0}};
      deq_arvalid_q       <= 1'b0;
    end else begin
      deq_live_q <= 1'b1;
      if (deq_pop) begin
        deq_bank_next_q <= ~deq_bank_next_q;
        deq_cur_slot_q  <= deq_slot_wr_q;
        deq_cur_tag_q   <= rec_tag;
        deq_cur_hd_q    <= rec_hd;
        deq_cur_rows_q  <= rec_rows;
        deq_cur_scale_due_q <= (rec_smode == SMODE_HEAD);
        deq_cur_mask_due_q <= rec_tree;
        deq_cur_freq_due_q <= rec_rope;
        deq_cur_cap_due_q <= rec_softcap;
        deq_cur_slope_due_q <= rec_alibi;
        deq_cur_row_q   <= {ROWCNT_W{1'b0}};
        if (deq_pop_load) begin
          deq_state_q <= ST_ISSUE;
        end
      end else if (deq_issue_close) begin
        deq_state_q <= ST_IDLE;
      end

      if (deq_issue_scale) begin
        deq_cur_scale_due_q <= 1'b0;
      end
      if (deq_issue_mask) begin
        deq_cur_mask_due_q <= 1'b0;
      end
      if (deq_issue_freq) begin
        deq_cur_freq_due_q <= 1'b0;
      end
      if (deq_issue_cap) begin
        deq_cur_cap_due_q <= 1'b0;
      end
      if (deq_issue_slope) begin
        deq_cur_slope_due_q <= 1'b0;
      end
      if (deq_issue_row_step) begin
        deq_cur_row_q <= deq_cur_row_q + 1'b1;
      end

      // Bank n mod 2 is taken at the pop of pass n and freed by its END.
      if (score_bank_free) begin
        deq_bank_free_ptr_q <= ~deq_bank_free_ptr_q;
      end
      if (deq_pop) begin
        deq_bank_busy_q[deq_bank_next_q] <= 1'b1;
      end
      if (score_bank_free) begin
        deq_bank_busy_q[deq_bank_free_ptr_q] <= 1'b0;
      end

      if (deq_issue_any) begin
        deq_arvalid_q <= 1'b1;
      end else if (mp_deq_arready) begin
        deq_arvalid_q <= 1'b0;
      end

      // Held until the abort
      deq_err_seen_q <= (deq_err_seen_q | deq_rsp_err_tag) & ~cmd_abort;
    end
  end

  // REQUEST FIELDS
  always @(posedge clk) begin
    if (deq_pop) begin
      deq_cur_qaddr_q <= rec_qaddr;
      deq_cur_aux_q   <= rec_aux;
      deq_cur_maddr_q <= rec_maddr;
      deq_cur_mlen_q  <= rec_mlen;
      deq_cur_faddr_q <= rec_raddr;
      deq_cur_flen_q  <= deq_freq_len;
      deq_cur_laddr_q <= rec_laddr;
      deq_cur_sbeat_q <= deq_slope_beat;
      deq_cur_slen_q  <= deq_slope_two;
    end
    if (deq_issue_scale) begin
      deq_araddr_q <= {deq_cur_aux_q[ADDR_W-1:5], 5'd0};
      deq_arlen_q  <= {AXI_LEN_W{1'b0}};
    end else if (deq_issue_mask) begin
      deq_araddr_q <= {deq_cur_maddr_q, 5'd0};
      deq_arlen_q  <= {{(AXI_LEN_W - MLEN_W) {1'b0}}, deq_cur_mlen_q};
    end else if (deq_issue_freq) begin
      deq_araddr_q <= {deq_cur_faddr_q, 5'd0};
      deq_arlen_q  <= {{(AXI_LEN_W - FLEN_W) {1'b0}}, deq_cur_flen_q};
    end else if (deq_issue_cap) begin
      deq_araddr_q <= {deq_cur_laddr_q, {LOGIT_REC_LOG2{1'b0}}};
      deq_arlen_q  <= {AXI_LEN_W{1'b0}};
    end else if (deq_issue_slope) begin
      deq_araddr_q <= {deq_cur_laddr_q, deq_cur_sbeat_q, 5'd0};
      deq_arlen_q  <= {{(AXI_LEN_W - 1) {1'b0}}, deq_cur_slen_q};
    end else if (deq_issue_row) begin
      deq_araddr_q <= deq_cur_qaddr_q + deq_row_offset;
      deq_arlen_q  <= deq_row_len;
    end
  end

  assign deq_m_arvalid = deq_arvalid_q;
  assign deq_m_araddr  = deq_araddr_q;
  assign deq_m_arlen   = deq_arlen_q;

  // BURSTS IN FLIGHT
  hh_fifo #(
      .WIDTH(BURST_W),
      .DEPTH(BURST_DEPTH)
  ) u_burst_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (deq_bf_push),
      .in_ready (deq_bf_ready),
      .in_data  (deq_bf_in),
      .out_valid(deq_bf_valid),
      .out_ready(deq_bf_pop),
      .out_data (deq_bf_out),
      .count    (deq_bf_count)
  );

  // PASS SLOT CONTROL
  integer s;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_slot_valid_q  <= 2'b00;
      deq_slot_closed_q <= 2'b00;
      deq_slot_wr_q     <= 1'b0;
      deq_slot_rd_q     <= 1'b0;
      for (s = 0; s < 2; s = s + 1) begin
        deq_slot_tag_q[s]    <= {TAG_W{1'b0}};
        deq_slot_bank_q[s]   <= 1'b0;
        deq_slot_depth_q[s]  <= 1'b0;
        deq_slot_issued_q[s] <= {BURST_CNT_W{1'b0}};
        deq_slot_done_q[s]   <= {BURST_CNT_W{1'b0}};
      end
    end else begin
      if (deq_pop) begin
        deq_slot_valid_q[deq_slot_wr_q]  <= 1'b1;
        deq_slot_closed_q[deq_slot_wr_q] <= !deq_pop_load;
        deq_slot_tag_q[deq_slot_wr_q]    <= rec_tag;
        deq_slot_bank_q[deq_slot_wr_q]   <= deq_bank_next_q;
        deq_slot_depth_q[deq_slot_wr_q]  <= rec_depth;
        deq_slot_issued_q[deq_slot_wr_q] <= {BURST_CNT_W{1'b0}};
        deq_slot_wr_q <= ~deq_slot_wr_q;
      end

      if (deq_issue_any) begin
        deq_slot_issued_q[deq_cur_slot_q] <= deq_slot_issued_q[deq_cur_slot_q] + 1'b1;
      end
      if (deq_issue_close) begin
        deq_slot_closed_q[deq_cur_slot_q] <= 1'b1;
      end

      // A bitmap burst is done only when its rows are written, which can coincide
      // with the last beat of a query burst of the same slot.
      for (s = 0; s < 2; s = s + 1) begin
        if (deq_pop && (deq_slot_wr_q == s[0])) begin
          deq_slot_done_q[s] <= {BURST_CNT_W{1'b0}};
        end else begin
          deq_slot_done_q[s] <= deq_slot_done_q[s] +
              {{(BURST_CNT_W - 1) {1'b0}}, deq_bf_pop && !deq_bf_mask && (deq_bf_slot == s[0])} +
              {{(BURST_CNT_W - 1) {1'b0}}, deq_tree_done && (deq_tree_done_slot == s[0])};
        end
      end

      if (deq_complete) begin
        deq_slot_valid_q[deq_slot_rd_q] <= 1'b0;
        deq_slot_rd_q <= ~deq_slot_rd_q;
      end
    end
  end

  // PASS SLOT DATA
  always @(posedge clk) begin
    if (deq_pop) begin
      deq_slot_dtype_q[deq_slot_wr_q]   <= rec_dtype;
      deq_slot_smode_q[deq_slot_wr_q]   <= rec_smode;
      deq_slot_bfmt_q[deq_slot_wr_q]    <= rec_bfmt;
      deq_slot_hd_q[deq_slot_wr_q]      <= rec_hd;
      deq_slot_smscale_q[deq_slot_wr_q] <= rec_smscale;
    end
    if (deq_rsp_keep && deq_bf_scale) begin
      deq_slot_kscale_q[deq_bf_slot] <= deq_rsp_pair[0+:FP32_W];
      deq_slot_vscale_q[deq_bf_slot] <= deq_rsp_pair[FP32_W+:FP32_W];
    end
  end

  // BEAT WRITES, CREDITS AND FAULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_beat_q        <= {BEAT_W{1'b0}};
      deq_we_q          <= 1'b0;
      deq_f_we_q        <= 1'b0;
      deq_map_we_q      <= 1'b0;
      deq_cfg_we_q      <= 1'b0;
      deq_loaded_q      <= 1'b0;
      deq_fault_valid_q <= 1'b0;
      deq_fault_tag_q   <= {TAG_W{1'b0}};
      deq_fault_code_q  <= ERR_Q_READ;
    end else begin
      if (mp_deq_rvalid) begin
        deq_beat_q <= mp_deq_rlast ? {BEAT_W{1'b0}} : deq_beat_q + 1'b1;
      end
      deq_we_q          <= deq_rsp_keep && deq_bf_query;
      deq_f_we_q        <= deq_rsp_keep && deq_bf_freq;
      deq_map_we_q      <= deq_rsp_keep && deq_bf_mask && deq_slot_depth_q[deq_bf_slot];
      deq_cfg_we_q      <= deq_pop;
      deq_loaded_q      <= deq_complete;
      deq_fault_valid_q <= deq_rsp_err;
      if (deq_rsp_err) begin
        deq_fault_tag_q  <= deq_rsp_tag;
        deq_fault_code_q <= deq_rsp_code;
      end
    end
  end

  always @(posedge clk) begin
    if (mp_deq_rvalid) begin
      deq_wbank_q      <= deq_bf_bank;
      deq_wrow_q       <= deq_bf_row;
      deq_wbeat_q      <= deq_beat_q;
      deq_wdata_q      <= mp_deq_rdata;
      deq_wnonfinite_q <= deq_rsp_nonfinite;
    end
    if (deq_pop) begin
      deq_cfg_bank_q   <= deq_bank_next_q;
      deq_cfg_mode_q   <= rec_rmode;
      deq_cfg_dim_q    <= rec_rdim;
      deq_cfg_hd_q     <= rec_hd;
      deq_cfg_kfirst_q <= rec_kfirst;
      deq_cfg_tree_q   <= rec_tree;
      deq_cfg_prefix_q <= rec_prefix;
      deq_cfg_tsize_q  <= rec_tsize;
      deq_cfg_alibi_q  <= rec_tree && rec_alibi;
    end
    if (deq_complete) begin
      deq_ld_tag_q     <= deq_slot_tag_q[deq_slot_rd_q];
      deq_ld_dtype_q   <= deq_slot_dtype_q[deq_slot_rd_q];
      deq_ld_smode_q   <= deq_slot_smode_q[deq_slot_rd_q];
      deq_ld_smscale_q <= deq_slot_smscale_q[deq_slot_rd_q];
      deq_ld_kscale_q  <= deq_slot_kscale_q[deq_slot_rd_q];
      deq_ld_vscale_q  <= deq_slot_vscale_q[deq_slot_rd_q];
      deq_ld_bfmt_q    <= deq_slot_bfmt_q[deq_slot_rd_q];
      deq_ld_hd_q      <= deq_slot_hd_q[deq_slot_rd_q];
    end
  end

  assign deq_q_we            = deq_we_q;
  assign deq_q_bank          = deq_wbank_q;
  assign deq_q_row           = deq_wrow_q;
  assign deq_q_beat          = deq_wbeat_q[QBEAT_W-1:0];
  assign deq_q_data          = deq_wdata_q;
  assign deq_q_nonfinite     = deq_wnonfinite_q;
  assign deq_q_loaded        = deq_loaded_q;

  assign deq_pop_slot        = deq_slot_wr_q;
  assign deq_pop_reads       = deq_pop_load;
  assign deq_pop_word        = deq_q0[LANE_W-1:0];
  assign deq_rsp_ok          = !deq_rsp_bad && !cmd_abort[deq_rsp_tag];
  assign deq_rsp_mask        = deq_bf_mask;
  assign deq_rsp_cap         = deq_bf_cap;
  assign deq_rsp_slope       = deq_bf_slope;
  assign deq_rsp_slot        = deq_bf_slot;
  assign deq_rsp_bank        = deq_bf_bank;
  assign deq_rsp_beat        = deq_beat_q[ROPE_MBEAT_W-1:0];
  assign deq_done            = deq_complete;
  assign deq_done_slot       = deq_slot_rd_q;
  assign deq_done_bank       = deq_slot_bank_q[deq_slot_rd_q];

  // Settings of every pass, whatever it loads, so that hh_rope counts its banks
  // in the order of the query banks.
  assign deq_rope_cfg_we     = deq_cfg_we_q;
  assign deq_rope_cfg_bank   = deq_cfg_bank_q;
  assign deq_rope_cfg_mode   = deq_cfg_mode_q;
  assign deq_rope_cfg_dim    = deq_cfg_dim_q;
  assign deq_rope_cfg_hd     = deq_cfg_hd_q;
  assign deq_rope_cfg_kfirst = deq_cfg_kfirst_q;
  assign deq_rope_cfg_tree   = deq_cfg_tree_q;
  assign deq_rope_cfg_prefix = deq_cfg_prefix_q;
  assign deq_rope_cfg_tsize  = deq_cfg_tsize_q;
  assign deq_rope_cfg_alibi  = deq_cfg_alibi_q;

  assign deq_rope_f_we       = deq_f_we_q;
  assign deq_rope_f_bank     = deq_wbank_q;
  assign deq_rope_f_beat     = deq_wbeat_q;
  assign deq_rope_f_data     = deq_wdata_q;
  assign deq_rope_map_we     = deq_map_we_q;
  assign deq_rope_map_bank   = deq_wbank_q;
  assign deq_rope_map_beat   = deq_wbeat_q[ROPE_MBEAT_W-1:0];
  assign deq_rope_map_data   = deq_wdata_q;

  assign deq_ld_tag          = deq_ld_tag_q;
  assign deq_ld_dtype        = deq_ld_dtype_q;
  assign deq_ld_smode        = deq_ld_smode_q;
  assign deq_ld_smscale      = deq_ld_smscale_q;
  assign deq_ld_kscale       = deq_ld_kscale_q;
  assign deq_ld_vscale       = deq_ld_vscale_q;
  assign deq_ld_bfmt         = deq_ld_bfmt_q;
  assign deq_ld_hd           = deq_ld_hd_q;

  assign deq_fault_valid     = deq_fault_valid_q;
  assign deq_fault_tag       = deq_fault_tag_q;
  assign deq_fault_code      = deq_fault_code_q;

endmodule
