module M53_miter (
    clk,
    rst_n,
    cmd_abort,
    seq_deq_rec_valid,
    seq_deq_rec,
    mp_deq_arready,
    mp_deq_rvalid,
    mp_deq_rdata,
    mp_deq_rresp,
    mp_deq_rlast,
    score_bank_free,
    deq_tree_done,
    deq_tree_done_slot,
    deq_logit_idle
);

  localparam ST_ISSUE = 1'b1;

  input clk;
  input rst_n;
  input [3:0] cmd_abort;
  input seq_deq_rec_valid;
  input [980:0] seq_deq_rec;
  input mp_deq_arready;
  input mp_deq_rvalid;
  input [255:0] mp_deq_rdata;
  input [1:0] mp_deq_rresp;
  input mp_deq_rlast;
  input score_bank_free;
  input deq_tree_done;
  input deq_tree_done_slot;
  input [1:0] deq_logit_idle;

  // OUTPUTS AND REGISTERS OF BOTH COPIES
  // Every register of hh_deq_qload is listed. The script fails when a register is
  // added or removed or a port changes its width, so the list must follow the RTL.
  wire gold_deq_rec_pop, gate_deq_rec_pop;
  wire gold_deq_m_arvalid, gate_deq_m_arvalid;
  wire [47:0] gold_deq_m_araddr, gate_deq_m_araddr;
  wire [7:0] gold_deq_m_arlen, gate_deq_m_arlen;
  wire gold_deq_q_we, gate_deq_q_we;
  wire gold_deq_q_bank, gate_deq_q_bank;
  wire [2:0] gold_deq_q_row, gate_deq_q_row;
  wire [3:0] gold_deq_q_beat, gate_deq_q_beat;
  wire [255:0] gold_deq_q_data, gate_deq_q_data;
  wire gold_deq_q_nonfinite, gate_deq_q_nonfinite;
  wire gold_deq_q_loaded, gate_deq_q_loaded;
  wire gold_deq_rope_cfg_we, gate_deq_rope_cfg_we;
  wire gold_deq_rope_cfg_bank, gate_deq_rope_cfg_bank;
  wire [1:0] gold_deq_rope_cfg_mode, gate_deq_rope_cfg_mode;
  wire [1:0] gold_deq_rope_cfg_dim, gate_deq_rope_cfg_dim;
  wire [1:0] gold_deq_rope_cfg_hd, gate_deq_rope_cfg_hd;
  wire [23:0] gold_deq_rope_cfg_kfirst, gate_deq_rope_cfg_kfirst;
  wire gold_deq_rope_cfg_tree, gate_deq_rope_cfg_tree;
  wire [23:0] gold_deq_rope_cfg_prefix, gate_deq_rope_cfg_prefix;
  wire [6:0] gold_deq_rope_cfg_tsize, gate_deq_rope_cfg_tsize;
  wire gold_deq_rope_cfg_alibi, gate_deq_rope_cfg_alibi;
  wire gold_deq_rope_f_we, gate_deq_rope_f_we;
  wire gold_deq_rope_f_bank, gate_deq_rope_f_bank;
  wire [4:0] gold_deq_rope_f_beat, gate_deq_rope_f_beat;
  wire [255:0] gold_deq_rope_f_data, gate_deq_rope_f_data;
  wire gold_deq_rope_map_we, gate_deq_rope_map_we;
  wire gold_deq_rope_map_bank, gate_deq_rope_map_bank;
  wire [3:0] gold_deq_rope_map_beat, gate_deq_rope_map_beat;
  wire [255:0] gold_deq_rope_map_data, gate_deq_rope_map_data;
  wire gold_deq_pop_slot, gate_deq_pop_slot;
  wire gold_deq_pop_reads, gate_deq_pop_reads;
  wire [2:0] gold_deq_pop_word, gate_deq_pop_word;
  wire gold_deq_rsp_ok, gate_deq_rsp_ok;
  wire gold_deq_rsp_mask, gate_deq_rsp_mask;
  wire gold_deq_rsp_cap, gate_deq_rsp_cap;
  wire gold_deq_rsp_slope, gate_deq_rsp_slope;
  wire gold_deq_rsp_slot, gate_deq_rsp_slot;
  wire gold_deq_rsp_bank, gate_deq_rsp_bank;
  wire [3:0] gold_deq_rsp_beat, gate_deq_rsp_beat;
  wire gold_deq_done, gate_deq_done;
  wire gold_deq_done_slot, gate_deq_done_slot;
  wire gold_deq_done_bank, gate_deq_done_bank;
  wire [1:0] gold_deq_ld_tag, gate_deq_ld_tag;
  wire [1:0] gold_deq_ld_dtype, gate_deq_ld_dtype;
  wire [1:0] gold_deq_ld_smode, gate_deq_ld_smode;
  wire [31:0] gold_deq_ld_smscale, gate_deq_ld_smscale;
  wire [31:0] gold_deq_ld_kscale, gate_deq_ld_kscale;
  wire [31:0] gold_deq_ld_vscale, gate_deq_ld_vscale;
  wire [1:0] gold_deq_ld_bfmt, gate_deq_ld_bfmt;
  wire [1:0] gold_deq_ld_hd, gate_deq_ld_hd;
  wire gold_deq_fault_valid, gate_deq_fault_valid;
  wire [1:0] gold_deq_fault_tag, gate_deq_fault_tag;
  wire [7:0] gold_deq_fault_code, gate_deq_fault_code;
  wire gold_deq_live_q, gate_deq_live_q;
  wire gold_deq_state_q, gate_deq_state_q;
  wire gold_deq_bank_next_q, gate_deq_bank_next_q;
  wire [1:0] gold_deq_bank_busy_q, gate_deq_bank_busy_q;
  wire gold_deq_bank_free_ptr_q, gate_deq_bank_free_ptr_q;
  wire gold_deq_cur_slot_q, gate_deq_cur_slot_q;
  wire [1:0] gold_deq_cur_tag_q, gate_deq_cur_tag_q;
  wire [1:0] gold_deq_cur_hd_q, gate_deq_cur_hd_q;
  wire [7:0] gold_deq_cur_rows_q, gate_deq_cur_rows_q;
  wire [47:0] gold_deq_cur_qaddr_q, gate_deq_cur_qaddr_q;
  wire [44:0] gold_deq_cur_aux_q, gate_deq_cur_aux_q;
  wire gold_deq_cur_scale_due_q, gate_deq_cur_scale_due_q;
  wire gold_deq_cur_mask_due_q, gate_deq_cur_mask_due_q;
  wire [42:0] gold_deq_cur_maddr_q, gate_deq_cur_maddr_q;
  wire [3:0] gold_deq_cur_mlen_q, gate_deq_cur_mlen_q;
  wire gold_deq_cur_freq_due_q, gate_deq_cur_freq_due_q;
  wire [42:0] gold_deq_cur_faddr_q, gate_deq_cur_faddr_q;
  wire [4:0] gold_deq_cur_flen_q, gate_deq_cur_flen_q;
  wire gold_deq_cur_cap_due_q, gate_deq_cur_cap_due_q;
  wire gold_deq_cur_slope_due_q, gate_deq_cur_slope_due_q;
  wire [35:0] gold_deq_cur_laddr_q, gate_deq_cur_laddr_q;
  wire [6:0] gold_deq_cur_sbeat_q, gate_deq_cur_sbeat_q;
  wire gold_deq_cur_slen_q, gate_deq_cur_slen_q;
  wire [3:0] gold_deq_cur_row_q, gate_deq_cur_row_q;
  wire [3:0] gold_deq_err_seen_q, gate_deq_err_seen_q;
  wire gold_deq_arvalid_q, gate_deq_arvalid_q;
  wire [47:0] gold_deq_araddr_q, gate_deq_araddr_q;
  wire [7:0] gold_deq_arlen_q, gate_deq_arlen_q;
  wire [1:0] gold_deq_slot_valid_q, gate_deq_slot_valid_q;
  wire [1:0] gold_deq_slot_closed_q, gate_deq_slot_closed_q;
  wire gold_deq_slot_wr_q, gate_deq_slot_wr_q;
  wire gold_deq_slot_rd_q, gate_deq_slot_rd_q;
  wire [4:0] gold_deq_beat_q, gate_deq_beat_q;
  wire gold_deq_we_q, gate_deq_we_q;
  wire gold_deq_f_we_q, gate_deq_f_we_q;
  wire gold_deq_map_we_q, gate_deq_map_we_q;
  wire gold_deq_wbank_q, gate_deq_wbank_q;
  wire [2:0] gold_deq_wrow_q, gate_deq_wrow_q;
  wire [4:0] gold_deq_wbeat_q, gate_deq_wbeat_q;
  wire gold_deq_cfg_we_q, gate_deq_cfg_we_q;
  wire gold_deq_cfg_bank_q, gate_deq_cfg_bank_q;
  wire [1:0] gold_deq_cfg_mode_q, gate_deq_cfg_mode_q;
  wire [1:0] gold_deq_cfg_dim_q, gate_deq_cfg_dim_q;
  wire [1:0] gold_deq_cfg_hd_q, gate_deq_cfg_hd_q;
  wire [23:0] gold_deq_cfg_kfirst_q, gate_deq_cfg_kfirst_q;
  wire gold_deq_cfg_tree_q, gate_deq_cfg_tree_q;
  wire [23:0] gold_deq_cfg_prefix_q, gate_deq_cfg_prefix_q;
  wire [6:0] gold_deq_cfg_tsize_q, gate_deq_cfg_tsize_q;
  wire gold_deq_cfg_alibi_q, gate_deq_cfg_alibi_q;
  wire [255:0] gold_deq_wdata_q, gate_deq_wdata_q;
  wire gold_deq_wnonfinite_q, gate_deq_wnonfinite_q;
  wire gold_deq_loaded_q, gate_deq_loaded_q;
  wire [1:0] gold_deq_ld_tag_q, gate_deq_ld_tag_q;
  wire [1:0] gold_deq_ld_dtype_q, gate_deq_ld_dtype_q;
  wire [1:0] gold_deq_ld_smode_q, gate_deq_ld_smode_q;
  wire [31:0] gold_deq_ld_smscale_q, gate_deq_ld_smscale_q;
  wire [31:0] gold_deq_ld_kscale_q, gate_deq_ld_kscale_q;
  wire [31:0] gold_deq_ld_vscale_q, gate_deq_ld_vscale_q;
  wire [1:0] gold_deq_ld_bfmt_q, gate_deq_ld_bfmt_q;
  wire [1:0] gold_deq_ld_hd_q, gate_deq_ld_hd_q;
  wire gold_deq_fault_valid_q, gate_deq_fault_valid_q;
  wire [1:0] gold_deq_fault_tag_q, gate_deq_fault_tag_q;
  wire [7:0] gold_deq_fault_code_q, gate_deq_fault_code_q;
  wire [1:0] gold_deq_slot_tag_q_0_, gate_deq_slot_tag_q_0_;
  wire [1:0] gold_deq_slot_tag_q_1_, gate_deq_slot_tag_q_1_;
  wire gold_deq_slot_bank_q_0_, gate_deq_slot_bank_q_0_;
  wire gold_deq_slot_bank_q_1_, gate_deq_slot_bank_q_1_;
  wire gold_deq_slot_depth_q_0_, gate_deq_slot_depth_q_0_;
  wire gold_deq_slot_depth_q_1_, gate_deq_slot_depth_q_1_;
  wire [4:0] gold_deq_slot_issued_q_0_, gate_deq_slot_issued_q_0_;
  wire [4:0] gold_deq_slot_issued_q_1_, gate_deq_slot_issued_q_1_;
  wire [4:0] gold_deq_slot_done_q_0_, gate_deq_slot_done_q_0_;
  wire [4:0] gold_deq_slot_done_q_1_, gate_deq_slot_done_q_1_;
  wire [4:0] gold_u_burst_fifo_count_q, gate_u_burst_fifo_count_q;
  wire [3:0] gold_u_burst_fifo_rd_ptr_q, gate_u_burst_fifo_rd_ptr_q;
  wire [3:0] gold_u_burst_fifo_wr_ptr_q, gate_u_burst_fifo_wr_ptr_q;
  wire [10:0] gold_u_burst_fifo_mem_q_0_, gate_u_burst_fifo_mem_q_0_;
  wire [10:0] gold_u_burst_fifo_mem_q_1_, gate_u_burst_fifo_mem_q_1_;
  wire [10:0] gold_u_burst_fifo_mem_q_2_, gate_u_burst_fifo_mem_q_2_;
  wire [10:0] gold_u_burst_fifo_mem_q_3_, gate_u_burst_fifo_mem_q_3_;
  wire [10:0] gold_u_burst_fifo_mem_q_4_, gate_u_burst_fifo_mem_q_4_;
  wire [10:0] gold_u_burst_fifo_mem_q_5_, gate_u_burst_fifo_mem_q_5_;
  wire [10:0] gold_u_burst_fifo_mem_q_6_, gate_u_burst_fifo_mem_q_6_;
  wire [10:0] gold_u_burst_fifo_mem_q_7_, gate_u_burst_fifo_mem_q_7_;
  wire [10:0] gold_u_burst_fifo_mem_q_8_, gate_u_burst_fifo_mem_q_8_;
  wire [10:0] gold_u_burst_fifo_mem_q_9_, gate_u_burst_fifo_mem_q_9_;
  wire [10:0] gold_u_burst_fifo_mem_q_10_, gate_u_burst_fifo_mem_q_10_;
  wire [10:0] gold_u_burst_fifo_mem_q_11_, gate_u_burst_fifo_mem_q_11_;
  wire [10:0] gold_u_burst_fifo_mem_q_12_, gate_u_burst_fifo_mem_q_12_;
  wire [10:0] gold_u_burst_fifo_mem_q_13_, gate_u_burst_fifo_mem_q_13_;
  wire [10:0] gold_u_burst_fifo_mem_q_14_, gate_u_burst_fifo_mem_q_14_;
  wire [10:0] gold_u_burst_fifo_mem_q_15_, gate_u_burst_fifo_mem_q_15_;
  wire [31:0] gold_deq_slot_vscale_q_0_, gate_deq_slot_vscale_q_0_;
  wire [31:0] gold_deq_slot_vscale_q_1_, gate_deq_slot_vscale_q_1_;
  wire [31:0] gold_deq_slot_kscale_q_0_, gate_deq_slot_kscale_q_0_;
  wire [31:0] gold_deq_slot_kscale_q_1_, gate_deq_slot_kscale_q_1_;
  wire [31:0] gold_deq_slot_smscale_q_0_, gate_deq_slot_smscale_q_0_;
  wire [31:0] gold_deq_slot_smscale_q_1_, gate_deq_slot_smscale_q_1_;
  wire [1:0] gold_deq_slot_hd_q_0_, gate_deq_slot_hd_q_0_;
  wire [1:0] gold_deq_slot_hd_q_1_, gate_deq_slot_hd_q_1_;
  wire [1:0] gold_deq_slot_bfmt_q_0_, gate_deq_slot_bfmt_q_0_;
  wire [1:0] gold_deq_slot_bfmt_q_1_, gate_deq_slot_bfmt_q_1_;
  wire [1:0] gold_deq_slot_smode_q_0_, gate_deq_slot_smode_q_0_;
  wire [1:0] gold_deq_slot_smode_q_1_, gate_deq_slot_smode_q_1_;
  wire [1:0] gold_deq_slot_dtype_q_0_, gate_deq_slot_dtype_q_0_;
  wire [1:0] gold_deq_slot_dtype_q_1_, gate_deq_slot_dtype_q_1_;

  hh_deq_qload_gold u_gold (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_abort(cmd_abort),
      .seq_deq_rec_valid(seq_deq_rec_valid),
      .seq_deq_rec(seq_deq_rec),
      .mp_deq_arready(mp_deq_arready),
      .mp_deq_rvalid(mp_deq_rvalid),
      .mp_deq_rdata(mp_deq_rdata),
      .mp_deq_rresp(mp_deq_rresp),
      .mp_deq_rlast(mp_deq_rlast),
      .score_bank_free(score_bank_free),
      .deq_tree_done(deq_tree_done),
      .deq_tree_done_slot(deq_tree_done_slot),
      .deq_logit_idle(deq_logit_idle),
      .deq_rec_pop(gold_deq_rec_pop),
      .deq_m_arvalid(gold_deq_m_arvalid),
      .deq_m_araddr(gold_deq_m_araddr),
      .deq_m_arlen(gold_deq_m_arlen),
      .deq_q_we(gold_deq_q_we),
      .deq_q_bank(gold_deq_q_bank),
      .deq_q_row(gold_deq_q_row),
      .deq_q_beat(gold_deq_q_beat),
      .deq_q_data(gold_deq_q_data),
      .deq_q_nonfinite(gold_deq_q_nonfinite),
      .deq_q_loaded(gold_deq_q_loaded),
      .deq_rope_cfg_we(gold_deq_rope_cfg_we),
      .deq_rope_cfg_bank(gold_deq_rope_cfg_bank),
      .deq_rope_cfg_mode(gold_deq_rope_cfg_mode),
      .deq_rope_cfg_dim(gold_deq_rope_cfg_dim),
      .deq_rope_cfg_hd(gold_deq_rope_cfg_hd),
      .deq_rope_cfg_kfirst(gold_deq_rope_cfg_kfirst),
      .deq_rope_cfg_tree(gold_deq_rope_cfg_tree),
      .deq_rope_cfg_prefix(gold_deq_rope_cfg_prefix),
      .deq_rope_cfg_tsize(gold_deq_rope_cfg_tsize),
      .deq_rope_cfg_alibi(gold_deq_rope_cfg_alibi),
      .deq_rope_f_we(gold_deq_rope_f_we),
      .deq_rope_f_bank(gold_deq_rope_f_bank),
      .deq_rope_f_beat(gold_deq_rope_f_beat),
      .deq_rope_f_data(gold_deq_rope_f_data),
      .deq_rope_map_we(gold_deq_rope_map_we),
      .deq_rope_map_bank(gold_deq_rope_map_bank),
      .deq_rope_map_beat(gold_deq_rope_map_beat),
      .deq_rope_map_data(gold_deq_rope_map_data),
      .deq_pop_slot(gold_deq_pop_slot),
      .deq_pop_reads(gold_deq_pop_reads),
      .deq_pop_word(gold_deq_pop_word),
      .deq_rsp_ok(gold_deq_rsp_ok),
      .deq_rsp_mask(gold_deq_rsp_mask),
      .deq_rsp_cap(gold_deq_rsp_cap),
      .deq_rsp_slope(gold_deq_rsp_slope),
      .deq_rsp_slot(gold_deq_rsp_slot),
      .deq_rsp_bank(gold_deq_rsp_bank),
      .deq_rsp_beat(gold_deq_rsp_beat),
      .deq_done(gold_deq_done),
      .deq_done_slot(gold_deq_done_slot),
      .deq_done_bank(gold_deq_done_bank),
      .deq_ld_tag(gold_deq_ld_tag),
      .deq_ld_dtype(gold_deq_ld_dtype),
      .deq_ld_smode(gold_deq_ld_smode),
      .deq_ld_smscale(gold_deq_ld_smscale),
      .deq_ld_kscale(gold_deq_ld_kscale),
      .deq_ld_vscale(gold_deq_ld_vscale),
      .deq_ld_bfmt(gold_deq_ld_bfmt),
      .deq_ld_hd(gold_deq_ld_hd),
      .deq_fault_valid(gold_deq_fault_valid),
      .deq_fault_tag(gold_deq_fault_tag),
      .deq_fault_code(gold_deq_fault_code),
      .deq_live_q(gold_deq_live_q),
      .deq_state_q(gold_deq_state_q),
      .deq_bank_next_q(gold_deq_bank_next_q),
      .deq_bank_busy_q(gold_deq_bank_busy_q),
      .deq_bank_free_ptr_q(gold_deq_bank_free_ptr_q),
      .deq_cur_slot_q(gold_deq_cur_slot_q),
      .deq_cur_tag_q(gold_deq_cur_tag_q),
      .deq_cur_hd_q(gold_deq_cur_hd_q),
      .deq_cur_rows_q(gold_deq_cur_rows_q),
      .deq_cur_qaddr_q(gold_deq_cur_qaddr_q),
      .deq_cur_aux_q(gold_deq_cur_aux_q),
      .deq_cur_scale_due_q(gold_deq_cur_scale_due_q),
      .deq_cur_mask_due_q(gold_deq_cur_mask_due_q),
      .deq_cur_maddr_q(gold_deq_cur_maddr_q),
      .deq_cur_mlen_q(gold_deq_cur_mlen_q),
      .deq_cur_freq_due_q(gold_deq_cur_freq_due_q),
      .deq_cur_faddr_q(gold_deq_cur_faddr_q),
      .deq_cur_flen_q(gold_deq_cur_flen_q),
      .deq_cur_cap_due_q(gold_deq_cur_cap_due_q),
      .deq_cur_slope_due_q(gold_deq_cur_slope_due_q),
      .deq_cur_laddr_q(gold_deq_cur_laddr_q),
      .deq_cur_sbeat_q(gold_deq_cur_sbeat_q),
      .deq_cur_slen_q(gold_deq_cur_slen_q),
      .deq_cur_row_q(gold_deq_cur_row_q),
      .deq_err_seen_q(gold_deq_err_seen_q),
      .deq_arvalid_q(gold_deq_arvalid_q),
      .deq_araddr_q(gold_deq_araddr_q),
      .deq_arlen_q(gold_deq_arlen_q),
      .deq_slot_valid_q(gold_deq_slot_valid_q),
      .deq_slot_closed_q(gold_deq_slot_closed_q),
      .deq_slot_wr_q(gold_deq_slot_wr_q),
      .deq_slot_rd_q(gold_deq_slot_rd_q),
      .deq_beat_q(gold_deq_beat_q),
      .deq_we_q(gold_deq_we_q),
      .deq_f_we_q(gold_deq_f_we_q),
      .deq_map_we_q(gold_deq_map_we_q),
      .deq_wbank_q(gold_deq_wbank_q),
      .deq_wrow_q(gold_deq_wrow_q),
      .deq_wbeat_q(gold_deq_wbeat_q),
      .deq_cfg_we_q(gold_deq_cfg_we_q),
      .deq_cfg_bank_q(gold_deq_cfg_bank_q),
      .deq_cfg_mode_q(gold_deq_cfg_mode_q),
      .deq_cfg_dim_q(gold_deq_cfg_dim_q),
      .deq_cfg_hd_q(gold_deq_cfg_hd_q),
      .deq_cfg_kfirst_q(gold_deq_cfg_kfirst_q),
      .deq_cfg_tree_q(gold_deq_cfg_tree_q),
      .deq_cfg_prefix_q(gold_deq_cfg_prefix_q),
      .deq_cfg_tsize_q(gold_deq_cfg_tsize_q),
      .deq_cfg_alibi_q(gold_deq_cfg_alibi_q),
      .deq_wdata_q(gold_deq_wdata_q),
      .deq_wnonfinite_q(gold_deq_wnonfinite_q),
      .deq_loaded_q(gold_deq_loaded_q),
      .deq_ld_tag_q(gold_deq_ld_tag_q),
      .deq_ld_dtype_q(gold_deq_ld_dtype_q),
      .deq_ld_smode_q(gold_deq_ld_smode_q),
      .deq_ld_smscale_q(gold_deq_ld_smscale_q),
      .deq_ld_kscale_q(gold_deq_ld_kscale_q),
      .deq_ld_vscale_q(gold_deq_ld_vscale_q),
      .deq_ld_bfmt_q(gold_deq_ld_bfmt_q),
      .deq_ld_hd_q(gold_deq_ld_hd_q),
      .deq_fault_valid_q(gold_deq_fault_valid_q),
      .deq_fault_tag_q(gold_deq_fault_tag_q),
      .deq_fault_code_q(gold_deq_fault_code_q),
      .\deq_slot_tag_q[0] (gold_deq_slot_tag_q_0_),
      .\deq_slot_tag_q[1] (gold_deq_slot_tag_q_1_),
      .\deq_slot_bank_q[0] (gold_deq_slot_bank_q_0_),
      .\deq_slot_bank_q[1] (gold_deq_slot_bank_q_1_),
      .\deq_slot_depth_q[0] (gold_deq_slot_depth_q_0_),
      .\deq_slot_depth_q[1] (gold_deq_slot_depth_q_1_),
      .\deq_slot_issued_q[0] (gold_deq_slot_issued_q_0_),
      .\deq_slot_issued_q[1] (gold_deq_slot_issued_q_1_),
      .\deq_slot_done_q[0] (gold_deq_slot_done_q_0_),
      .\deq_slot_done_q[1] (gold_deq_slot_done_q_1_),
      .\u_burst_fifo.count_q (gold_u_burst_fifo_count_q),
      .\u_burst_fifo.rd_ptr_q (gold_u_burst_fifo_rd_ptr_q),
      .\u_burst_fifo.wr_ptr_q (gold_u_burst_fifo_wr_ptr_q),
      .\u_burst_fifo.mem_q[0] (gold_u_burst_fifo_mem_q_0_),
      .\u_burst_fifo.mem_q[1] (gold_u_burst_fifo_mem_q_1_),
      .\u_burst_fifo.mem_q[2] (gold_u_burst_fifo_mem_q_2_),
      .\u_burst_fifo.mem_q[3] (gold_u_burst_fifo_mem_q_3_),
      .\u_burst_fifo.mem_q[4] (gold_u_burst_fifo_mem_q_4_),
      .\u_burst_fifo.mem_q[5] (gold_u_burst_fifo_mem_q_5_),
      .\u_burst_fifo.mem_q[6] (gold_u_burst_fifo_mem_q_6_),
      .\u_burst_fifo.mem_q[7] (gold_u_burst_fifo_mem_q_7_),
      .\u_burst_fifo.mem_q[8] (gold_u_burst_fifo_mem_q_8_),
      .\u_burst_fifo.mem_q[9] (gold_u_burst_fifo_mem_q_9_),
      .\u_burst_fifo.mem_q[10] (gold_u_burst_fifo_mem_q_10_),
      .\u_burst_fifo.mem_q[11] (gold_u_burst_fifo_mem_q_11_),
      .\u_burst_fifo.mem_q[12] (gold_u_burst_fifo_mem_q_12_),
      .\u_burst_fifo.mem_q[13] (gold_u_burst_fifo_mem_q_13_),
      .\u_burst_fifo.mem_q[14] (gold_u_burst_fifo_mem_q_14_),
      .\u_burst_fifo.mem_q[15] (gold_u_burst_fifo_mem_q_15_),
      .\deq_slot_vscale_q[0] (gold_deq_slot_vscale_q_0_),
      .\deq_slot_vscale_q[1] (gold_deq_slot_vscale_q_1_),
      .\deq_slot_kscale_q[0] (gold_deq_slot_kscale_q_0_),
      .\deq_slot_kscale_q[1] (gold_deq_slot_kscale_q_1_),
      .\deq_slot_smscale_q[0] (gold_deq_slot_smscale_q_0_),
      .\deq_slot_smscale_q[1] (gold_deq_slot_smscale_q_1_),
      .\deq_slot_hd_q[0] (gold_deq_slot_hd_q_0_),
      .\deq_slot_hd_q[1] (gold_deq_slot_hd_q_1_),
      .\deq_slot_bfmt_q[0] (gold_deq_slot_bfmt_q_0_),
      .\deq_slot_bfmt_q[1] (gold_deq_slot_bfmt_q_1_),
      .\deq_slot_smode_q[0] (gold_deq_slot_smode_q_0_),
      .\deq_slot_smode_q[1] (gold_deq_slot_smode_q_1_),
      .\deq_slot_dtype_q[0] (gold_deq_slot_dtype_q_0_),
      .\deq_slot_dtype_q[1] (gold_deq_slot_dtype_q_1_)
  );

  hh_deq_qload_gate u_gate (
      .clk(clk),
      .rst_n(rst_n),
      .cmd_abort(cmd_abort),
      .seq_deq_rec_valid(seq_deq_rec_valid),
      .seq_deq_rec(seq_deq_rec),
      .mp_deq_arready(mp_deq_arready),
      .mp_deq_rvalid(mp_deq_rvalid),
      .mp_deq_rdata(mp_deq_rdata),
      .mp_deq_rresp(mp_deq_rresp),
      .mp_deq_rlast(mp_deq_rlast),
      .score_bank_free(score_bank_free),
      .deq_tree_done(deq_tree_done),
      .deq_tree_done_slot(deq_tree_done_slot),
      .deq_logit_idle(deq_logit_idle),
      .deq_rec_pop(gate_deq_rec_pop),
      .deq_m_arvalid(gate_deq_m_arvalid),
      .deq_m_araddr(gate_deq_m_araddr),
      .deq_m_arlen(gate_deq_m_arlen),
      .deq_q_we(gate_deq_q_we),
      .deq_q_bank(gate_deq_q_bank),
      .deq_q_row(gate_deq_q_row),
      .deq_q_beat(gate_deq_q_beat),
      .deq_q_data(gate_deq_q_data),
      .deq_q_nonfinite(gate_deq_q_nonfinite),
      .deq_q_loaded(gate_deq_q_loaded),
      .deq_rope_cfg_we(gate_deq_rope_cfg_we),
      .deq_rope_cfg_bank(gate_deq_rope_cfg_bank),
      .deq_rope_cfg_mode(gate_deq_rope_cfg_mode),
      .deq_rope_cfg_dim(gate_deq_rope_cfg_dim),
      .deq_rope_cfg_hd(gate_deq_rope_cfg_hd),
      .deq_rope_cfg_kfirst(gate_deq_rope_cfg_kfirst),
      .deq_rope_cfg_tree(gate_deq_rope_cfg_tree),
      .deq_rope_cfg_prefix(gate_deq_rope_cfg_prefix),
      .deq_rope_cfg_tsize(gate_deq_rope_cfg_tsize),
      .deq_rope_cfg_alibi(gate_deq_rope_cfg_alibi),
      .deq_rope_f_we(gate_deq_rope_f_we),
      .deq_rope_f_bank(gate_deq_rope_f_bank),
      .deq_rope_f_beat(gate_deq_rope_f_beat),
      .deq_rope_f_data(gate_deq_rope_f_data),
      .deq_rope_map_we(gate_deq_rope_map_we),
      .deq_rope_map_bank(gate_deq_rope_map_bank),
      .deq_rope_map_beat(gate_deq_rope_map_beat),
      .deq_rope_map_data(gate_deq_rope_map_data),
      .deq_pop_slot(gate_deq_pop_slot),
      .deq_pop_reads(gate_deq_pop_reads),
      .deq_pop_word(gate_deq_pop_word),
      .deq_rsp_ok(gate_deq_rsp_ok),
      .deq_rsp_mask(gate_deq_rsp_mask),
      .deq_rsp_cap(gate_deq_rsp_cap),
      .deq_rsp_slope(gate_deq_rsp_slope),
      .deq_rsp_slot(gate_deq_rsp_slot),
      .deq_rsp_bank(gate_deq_rsp_bank),
      .deq_rsp_beat(gate_deq_rsp_beat),
      .deq_done(gate_deq_done),
      .deq_done_slot(gate_deq_done_slot),
      .deq_done_bank(gate_deq_done_bank),
      .deq_ld_tag(gate_deq_ld_tag),
      .deq_ld_dtype(gate_deq_ld_dtype),
      .deq_ld_smode(gate_deq_ld_smode),
      .deq_ld_smscale(gate_deq_ld_smscale),
      .deq_ld_kscale(gate_deq_ld_kscale),
      .deq_ld_vscale(gate_deq_ld_vscale),
      .deq_ld_bfmt(gate_deq_ld_bfmt),
      .deq_ld_hd(gate_deq_ld_hd),
      .deq_fault_valid(gate_deq_fault_valid),
      .deq_fault_tag(gate_deq_fault_tag),
      .deq_fault_code(gate_deq_fault_code),
      .deq_live_q(gate_deq_live_q),
      .deq_state_q(gate_deq_state_q),
      .deq_bank_next_q(gate_deq_bank_next_q),
      .deq_bank_busy_q(gate_deq_bank_busy_q),
      .deq_bank_free_ptr_q(gate_deq_bank_free_ptr_q),
      .deq_cur_slot_q(gate_deq_cur_slot_q),
      .deq_cur_tag_q(gate_deq_cur_tag_q),
      .deq_cur_hd_q(gate_deq_cur_hd_q),
      .deq_cur_rows_q(gate_deq_cur_rows_q),
      .deq_cur_qaddr_q(gate_deq_cur_qaddr_q),
      .deq_cur_aux_q(gate_deq_cur_aux_q),
      .deq_cur_scale_due_q(gate_deq_cur_scale_due_q),
      .deq_cur_mask_due_q(gate_deq_cur_mask_due_q),
      .deq_cur_maddr_q(gate_deq_cur_maddr_q),
      .deq_cur_mlen_q(gate_deq_cur_mlen_q),
      .deq_cur_freq_due_q(gate_deq_cur_freq_due_q),
      .deq_cur_faddr_q(gate_deq_cur_faddr_q),
      .deq_cur_flen_q(gate_deq_cur_flen_q),
      .deq_cur_cap_due_q(gate_deq_cur_cap_due_q),
      .deq_cur_slope_due_q(gate_deq_cur_slope_due_q),
      .deq_cur_laddr_q(gate_deq_cur_laddr_q),
      .deq_cur_sbeat_q(gate_deq_cur_sbeat_q),
      .deq_cur_slen_q(gate_deq_cur_slen_q),
      .deq_cur_row_q(gate_deq_cur_row_q),
      .deq_err_seen_q(gate_deq_err_seen_q),
      .deq_arvalid_q(gate_deq_arvalid_q),
      .deq_araddr_q(gate_deq_araddr_q),
      .deq_arlen_q(gate_deq_arlen_q),
      .deq_slot_valid_q(gate_deq_slot_valid_q),
      .deq_slot_closed_q(gate_deq_slot_closed_q),
      .deq_slot_wr_q(gate_deq_slot_wr_q),
      .deq_slot_rd_q(gate_deq_slot_rd_q),
      .deq_beat_q(gate_deq_beat_q),
      .deq_we_q(gate_deq_we_q),
      .deq_f_we_q(gate_deq_f_we_q),
      .deq_map_we_q(gate_deq_map_we_q),
      .deq_wbank_q(gate_deq_wbank_q),
      .deq_wrow_q(gate_deq_wrow_q),
      .deq_wbeat_q(gate_deq_wbeat_q),
      .deq_cfg_we_q(gate_deq_cfg_we_q),
      .deq_cfg_bank_q(gate_deq_cfg_bank_q),
      .deq_cfg_mode_q(gate_deq_cfg_mode_q),
      .deq_cfg_dim_q(gate_deq_cfg_dim_q),
      .deq_cfg_hd_q(gate_deq_cfg_hd_q),
      .deq_cfg_kfirst_q(gate_deq_cfg_kfirst_q),
      .deq_cfg_tree_q(gate_deq_cfg_tree_q),
      .deq_cfg_prefix_q(gate_deq_cfg_prefix_q),
      .deq_cfg_tsize_q(gate_deq_cfg_tsize_q),
      .deq_cfg_alibi_q(gate_deq_cfg_alibi_q),
      .deq_wdata_q(gate_deq_wdata_q),
      .deq_wnonfinite_q(gate_deq_wnonfinite_q),
      .deq_loaded_q(gate_deq_loaded_q),
      .deq_ld_tag_q(gate_deq_ld_tag_q),
      .deq_ld_dtype_q(gate_deq_ld_dtype_q),
      .deq_ld_smode_q(gate_deq_ld_smode_q),
      .deq_ld_smscale_q(gate_deq_ld_smscale_q),
      .deq_ld_kscale_q(gate_deq_ld_kscale_q),
      .deq_ld_vscale_q(gate_deq_ld_vscale_q),
      .deq_ld_bfmt_q(gate_deq_ld_bfmt_q),
      .deq_ld_hd_q(gate_deq_ld_hd_q),
      .deq_fault_valid_q(gate_deq_fault_valid_q),
      .deq_fault_tag_q(gate_deq_fault_tag_q),
      .deq_fault_code_q(gate_deq_fault_code_q),
      .\deq_slot_tag_q[0] (gate_deq_slot_tag_q_0_),
      .\deq_slot_tag_q[1] (gate_deq_slot_tag_q_1_),
      .\deq_slot_bank_q[0] (gate_deq_slot_bank_q_0_),
      .\deq_slot_bank_q[1] (gate_deq_slot_bank_q_1_),
      .\deq_slot_depth_q[0] (gate_deq_slot_depth_q_0_),
      .\deq_slot_depth_q[1] (gate_deq_slot_depth_q_1_),
      .\deq_slot_issued_q[0] (gate_deq_slot_issued_q_0_),
      .\deq_slot_issued_q[1] (gate_deq_slot_issued_q_1_),
      .\deq_slot_done_q[0] (gate_deq_slot_done_q_0_),
      .\deq_slot_done_q[1] (gate_deq_slot_done_q_1_),
      .\u_burst_fifo.count_q (gate_u_burst_fifo_count_q),
      .\u_burst_fifo.rd_ptr_q (gate_u_burst_fifo_rd_ptr_q),
      .\u_burst_fifo.wr_ptr_q (gate_u_burst_fifo_wr_ptr_q),
      .\u_burst_fifo.mem_q[0] (gate_u_burst_fifo_mem_q_0_),
      .\u_burst_fifo.mem_q[1] (gate_u_burst_fifo_mem_q_1_),
      .\u_burst_fifo.mem_q[2] (gate_u_burst_fifo_mem_q_2_),
      .\u_burst_fifo.mem_q[3] (gate_u_burst_fifo_mem_q_3_),
      .\u_burst_fifo.mem_q[4] (gate_u_burst_fifo_mem_q_4_),
      .\u_burst_fifo.mem_q[5] (gate_u_burst_fifo_mem_q_5_),
      .\u_burst_fifo.mem_q[6] (gate_u_burst_fifo_mem_q_6_),
      .\u_burst_fifo.mem_q[7] (gate_u_burst_fifo_mem_q_7_),
      .\u_burst_fifo.mem_q[8] (gate_u_burst_fifo_mem_q_8_),
      .\u_burst_fifo.mem_q[9] (gate_u_burst_fifo_mem_q_9_),
      .\u_burst_fifo.mem_q[10] (gate_u_burst_fifo_mem_q_10_),
      .\u_burst_fifo.mem_q[11] (gate_u_burst_fifo_mem_q_11_),
      .\u_burst_fifo.mem_q[12] (gate_u_burst_fifo_mem_q_12_),
      .\u_burst_fifo.mem_q[13] (gate_u_burst_fifo_mem_q_13_),
      .\u_burst_fifo.mem_q[14] (gate_u_burst_fifo_mem_q_14_),
      .\u_burst_fifo.mem_q[15] (gate_u_burst_fifo_mem_q_15_),
      .\deq_slot_vscale_q[0] (gate_deq_slot_vscale_q_0_),
      .\deq_slot_vscale_q[1] (gate_deq_slot_vscale_q_1_),
      .\deq_slot_kscale_q[0] (gate_deq_slot_kscale_q_0_),
      .\deq_slot_kscale_q[1] (gate_deq_slot_kscale_q_1_),
      .\deq_slot_smscale_q[0] (gate_deq_slot_smscale_q_0_),
      .\deq_slot_smscale_q[1] (gate_deq_slot_smscale_q_1_),
      .\deq_slot_hd_q[0] (gate_deq_slot_hd_q_0_),
      .\deq_slot_hd_q[1] (gate_deq_slot_hd_q_1_),
      .\deq_slot_bfmt_q[0] (gate_deq_slot_bfmt_q_0_),
      .\deq_slot_bfmt_q[1] (gate_deq_slot_bfmt_q_1_),
      .\deq_slot_smode_q[0] (gate_deq_slot_smode_q_0_),
      .\deq_slot_smode_q[1] (gate_deq_slot_smode_q_1_),
      .\deq_slot_dtype_q[0] (gate_deq_slot_dtype_q_0_),
      .\deq_slot_dtype_q[1] (gate_deq_slot_dtype_q_1_)
  );

  // RESET FIRST, BOTH COPIES FROM THE SAME POWER-UP STATE
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
      assume (gold_deq_live_q == gate_deq_live_q);
      assume (gold_deq_state_q == gate_deq_state_q);
      assume (gold_deq_bank_next_q == gate_deq_bank_next_q);
      assume (gold_deq_bank_busy_q == gate_deq_bank_busy_q);
      assume (gold_deq_bank_free_ptr_q == gate_deq_bank_free_ptr_q);
      assume (gold_deq_cur_slot_q == gate_deq_cur_slot_q);
      assume (gold_deq_cur_tag_q == gate_deq_cur_tag_q);
      assume (gold_deq_cur_hd_q == gate_deq_cur_hd_q);
      assume (gold_deq_cur_rows_q == gate_deq_cur_rows_q);
      assume (gold_deq_cur_qaddr_q == gate_deq_cur_qaddr_q);
      assume (gold_deq_cur_aux_q == gate_deq_cur_aux_q);
      assume (gold_deq_cur_scale_due_q == gate_deq_cur_scale_due_q);
      assume (gold_deq_cur_mask_due_q == gate_deq_cur_mask_due_q);
      assume (gold_deq_cur_maddr_q == gate_deq_cur_maddr_q);
      assume (gold_deq_cur_mlen_q == gate_deq_cur_mlen_q);
      assume (gold_deq_cur_faddr_q == gate_deq_cur_faddr_q);
      assume (gold_deq_cur_flen_q == gate_deq_cur_flen_q);
      assume (gold_deq_cur_cap_due_q == gate_deq_cur_cap_due_q);
      assume (gold_deq_cur_slope_due_q == gate_deq_cur_slope_due_q);
      assume (gold_deq_cur_laddr_q == gate_deq_cur_laddr_q);
      assume (gold_deq_cur_sbeat_q == gate_deq_cur_sbeat_q);
      assume (gold_deq_cur_slen_q == gate_deq_cur_slen_q);
      assume (gold_deq_cur_row_q == gate_deq_cur_row_q);
      assume (gold_deq_err_seen_q == gate_deq_err_seen_q);
      assume (gold_deq_arvalid_q == gate_deq_arvalid_q);
      assume (gold_deq_araddr_q == gate_deq_araddr_q);
      assume (gold_deq_arlen_q == gate_deq_arlen_q);
      assume (gold_deq_slot_valid_q == gate_deq_slot_valid_q);
      assume (gold_deq_slot_closed_q == gate_deq_slot_closed_q);
      assume (gold_deq_slot_wr_q == gate_deq_slot_wr_q);
      assume (gold_deq_slot_rd_q == gate_deq_slot_rd_q);
      assume (gold_deq_beat_q == gate_deq_beat_q);
      assume (gold_deq_we_q == gate_deq_we_q);
      assume (gold_deq_f_we_q == gate_deq_f_we_q);
      assume (gold_deq_map_we_q == gate_deq_map_we_q);
      assume (gold_deq_wbank_q == gate_deq_wbank_q);
      assume (gold_deq_wrow_q == gate_deq_wrow_q);
      assume (gold_deq_wbeat_q == gate_deq_wbeat_q);
      assume (gold_deq_cfg_we_q == gate_deq_cfg_we_q);
      assume (gold_deq_cfg_bank_q == gate_deq_cfg_bank_q);
      assume (gold_deq_cfg_mode_q == gate_deq_cfg_mode_q);
      assume (gold_deq_cfg_dim_q == gate_deq_cfg_dim_q);
      assume (gold_deq_cfg_hd_q == gate_deq_cfg_hd_q);
      assume (gold_deq_cfg_kfirst_q == gate_deq_cfg_kfirst_q);
      assume (gold_deq_cfg_tree_q == gate_deq_cfg_tree_q);
      assume (gold_deq_cfg_prefix_q == gate_deq_cfg_prefix_q);
      assume (gold_deq_cfg_tsize_q == gate_deq_cfg_tsize_q);
      assume (gold_deq_cfg_alibi_q == gate_deq_cfg_alibi_q);
      assume (gold_deq_wdata_q == gate_deq_wdata_q);
      assume (gold_deq_wnonfinite_q == gate_deq_wnonfinite_q);
      assume (gold_deq_loaded_q == gate_deq_loaded_q);
      assume (gold_deq_ld_tag_q == gate_deq_ld_tag_q);
      assume (gold_deq_ld_dtype_q == gate_deq_ld_dtype_q);
      assume (gold_deq_ld_smode_q == gate_deq_ld_smode_q);
      assume (gold_deq_ld_smscale_q == gate_deq_ld_smscale_q);
      assume (gold_deq_ld_kscale_q == gate_deq_ld_kscale_q);
      assume (gold_deq_ld_vscale_q == gate_deq_ld_vscale_q);
      assume (gold_deq_ld_bfmt_q == gate_deq_ld_bfmt_q);
      assume (gold_deq_ld_hd_q == gate_deq_ld_hd_q);
      assume (gold_deq_fault_valid_q == gate_deq_fault_valid_q);
      assume (gold_deq_fault_tag_q == gate_deq_fault_tag_q);
      assume (gold_deq_fault_code_q == gate_deq_fault_code_q);
      assume (gold_deq_slot_tag_q_0_ == gate_deq_slot_tag_q_0_);
      assume (gold_deq_slot_tag_q_1_ == gate_deq_slot_tag_q_1_);
      assume (gold_deq_slot_bank_q_0_ == gate_deq_slot_bank_q_0_);
      assume (gold_deq_slot_bank_q_1_ == gate_deq_slot_bank_q_1_);
      assume (gold_deq_slot_depth_q_0_ == gate_deq_slot_depth_q_0_);
      assume (gold_deq_slot_depth_q_1_ == gate_deq_slot_depth_q_1_);
      assume (gold_deq_slot_issued_q_0_ == gate_deq_slot_issued_q_0_);
      assume (gold_deq_slot_issued_q_1_ == gate_deq_slot_issued_q_1_);
      assume (gold_deq_slot_done_q_0_ == gate_deq_slot_done_q_0_);
      assume (gold_deq_slot_done_q_1_ == gate_deq_slot_done_q_1_);
      assume (gold_u_burst_fifo_count_q == gate_u_burst_fifo_count_q);
      assume (gold_u_burst_fifo_rd_ptr_q == gate_u_burst_fifo_rd_ptr_q);
      assume (gold_u_burst_fifo_wr_ptr_q == gate_u_burst_fifo_wr_ptr_q);
      assume (gold_u_burst_fifo_mem_q_0_ == gate_u_burst_fifo_mem_q_0_);
      assume (gold_u_burst_fifo_mem_q_1_ == gate_u_burst_fifo_mem_q_1_);
      assume (gold_u_burst_fifo_mem_q_2_ == gate_u_burst_fifo_mem_q_2_);
      assume (gold_u_burst_fifo_mem_q_3_ == gate_u_burst_fifo_mem_q_3_);
      assume (gold_u_burst_fifo_mem_q_4_ == gate_u_burst_fifo_mem_q_4_);
      assume (gold_u_burst_fifo_mem_q_5_ == gate_u_burst_fifo_mem_q_5_);
      assume (gold_u_burst_fifo_mem_q_6_ == gate_u_burst_fifo_mem_q_6_);
      assume (gold_u_burst_fifo_mem_q_7_ == gate_u_burst_fifo_mem_q_7_);
      assume (gold_u_burst_fifo_mem_q_8_ == gate_u_burst_fifo_mem_q_8_);
      assume (gold_u_burst_fifo_mem_q_9_ == gate_u_burst_fifo_mem_q_9_);
      assume (gold_u_burst_fifo_mem_q_10_ == gate_u_burst_fifo_mem_q_10_);
      assume (gold_u_burst_fifo_mem_q_11_ == gate_u_burst_fifo_mem_q_11_);
      assume (gold_u_burst_fifo_mem_q_12_ == gate_u_burst_fifo_mem_q_12_);
      assume (gold_u_burst_fifo_mem_q_13_ == gate_u_burst_fifo_mem_q_13_);
      assume (gold_u_burst_fifo_mem_q_14_ == gate_u_burst_fifo_mem_q_14_);
      assume (gold_u_burst_fifo_mem_q_15_ == gate_u_burst_fifo_mem_q_15_);
      assume (gold_deq_slot_vscale_q_0_ == gate_deq_slot_vscale_q_0_);
      assume (gold_deq_slot_vscale_q_1_ == gate_deq_slot_vscale_q_1_);
      assume (gold_deq_slot_kscale_q_0_ == gate_deq_slot_kscale_q_0_);
      assume (gold_deq_slot_kscale_q_1_ == gate_deq_slot_kscale_q_1_);
      assume (gold_deq_slot_smscale_q_0_ == gate_deq_slot_smscale_q_0_);
      assume (gold_deq_slot_smscale_q_1_ == gate_deq_slot_smscale_q_1_);
      assume (gold_deq_slot_hd_q_0_ == gate_deq_slot_hd_q_0_);
      assume (gold_deq_slot_hd_q_1_ == gate_deq_slot_hd_q_1_);
      assume (gold_deq_slot_bfmt_q_0_ == gate_deq_slot_bfmt_q_0_);
      assume (gold_deq_slot_bfmt_q_1_ == gate_deq_slot_bfmt_q_1_);
      assume (gold_deq_slot_smode_q_0_ == gate_deq_slot_smode_q_0_);
      assume (gold_deq_slot_smode_q_1_ == gate_deq_slot_smode_q_1_);
      assume (gold_deq_slot_dtype_q_0_ == gate_deq_slot_dtype_q_0_);
      assume (gold_deq_slot_dtype_q_1_ == gate_deq_slot_dtype_q_1_);
    end
  end

  // OUTPUTS AND REGISTERS
  // Every output and register agrees, except the frequency flag outside ST_ISSUE.
  always @(*) begin
    if (started_q) begin
      assert (gold_deq_rec_pop == gate_deq_rec_pop);
      assert (gold_deq_m_arvalid == gate_deq_m_arvalid);
      assert (gold_deq_m_araddr == gate_deq_m_araddr);
      assert (gold_deq_m_arlen == gate_deq_m_arlen);
      assert (gold_deq_q_we == gate_deq_q_we);
      assert (gold_deq_q_bank == gate_deq_q_bank);
      assert (gold_deq_q_row == gate_deq_q_row);
      assert (gold_deq_q_beat == gate_deq_q_beat);
      assert (gold_deq_q_data == gate_deq_q_data);
      assert (gold_deq_q_nonfinite == gate_deq_q_nonfinite);
      assert (gold_deq_q_loaded == gate_deq_q_loaded);
      assert (gold_deq_rope_cfg_we == gate_deq_rope_cfg_we);
      assert (gold_deq_rope_cfg_bank == gate_deq_rope_cfg_bank);
      assert (gold_deq_rope_cfg_mode == gate_deq_rope_cfg_mode);
      assert (gold_deq_rope_cfg_dim == gate_deq_rope_cfg_dim);
      assert (gold_deq_rope_cfg_hd == gate_deq_rope_cfg_hd);
      assert (gold_deq_rope_cfg_kfirst == gate_deq_rope_cfg_kfirst);
      assert (gold_deq_rope_cfg_tree == gate_deq_rope_cfg_tree);
      assert (gold_deq_rope_cfg_prefix == gate_deq_rope_cfg_prefix);
      assert (gold_deq_rope_cfg_tsize == gate_deq_rope_cfg_tsize);
      assert (gold_deq_rope_cfg_alibi == gate_deq_rope_cfg_alibi);
      assert (gold_deq_rope_f_we == gate_deq_rope_f_we);
      assert (gold_deq_rope_f_bank == gate_deq_rope_f_bank);
      assert (gold_deq_rope_f_beat == gate_deq_rope_f_beat);
      assert (gold_deq_rope_f_data == gate_deq_rope_f_data);
      assert (gold_deq_rope_map_we == gate_deq_rope_map_we);
      assert (gold_deq_rope_map_bank == gate_deq_rope_map_bank);
      assert (gold_deq_rope_map_beat == gate_deq_rope_map_beat);
      assert (gold_deq_rope_map_data == gate_deq_rope_map_data);
      assert (gold_deq_pop_slot == gate_deq_pop_slot);
      assert (gold_deq_pop_reads == gate_deq_pop_reads);
      assert (gold_deq_pop_word == gate_deq_pop_word);
      assert (gold_deq_rsp_ok == gate_deq_rsp_ok);
      assert (gold_deq_rsp_mask == gate_deq_rsp_mask);
      assert (gold_deq_rsp_cap == gate_deq_rsp_cap);
      assert (gold_deq_rsp_slope == gate_deq_rsp_slope);
      assert (gold_deq_rsp_slot == gate_deq_rsp_slot);
      assert (gold_deq_rsp_bank == gate_deq_rsp_bank);
      assert (gold_deq_rsp_beat == gate_deq_rsp_beat);
      assert (gold_deq_done == gate_deq_done);
      assert (gold_deq_done_slot == gate_deq_done_slot);
      assert (gold_deq_done_bank == gate_deq_done_bank);
      assert (gold_deq_ld_tag == gate_deq_ld_tag);
      assert (gold_deq_ld_dtype == gate_deq_ld_dtype);
      assert (gold_deq_ld_smode == gate_deq_ld_smode);
      assert (gold_deq_ld_smscale == gate_deq_ld_smscale);
      assert (gold_deq_ld_kscale == gate_deq_ld_kscale);
      assert (gold_deq_ld_vscale == gate_deq_ld_vscale);
      assert (gold_deq_ld_bfmt == gate_deq_ld_bfmt);
      assert (gold_deq_ld_hd == gate_deq_ld_hd);
      assert (gold_deq_fault_valid == gate_deq_fault_valid);
      assert (gold_deq_fault_tag == gate_deq_fault_tag);
      assert (gold_deq_fault_code == gate_deq_fault_code);
      assert (gold_deq_live_q == gate_deq_live_q);
      assert (gold_deq_state_q == gate_deq_state_q);
      assert (gold_deq_bank_next_q == gate_deq_bank_next_q);
      assert (gold_deq_bank_busy_q == gate_deq_bank_busy_q);
      assert (gold_deq_bank_free_ptr_q == gate_deq_bank_free_ptr_q);
      assert (gold_deq_cur_slot_q == gate_deq_cur_slot_q);
      assert (gold_deq_cur_tag_q == gate_deq_cur_tag_q);
      assert (gold_deq_cur_hd_q == gate_deq_cur_hd_q);
      assert (gold_deq_cur_rows_q == gate_deq_cur_rows_q);
      assert (gold_deq_cur_qaddr_q == gate_deq_cur_qaddr_q);
      assert (gold_deq_cur_aux_q == gate_deq_cur_aux_q);
      assert (gold_deq_cur_scale_due_q == gate_deq_cur_scale_due_q);
      assert (gold_deq_cur_mask_due_q == gate_deq_cur_mask_due_q);
      assert (gold_deq_cur_maddr_q == gate_deq_cur_maddr_q);
      assert (gold_deq_cur_mlen_q == gate_deq_cur_mlen_q);
      assert (gold_deq_cur_faddr_q == gate_deq_cur_faddr_q);
      assert (gold_deq_cur_flen_q == gate_deq_cur_flen_q);
      assert (gold_deq_cur_cap_due_q == gate_deq_cur_cap_due_q);
      assert (gold_deq_cur_slope_due_q == gate_deq_cur_slope_due_q);
      assert (gold_deq_cur_laddr_q == gate_deq_cur_laddr_q);
      assert (gold_deq_cur_sbeat_q == gate_deq_cur_sbeat_q);
      assert (gold_deq_cur_slen_q == gate_deq_cur_slen_q);
      assert (gold_deq_cur_row_q == gate_deq_cur_row_q);
      assert (gold_deq_err_seen_q == gate_deq_err_seen_q);
      assert (gold_deq_arvalid_q == gate_deq_arvalid_q);
      assert (gold_deq_araddr_q == gate_deq_araddr_q);
      assert (gold_deq_arlen_q == gate_deq_arlen_q);
      assert (gold_deq_slot_valid_q == gate_deq_slot_valid_q);
      assert (gold_deq_slot_closed_q == gate_deq_slot_closed_q);
      assert (gold_deq_slot_wr_q == gate_deq_slot_wr_q);
      assert (gold_deq_slot_rd_q == gate_deq_slot_rd_q);
      assert (gold_deq_beat_q == gate_deq_beat_q);
      assert (gold_deq_we_q == gate_deq_we_q);
      assert (gold_deq_f_we_q == gate_deq_f_we_q);
      assert (gold_deq_map_we_q == gate_deq_map_we_q);
      assert (gold_deq_wbank_q == gate_deq_wbank_q);
      assert (gold_deq_wrow_q == gate_deq_wrow_q);
      assert (gold_deq_wbeat_q == gate_deq_wbeat_q);
      assert (gold_deq_cfg_we_q == gate_deq_cfg_we_q);
      assert (gold_deq_cfg_bank_q == gate_deq_cfg_bank_q);
      assert (gold_deq_cfg_mode_q == gate_deq_cfg_mode_q);
      assert (gold_deq_cfg_dim_q == gate_deq_cfg_dim_q);
      assert (gold_deq_cfg_hd_q == gate_deq_cfg_hd_q);
      assert (gold_deq_cfg_kfirst_q == gate_deq_cfg_kfirst_q);
      assert (gold_deq_cfg_tree_q == gate_deq_cfg_tree_q);
      assert (gold_deq_cfg_prefix_q == gate_deq_cfg_prefix_q);
      assert (gold_deq_cfg_tsize_q == gate_deq_cfg_tsize_q);
      assert (gold_deq_cfg_alibi_q == gate_deq_cfg_alibi_q);
      assert (gold_deq_wdata_q == gate_deq_wdata_q);
      assert (gold_deq_wnonfinite_q == gate_deq_wnonfinite_q);
      assert (gold_deq_loaded_q == gate_deq_loaded_q);
      assert (gold_deq_ld_tag_q == gate_deq_ld_tag_q);
      assert (gold_deq_ld_dtype_q == gate_deq_ld_dtype_q);
      assert (gold_deq_ld_smode_q == gate_deq_ld_smode_q);
      assert (gold_deq_ld_smscale_q == gate_deq_ld_smscale_q);
      assert (gold_deq_ld_kscale_q == gate_deq_ld_kscale_q);
      assert (gold_deq_ld_vscale_q == gate_deq_ld_vscale_q);
      assert (gold_deq_ld_bfmt_q == gate_deq_ld_bfmt_q);
      assert (gold_deq_ld_hd_q == gate_deq_ld_hd_q);
      assert (gold_deq_fault_valid_q == gate_deq_fault_valid_q);
      assert (gold_deq_fault_tag_q == gate_deq_fault_tag_q);
      assert (gold_deq_fault_code_q == gate_deq_fault_code_q);
      assert (gold_deq_slot_tag_q_0_ == gate_deq_slot_tag_q_0_);
      assert (gold_deq_slot_tag_q_1_ == gate_deq_slot_tag_q_1_);
      assert (gold_deq_slot_bank_q_0_ == gate_deq_slot_bank_q_0_);
      assert (gold_deq_slot_bank_q_1_ == gate_deq_slot_bank_q_1_);
      assert (gold_deq_slot_depth_q_0_ == gate_deq_slot_depth_q_0_);
      assert (gold_deq_slot_depth_q_1_ == gate_deq_slot_depth_q_1_);
      assert (gold_deq_slot_issued_q_0_ == gate_deq_slot_issued_q_0_);
      assert (gold_deq_slot_issued_q_1_ == gate_deq_slot_issued_q_1_);
      assert (gold_deq_slot_done_q_0_ == gate_deq_slot_done_q_0_);
      assert (gold_deq_slot_done_q_1_ == gate_deq_slot_done_q_1_);
      assert (gold_u_burst_fifo_count_q == gate_u_burst_fifo_count_q);
      assert (gold_u_burst_fifo_rd_ptr_q == gate_u_burst_fifo_rd_ptr_q);
      assert (gold_u_burst_fifo_wr_ptr_q == gate_u_burst_fifo_wr_ptr_q);
      assert (gold_u_burst_fifo_mem_q_0_ == gate_u_burst_fifo_mem_q_0_);
      assert (gold_u_burst_fifo_mem_q_1_ == gate_u_burst_fifo_mem_q_1_);
      assert (gold_u_burst_fifo_mem_q_2_ == gate_u_burst_fifo_mem_q_2_);
      assert (gold_u_burst_fifo_mem_q_3_ == gate_u_burst_fifo_mem_q_3_);
      assert (gold_u_burst_fifo_mem_q_4_ == gate_u_burst_fifo_mem_q_4_);
      assert (gold_u_burst_fifo_mem_q_5_ == gate_u_burst_fifo_mem_q_5_);
      assert (gold_u_burst_fifo_mem_q_6_ == gate_u_burst_fifo_mem_q_6_);
      assert (gold_u_burst_fifo_mem_q_7_ == gate_u_burst_fifo_mem_q_7_);
      assert (gold_u_burst_fifo_mem_q_8_ == gate_u_burst_fifo_mem_q_8_);
      assert (gold_u_burst_fifo_mem_q_9_ == gate_u_burst_fifo_mem_q_9_);
      assert (gold_u_burst_fifo_mem_q_10_ == gate_u_burst_fifo_mem_q_10_);
      assert (gold_u_burst_fifo_mem_q_11_ == gate_u_burst_fifo_mem_q_11_);
      assert (gold_u_burst_fifo_mem_q_12_ == gate_u_burst_fifo_mem_q_12_);
      assert (gold_u_burst_fifo_mem_q_13_ == gate_u_burst_fifo_mem_q_13_);
      assert (gold_u_burst_fifo_mem_q_14_ == gate_u_burst_fifo_mem_q_14_);
      assert (gold_u_burst_fifo_mem_q_15_ == gate_u_burst_fifo_mem_q_15_);
      assert (gold_deq_slot_vscale_q_0_ == gate_deq_slot_vscale_q_0_);
      assert (gold_deq_slot_vscale_q_1_ == gate_deq_slot_vscale_q_1_);
      assert (gold_deq_slot_kscale_q_0_ == gate_deq_slot_kscale_q_0_);
      assert (gold_deq_slot_kscale_q_1_ == gate_deq_slot_kscale_q_1_);
      assert (gold_deq_slot_smscale_q_0_ == gate_deq_slot_smscale_q_0_);
      assert (gold_deq_slot_smscale_q_1_ == gate_deq_slot_smscale_q_1_);
      assert (gold_deq_slot_hd_q_0_ == gate_deq_slot_hd_q_0_);
      assert (gold_deq_slot_hd_q_1_ == gate_deq_slot_hd_q_1_);
      assert (gold_deq_slot_bfmt_q_0_ == gate_deq_slot_bfmt_q_0_);
      assert (gold_deq_slot_bfmt_q_1_ == gate_deq_slot_bfmt_q_1_);
      assert (gold_deq_slot_smode_q_0_ == gate_deq_slot_smode_q_0_);
      assert (gold_deq_slot_smode_q_1_ == gate_deq_slot_smode_q_1_);
      assert (gold_deq_slot_dtype_q_0_ == gate_deq_slot_dtype_q_0_);
      assert (gold_deq_slot_dtype_q_1_ == gate_deq_slot_dtype_q_1_);
      if (gold_deq_state_q == ST_ISSUE) assert (gold_deq_cur_freq_due_q == gate_deq_cur_freq_due_q);
    end
  end

endmodule
