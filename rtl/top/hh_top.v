// Paged-KV attention engine.
module hh_top #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
    clk,
    rst_n,

    axl_awvalid,
    axl_awready,
    axl_awaddr,
    axl_wvalid,
    axl_wready,
    axl_wdata,
    axl_wstrb,
    axl_bvalid,
    axl_bready,
    axl_bresp,
    axl_arvalid,
    axl_arready,
    axl_araddr,
    axl_rvalid,
    axl_rready,
    axl_rdata,
    axl_rresp,
    irq,

    axk_arvalid,
    axk_arready,
    axk_araddr,
    axk_arid,
    axk_arlen,
    axk_arsize,
    axk_arburst,
    axk_rvalid,
    axk_rready,
    axk_rid,
    axk_rdata,
    axk_rresp,
    axk_rlast,

    axv_arvalid,
    axv_arready,
    axv_araddr,
    axv_arid,
    axv_arlen,
    axv_arsize,
    axv_arburst,
    axv_rvalid,
    axv_rready,
    axv_rid,
    axv_rdata,
    axv_rresp,
    axv_rlast,

    axm_awvalid,
    axm_awready,
    axm_awaddr,
    axm_awid,
    axm_awlen,
    axm_awsize,
    axm_awburst,
    axm_wvalid,
    axm_wready,
    axm_wdata,
    axm_wstrb,
    axm_wlast,
    axm_bvalid,
    axm_bready,
    axm_bid,
    axm_bresp,
    axm_arvalid,
    axm_arready,
    axm_araddr,
    axm_arid,
    axm_arlen,
    axm_arsize,
    axm_arburst,
    axm_rvalid,
    axm_rready,
    axm_rid,
    axm_rdata,
    axm_rresp,
    axm_rlast
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  input clk;
  input rst_n;

  // REGISTER PORT
  input axl_awvalid;
  output axl_awready;
  input [AXL_ADDR_W-1:0] axl_awaddr;
  input axl_wvalid;
  output axl_wready;
  input [AXL_DATA_W-1:0] axl_wdata;
  input [AXL_DATA_W/8-1:0] axl_wstrb;
  output axl_bvalid;
  input axl_bready;
  output [1:0] axl_bresp;
  input axl_arvalid;
  output axl_arready;
  input [AXL_ADDR_W-1:0] axl_araddr;
  output axl_rvalid;
  input axl_rready;
  output [AXL_DATA_W-1:0] axl_rdata;
  output [1:0] axl_rresp;
  output irq;

  // K PORT
  output axk_arvalid;
  input axk_arready;
  output [ADDR_W-1:0] axk_araddr;
  output [KV_ID_W-1:0] axk_arid;
  output [AXI_LEN_W-1:0] axk_arlen;
  output [2:0] axk_arsize;
  output [1:0] axk_arburst;
  input axk_rvalid;
  output axk_rready;
  input [KV_ID_W-1:0] axk_rid;
  input [KV_DATA_W-1:0] axk_rdata;
  input [1:0] axk_rresp;
  input axk_rlast;

  // V PORT
  output axv_arvalid;
  input axv_arready;
  output [ADDR_W-1:0] axv_araddr;
  output [KV_ID_W-1:0] axv_arid;
  output [AXI_LEN_W-1:0] axv_arlen;
  output [2:0] axv_arsize;
  output [1:0] axv_arburst;
  input axv_rvalid;
  output axv_rready;
  input [KV_ID_W-1:0] axv_rid;
  input [KV_DATA_W-1:0] axv_rdata;
  input [1:0] axv_rresp;
  input axv_rlast;

  // M PORT
  output axm_awvalid;
  input axm_awready;
  output [ADDR_W-1:0] axm_awaddr;
  output [M_ID_W-1:0] axm_awid;
  output [AXI_LEN_W-1:0] axm_awlen;
  output [2:0] axm_awsize;
  output [1:0] axm_awburst;
  output axm_wvalid;
  input axm_wready;
  output [M_DATA_W-1:0] axm_wdata;
  output [M_STRB_W-1:0] axm_wstrb;
  output axm_wlast;
  input axm_bvalid;
  output axm_bready;
  input [M_ID_W-1:0] axm_bid;
  input [1:0] axm_bresp;
  output axm_arvalid;
  input axm_arready;
  output [ADDR_W-1:0] axm_araddr;
  output [M_ID_W-1:0] axm_arid;
  output [AXI_LEN_W-1:0] axm_arlen;
  output [2:0] axm_arsize;
  output [1:0] axm_arburst;
  input axm_rvalid;
  output axm_rready;
  input [M_ID_W-1:0] axm_rid;
  input [M_DATA_W-1:0] axm_rdata;
  input [1:0] axm_rresp;
  input axm_rlast;

  // RESET
  wire rst_n_sync;
  wire rst_port_n;

  // COMMAND PATH
  wire [1:0] cmd_port_mode;
  wire [NUM_TAGS-1:0] cmd_abort;
  wire cmd_job_valid;
  wire seq_job_ready;
  wire [JOB_W-1:0] cmd_job;
  wire [ADDR_W-1:0] cmd_kpool_base;
  wire [ADDR_W-1:0] cmd_vpool_base;
  wire [PAGE_W-1:0] cmd_pool_pages;
  wire [31:0] cmd_page_stride;
  wire [ADDR_W-1:0] cmd_kscale_base;
  wire [ADDR_W-1:0] cmd_vscale_base;
  wire [31:0] cmd_scale_stride;
  wire cmd_done_ready;

  // FAULT REPORTS
  wire bt_fault_valid;
  wire [TAG_W-1:0] bt_fault_tag;
  wire [CODE_W-1:0] bt_fault_code;
  wire kvf_fault_valid;
  wire [TAG_W-1:0] kvf_fault_tag;
  wire [CODE_W-1:0] kvf_fault_code;
  wire deq_fault_valid;
  wire [TAG_W-1:0] deq_fault_tag;
  wire [CODE_W-1:0] deq_fault_code;
  wire mrg_fault_valid;
  wire [TAG_W-1:0] mrg_fault_tag;
  wire [CODE_W-1:0] mrg_fault_code;

  // M-PORT CLIENTS
  wire cmd_m_arvalid;
  wire mp_cmd_arready;
  wire [ADDR_W-1:0] cmd_m_araddr;
  wire [AXI_LEN_W-1:0] cmd_m_arlen;
  wire mp_cmd_rvalid;
  wire [M_DATA_W-1:0] mp_cmd_rdata;
  wire [1:0] mp_cmd_rresp;
  wire mp_cmd_rlast;
  wire cmd_m_awvalid;
  wire mp_cmd_awready;
  wire [ADDR_W-1:0] cmd_m_awaddr;
  wire [AXI_LEN_W-1:0] cmd_m_awlen;
  wire cmd_m_wvalid;
  wire mp_cmd_wready;
  wire [M_DATA_W-1:0] cmd_m_wdata;
  wire [M_STRB_W-1:0] cmd_m_wstrb;
  wire cmd_m_wlast;
  wire mp_cmd_bvalid;
  wire [1:0] mp_cmd_bresp;

  wire bt_m_arvalid;
  wire mp_bt_arready;
  wire [ADDR_W-1:0] bt_m_araddr;
  wire [AXI_LEN_W-1:0] bt_m_arlen;
  wire mp_bt_rvalid;
  wire [M_DATA_W-1:0] mp_bt_rdata;
  wire [1:0] mp_bt_rresp;
  wire mp_bt_rlast;

  wire deq_m_arvalid;
  wire mp_deq_arready;
  wire [ADDR_W-1:0] deq_m_araddr;
  wire [AXI_LEN_W-1:0] deq_m_arlen;
  wire mp_deq_rvalid;
  wire [M_DATA_W-1:0] mp_deq_rdata;
  wire [1:0] mp_deq_rresp;
  wire mp_deq_rlast;

  wire kvf_m_arvalid;
  wire mp_kvf_arready;
  wire [ADDR_W-1:0] kvf_m_araddr;
  wire [AXI_LEN_W-1:0] kvf_m_arlen;
  wire mp_kvf_rvalid;
  wire [M_DATA_W-1:0] mp_kvf_rdata;
  wire [1:0] mp_kvf_rresp;
  wire mp_kvf_rlast;

  wire mrg_m_arvalid;
  wire mp_mrg_arready;
  wire [ADDR_W-1:0] mrg_m_araddr;
  wire [AXI_LEN_W-1:0] mrg_m_arlen;
  wire mp_mrg_rvalid;
  wire [M_DATA_W-1:0] mp_mrg_rdata;
  wire [1:0] mp_mrg_rresp;
  wire mp_mrg_rlast;
  wire mrg_m_awvalid;
  wire mp_mrg_awready;
  wire [ADDR_W-1:0] mrg_m_awaddr;
  wire [AXI_LEN_W-1:0] mrg_m_awlen;
  wire mrg_m_wvalid;
  wire mp_mrg_wready;
  wire [M_DATA_W-1:0] mrg_m_wdata;
  wire [M_STRB_W-1:0] mrg_m_wstrb;
  wire mrg_m_wlast;
  wire mp_mrg_bvalid;
  wire [1:0] mp_mrg_bresp;

  wire [15:0] mp_outst_rd;
  wire [15:0] mp_outst_wr;

  // K/V PORTS BEFORE THE GUARDS
  wire kvf_k_arvalid;
  wire kg_arready;
  wire [ADDR_W-1:0] kvf_k_araddr;
  wire [KV_ID_W-1:0] kvf_k_arid;
  wire [AXI_LEN_W-1:0] kvf_k_arlen;
  wire kg_rvalid;
  wire [KV_ID_W-1:0] kg_rid;
  wire [KV_DATA_W-1:0] kg_rdata;
  wire [1:0] kg_rresp;
  wire kg_rlast;
  wire kvf_k_rready;
  wire kvf_v_arvalid;
  wire vg_arready;
  wire [ADDR_W-1:0] kvf_v_araddr;
  wire [KV_ID_W-1:0] kvf_v_arid;
  wire [AXI_LEN_W-1:0] kvf_v_arlen;
  wire vg_rvalid;
  wire [KV_ID_W-1:0] vg_rid;
  wire [KV_DATA_W-1:0] vg_rdata;
  wire [1:0] vg_rresp;
  wire vg_rlast;
  wire kvf_v_rready;
  wire [5:0] kvf_outst_k;
  wire [5:0] kvf_outst_v;

  // FRONT END
  wire seq_walk_valid;
  wire bt_walk_ready;
  wire [WALK_W-1:0] seq_walk;
  wire bt_page_valid;
  wire kvf_page_ready;
  wire [PAGE_ENTRY_W-1:0] bt_page;

  // PASS RECORDS
  wire seq_kvf_rec_valid;
  wire kvf_rec_pop;
  wire [REC_W-1:0] seq_kvf_rec;
  wire seq_deq_rec_valid;
  wire deq_rec_pop;
  wire [REC_W-1:0] seq_deq_rec;
  wire seq_score_rec_valid;
  wire score_rec_pop;
  wire [REC_W-1:0] seq_score_rec;
  wire seq_wgt_rec_valid;
  wire wgt_rec_pop;
  wire [REC_W-1:0] seq_wgt_rec;
  wire seq_out_rec_valid;
  wire out_rec_pop;
  wire [REC_W-1:0] seq_out_rec;
  wire seq_mrg_rec_valid;
  wire mrg_rec_pop;
  wire [REC_W-1:0] seq_mrg_rec;

  // KEY AND VALUE STREAMS
  wire kvf_k_valid;
  wire [KIND_W-1:0] kvf_k_kind;
  wire [TAG_W-1:0] kvf_k_tag;
  wire [POS_W-1:0] kvf_k_pos;
  wire kvf_k_chunk;
  wire kvf_k_last;
  wire [DOT_WIDTH*16-1:0] kvf_k_data;
  wire [FP32_W-1:0] kvf_k_scale;
  wire [BSCALE_W-1:0] kvf_k_bscale;
  wire kvf_v_valid;
  wire kvf_v_chunk;
  wire [DOT_WIDTH*16-1:0] kvf_v_data;
  wire [FP32_W-1:0] kvf_v_scale;
  wire [BSCALE_W-1:0] kvf_v_bscale;

  wire deq_k_valid;
  wire [KIND_W-1:0] deq_k_kind;
  wire [TAG_W-1:0] deq_k_tag;
  wire [POS_W-1:0] deq_k_pos;
  wire deq_k_chunk;
  wire deq_k_last;
  wire [DOT_WIDTH*DEC_W-1:0] deq_k_elem;
  wire [FP32_W-1:0] deq_k_scale;
  wire deq_k_nonfinite;
  wire deq_v_valid;
  wire deq_v_chunk;
  wire [DOT_WIDTH*DEC_W-1:0] deq_v_elem;
  wire [FP32_W-1:0] deq_v_scale;
  wire deq_v_nonfinite;

  // QUERY LOAD
  wire deq_q_we;
  wire deq_q_bank;
  wire [ROW_W-1:0] deq_q_row;
  wire [QBEAT_W-1:0] deq_q_beat;
  wire [M_DATA_W-1:0] deq_q_data;
  wire deq_q_nonfinite;
  wire deq_q_loaded;
  wire score_bank_free;
  wire [NUM_ROWS-1:0] deq_tree_we;
  wire deq_tree_bank;
  wire [NUM_ROWS*MASK_WORD_W-1:0] deq_tree_bitmap;
  wire [NUM_ROWS*POS_W-1:0] deq_tree_lo;

  // ROTATION BANKS
  wire deq_rope_cfg_we;
  wire deq_rope_cfg_bank;
  wire [RMODE_W-1:0] deq_rope_cfg_mode;
  wire [RDIM_W-1:0] deq_rope_cfg_dim;
  wire [HD_W-1:0] deq_rope_cfg_hd;
  wire [POS_W-1:0] deq_rope_cfg_kfirst;
  wire deq_rope_cfg_tree;
  wire [POS_W-1:0] deq_rope_cfg_prefix;
  wire [TSIZE_W-1:0] deq_rope_cfg_tsize;
  wire deq_rope_cfg_alibi;
  wire deq_rope_f_we;
  wire deq_rope_f_bank;
  wire [ROPE_FBEAT_W-1:0] deq_rope_f_beat;
  wire [M_DATA_W-1:0] deq_rope_f_data;
  wire deq_rope_map_we;
  wire deq_rope_map_bank;
  wire [ROPE_MBEAT_W-1:0] deq_rope_map_beat;
  wire [M_DATA_W-1:0] deq_rope_map_data;

  // LOGIT BANKS
  wire deq_logit_cfg_we;
  wire deq_logit_cfg_bank;
  wire deq_logit_cfg_softcap;
  wire deq_logit_cfg_alibi;
  wire deq_logit_cap_we;
  wire deq_logit_cap_bank;
  wire [FP32_W-1:0] deq_logit_cap;
  wire [NUM_ROWS-1:0] deq_logit_slope_we;
  wire deq_logit_slope_bank;
  wire [NUM_ROWS*FP32_W-1:0] deq_logit_slope;
  wire [NUM_ROWS-1:0] deq_logit_qpos_we;
  wire deq_logit_qpos_bank;
  wire [NUM_ROWS*POS_W-1:0] deq_logit_qpos;
  wire logit_bank_free;

  // ROTATED KEYS
  wire rope_k_valid;
  wire [KIND_W-1:0] rope_k_kind;
  wire [TAG_W-1:0] rope_k_tag;
  wire [POS_W-1:0] rope_k_pos;
  wire [POS_W-1:0] rope_k_position;
  wire rope_k_chunk;
  wire rope_k_last;
  wire [DOT_WIDTH*KEY_W-1:0] rope_k_elem;
  wire [FP32_W-1:0] rope_k_scale;
  wire rope_k_nonfinite;

  // SCORES
  wire score_valid;
  wire [KIND_W-1:0] score_kind;
  wire [TAG_W-1:0] score_tag;
  wire [NUM_ROWS*FP32_W-1:0] score_s;
  wire [NUM_ROWS-1:0] score_attend;
  wire [NUM_ROWS-1:0] score_qnonfinite;
  wire score_knonfinite;
  wire [POS_W-1:0] score_position;

  // CAPPED AND BIASED SCORES
  wire logit_valid;
  wire [KIND_W-1:0] logit_kind;
  wire [TAG_W-1:0] logit_tag;
  wire [NUM_ROWS*FP32_W-1:0] logit_s;
  wire [NUM_ROWS-1:0] logit_attend;
  wire [NUM_ROWS-1:0] logit_qnonfinite;
  wire logit_knonfinite;

  // WEIGHTS
  wire wgt_valid;
  wire [KIND_W-1:0] wgt_kind;
  wire [TAG_W-1:0] wgt_tag;
  wire [1:0] wgt_sub;
  wire [1:0] wgt_sub_b;
  wire [NUM_ROWS*OP_W-1:0] wgt_op;
  wire [NUM_ROWS-1:0] wgt_attend;
  wire [NUM_ROWS*FP32_W-1:0] wgt_w;
  wire [NUM_ROWS*FP32_W-1:0] wgt_omw;

  // STATE READ-OUT
  wire out_rd_valid;
  wire mrg_rd_ready;
  wire [KIND_W-1:0] out_rd_kind;
  wire [TAG_W-1:0] out_rd_tag;
  wire [ROW_W-1:0] out_rd_row;
  wire [SLICE_W-1:0] out_rd_slice;
  wire out_rd_last;
  wire [RD_LANES*FP32_W-1:0] out_rd_data;
  wire [FP32_W-1:0] out_rd_s;
  wire [FP32_W-1:0] out_rd_lnw;
  wire out_rd_empty;
  wire out_rd_poison;
  wire out_release;

  // JOB DONE
  wire mrg_done_valid;
  wire [TAG_W-1:0] mrg_done_tag;
  wire mrg_done_nonfinite;

  // RESET SYNCHRONIZER
  hh_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_in_n  (rst_n),
      .rst_out_n (rst_n_sync),
      .rst_port_n(rst_port_n)
  );

  // COMMAND AND REGISTERS
  hh_cmd #(
      .NUM_ROWS(NUM_ROWS)
  ) u_cmd (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .axl_awvalid       (axl_awvalid),
      .axl_awready       (axl_awready),
      .axl_awaddr        (axl_awaddr),
      .axl_wvalid        (axl_wvalid),
      .axl_wready        (axl_wready),
      .axl_wdata         (axl_wdata),
      .axl_wstrb         (axl_wstrb),
      .axl_bvalid        (axl_bvalid),
      .axl_bready        (axl_bready),
      .axl_bresp         (axl_bresp),
      .axl_arvalid       (axl_arvalid),
      .axl_arready       (axl_arready),
      .axl_araddr        (axl_araddr),
      .axl_rvalid        (axl_rvalid),
      .axl_rready        (axl_rready),
      .axl_rdata         (axl_rdata),
      .axl_rresp         (axl_rresp),
      .irq               (irq),
      .cmd_port_mode     (cmd_port_mode),
      .cmd_m_arvalid     (cmd_m_arvalid),
      .mp_cmd_arready    (mp_cmd_arready),
      .cmd_m_araddr      (cmd_m_araddr),
      .cmd_m_arlen       (cmd_m_arlen),
      .mp_cmd_rvalid     (mp_cmd_rvalid),
      .mp_cmd_rdata      (mp_cmd_rdata),
      .mp_cmd_rresp      (mp_cmd_rresp),
      .mp_cmd_rlast      (mp_cmd_rlast),
      .cmd_m_awvalid     (cmd_m_awvalid),
      .mp_cmd_awready    (mp_cmd_awready),
      .cmd_m_awaddr      (cmd_m_awaddr),
      .cmd_m_awlen       (cmd_m_awlen),
      .cmd_m_wvalid      (cmd_m_wvalid),
      .mp_cmd_wready     (mp_cmd_wready),
      .cmd_m_wdata       (cmd_m_wdata),
      .cmd_m_wstrb       (cmd_m_wstrb),
      .cmd_m_wlast       (cmd_m_wlast),
      .mp_cmd_bvalid     (mp_cmd_bvalid),
      .mp_cmd_bresp      (mp_cmd_bresp),
      .cmd_job_valid     (cmd_job_valid),
      .seq_job_ready     (seq_job_ready),
      .cmd_job           (cmd_job),
      .cmd_abort         (cmd_abort),
      .cmd_kpool_base    (cmd_kpool_base),
      .cmd_vpool_base    (cmd_vpool_base),
      .cmd_pool_pages    (cmd_pool_pages),
      .cmd_page_stride   (cmd_page_stride),
      .cmd_kscale_base   (cmd_kscale_base),
      .cmd_vscale_base   (cmd_vscale_base),
      .cmd_scale_stride  (cmd_scale_stride),
      .bt_fault_valid    (bt_fault_valid),
      .bt_fault_tag      (bt_fault_tag),
      .bt_fault_code     (bt_fault_code),
      .kvf_fault_valid   (kvf_fault_valid),
      .kvf_fault_tag     (kvf_fault_tag),
      .kvf_fault_code    (kvf_fault_code),
      .deq_fault_valid   (deq_fault_valid),
      .deq_fault_tag     (deq_fault_tag),
      .deq_fault_code    (deq_fault_code),
      .mrg_fault_valid   (mrg_fault_valid),
      .mrg_fault_tag     (mrg_fault_tag),
      .mrg_fault_code    (mrg_fault_code),
      .mrg_done_valid    (mrg_done_valid),
      .cmd_done_ready    (cmd_done_ready),
      .mrg_done_tag      (mrg_done_tag),
      .mrg_done_nonfinite(mrg_done_nonfinite),
      .kvf_outst_k       (kvf_outst_k),
      .kvf_outst_v       (kvf_outst_v),
      .mp_outst_rd       (mp_outst_rd),
      .mp_outst_wr       (mp_outst_wr)
  );

  // M-PORT ARBITER
  hh_mport u_mport (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .port_mode     (cmd_port_mode),
      .cmd_m_arvalid (cmd_m_arvalid),
      .mp_cmd_arready(mp_cmd_arready),
      .cmd_m_araddr  (cmd_m_araddr),
      .cmd_m_arlen   (cmd_m_arlen),
      .mp_cmd_rvalid (mp_cmd_rvalid),
      .mp_cmd_rdata  (mp_cmd_rdata),
      .mp_cmd_rresp  (mp_cmd_rresp),
      .mp_cmd_rlast  (mp_cmd_rlast),
      .cmd_m_awvalid (cmd_m_awvalid),
      .mp_cmd_awready(mp_cmd_awready),
      .cmd_m_awaddr  (cmd_m_awaddr),
      .cmd_m_awlen   (cmd_m_awlen),
      .cmd_m_wvalid  (cmd_m_wvalid),
      .mp_cmd_wready (mp_cmd_wready),
      .cmd_m_wdata   (cmd_m_wdata),
      .cmd_m_wstrb   (cmd_m_wstrb),
      .cmd_m_wlast   (cmd_m_wlast),
      .mp_cmd_bvalid (mp_cmd_bvalid),
      .mp_cmd_bresp  (mp_cmd_bresp),
      .bt_m_arvalid  (bt_m_arvalid),
      .mp_bt_arready (mp_bt_arready),
      .bt_m_araddr   (bt_m_araddr),
      .bt_m_arlen    (bt_m_arlen),
      .mp_bt_rvalid  (mp_bt_rvalid),
      .mp_bt_rdata   (mp_bt_rdata),
      .mp_bt_rresp   (mp_bt_rresp),
      .mp_bt_rlast   (mp_bt_rlast),
      .deq_m_arvalid (deq_m_arvalid),
      .mp_deq_arready(mp_deq_arready),
      .deq_m_araddr  (deq_m_araddr),
      .deq_m_arlen   (deq_m_arlen),
      .mp_deq_rvalid (mp_deq_rvalid),
      .mp_deq_rdata  (mp_deq_rdata),
      .mp_deq_rresp  (mp_deq_rresp),
      .mp_deq_rlast  (mp_deq_rlast),
      .kvf_m_arvalid (kvf_m_arvalid),
      .mp_kvf_arready(mp_kvf_arready),
      .kvf_m_araddr  (kvf_m_araddr),
      .kvf_m_arlen   (kvf_m_arlen),
      .mp_kvf_rvalid (mp_kvf_rvalid),
      .mp_kvf_rdata  (mp_kvf_rdata),
      .mp_kvf_rresp  (mp_kvf_rresp),
      .mp_kvf_rlast  (mp_kvf_rlast),
      .mrg_m_arvalid (mrg_m_arvalid),
      .mp_mrg_arready(mp_mrg_arready),
      .mrg_m_araddr  (mrg_m_araddr),
      .mrg_m_arlen   (mrg_m_arlen),
      .mp_mrg_rvalid (mp_mrg_rvalid),
      .mp_mrg_rdata  (mp_mrg_rdata),
      .mp_mrg_rresp  (mp_mrg_rresp),
      .mp_mrg_rlast  (mp_mrg_rlast),
      .mrg_m_awvalid (mrg_m_awvalid),
      .mp_mrg_awready(mp_mrg_awready),
      .mrg_m_awaddr  (mrg_m_awaddr),
      .mrg_m_awlen   (mrg_m_awlen),
      .mrg_m_wvalid  (mrg_m_wvalid),
      .mp_mrg_wready (mp_mrg_wready),
      .mrg_m_wdata   (mrg_m_wdata),
      .mrg_m_wstrb   (mrg_m_wstrb),
      .mrg_m_wlast   (mrg_m_wlast),
      .mp_mrg_bvalid (mp_mrg_bvalid),
      .mp_mrg_bresp  (mp_mrg_bresp),
      .mp_awvalid    (axm_awvalid),
      .mg_awready    (axm_awready),
      .mp_awaddr     (axm_awaddr),
      .mp_awid       (axm_awid),
      .mp_awlen      (axm_awlen),
      .mp_wvalid     (axm_wvalid),
      .mg_wready     (axm_wready),
      .mp_wdata      (axm_wdata),
      .mp_wstrb      (axm_wstrb),
      .mp_wlast      (axm_wlast),
      .mg_bvalid     (axm_bvalid),
      .mg_bid        (axm_bid),
      .mg_bresp      (axm_bresp),
      .mp_arvalid    (axm_arvalid),
      .mg_arready    (axm_arready),
      .mp_araddr     (axm_araddr),
      .mp_arid       (axm_arid),
      .mp_arlen      (axm_arlen),
      .mg_rvalid     (axm_rvalid),
      .mg_rid        (axm_rid),
      .mg_rdata      (axm_rdata),
      .mg_rresp      (axm_rresp),
      .mg_rlast      (axm_rlast),
      .mp_outst_rd   (mp_outst_rd),
      .mp_outst_wr   (mp_outst_wr)
  );

  // K AND V PORT GUARDS
  hh_rd_guard #(
      .ID_W  (KV_ID_W),
      .DATA_W(KV_DATA_W)
  ) u_k_rd_guard (
      .port_mode  (cmd_port_mode),
      .in_arvalid (kvf_k_arvalid),
      .in_arready (kg_arready),
      .in_araddr  (kvf_k_araddr),
      .in_arid    (kvf_k_arid),
      .in_arlen   (kvf_k_arlen),
      .in_rvalid  (kg_rvalid),
      .in_rid     (kg_rid),
      .in_rdata   (kg_rdata),
      .in_rresp   (kg_rresp),
      .in_rlast   (kg_rlast),
      .in_rready  (kvf_k_rready),
      .out_arvalid(axk_arvalid),
      .out_arready(axk_arready),
      .out_araddr (axk_araddr),
      .out_arid   (axk_arid),
      .out_arlen  (axk_arlen),
      .out_rvalid (axk_rvalid),
      .out_rready (axk_rready),
      .out_rid    (axk_rid),
      .out_rdata  (axk_rdata),
      .out_rresp  (axk_rresp),
      .out_rlast  (axk_rlast)
  );

  hh_rd_guard #(
      .ID_W  (KV_ID_W),
      .DATA_W(KV_DATA_W)
  ) u_v_rd_guard (
      .port_mode  (cmd_port_mode),
      .in_arvalid (kvf_v_arvalid),
      .in_arready (vg_arready),
      .in_araddr  (kvf_v_araddr),
      .in_arid    (kvf_v_arid),
      .in_arlen   (kvf_v_arlen),
      .in_rvalid  (vg_rvalid),
      .in_rid     (vg_rid),
      .in_rdata   (vg_rdata),
      .in_rresp   (vg_rresp),
      .in_rlast   (vg_rlast),
      .in_rready  (kvf_v_rready),
      .out_arvalid(axv_arvalid),
      .out_arready(axv_arready),
      .out_araddr (axv_araddr),
      .out_arid   (axv_arid),
      .out_arlen  (axv_arlen),
      .out_rvalid (axv_rvalid),
      .out_rready (axv_rready),
      .out_rid    (axv_rid),
      .out_rdata  (axv_rdata),
      .out_rresp  (axv_rresp),
      .out_rlast  (axv_rlast)
  );

  // FIXED BURST ATTRIBUTES
  assign axk_arsize  = KV_ARSIZE;
  assign axk_arburst = AXI_BURST_INCR;
  assign axv_arsize  = KV_ARSIZE;
  assign axv_arburst = AXI_BURST_INCR;
  assign axm_arsize  = M_AXSIZE;
  assign axm_arburst = AXI_BURST_INCR;
  assign axm_awsize  = M_AXSIZE;
  assign axm_awburst = AXI_BURST_INCR;

  // M-port responses are always taken once the engine is out of reset.
  assign axm_rready  = rst_port_n;
  assign axm_bready  = rst_port_n;

  // SEQUENCER
  hh_seq #(
      .NUM_ROWS(NUM_ROWS)
  ) u_seq (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .cmd_abort          (cmd_abort),
      .cmd_job_valid      (cmd_job_valid),
      .seq_job_ready      (seq_job_ready),
      .cmd_job            (cmd_job),
      .seq_walk_valid     (seq_walk_valid),
      .bt_walk_ready      (bt_walk_ready),
      .seq_walk           (seq_walk),
      .seq_kvf_rec_valid  (seq_kvf_rec_valid),
      .kvf_rec_pop        (kvf_rec_pop),
      .seq_kvf_rec        (seq_kvf_rec),
      .seq_deq_rec_valid  (seq_deq_rec_valid),
      .deq_rec_pop        (deq_rec_pop),
      .seq_deq_rec        (seq_deq_rec),
      .seq_score_rec_valid(seq_score_rec_valid),
      .score_rec_pop      (score_rec_pop),
      .seq_score_rec      (seq_score_rec),
      .seq_wgt_rec_valid  (seq_wgt_rec_valid),
      .wgt_rec_pop        (wgt_rec_pop),
      .seq_wgt_rec        (seq_wgt_rec),
      .seq_out_rec_valid  (seq_out_rec_valid),
      .out_rec_pop        (out_rec_pop),
      .seq_out_rec        (seq_out_rec),
      .seq_mrg_rec_valid  (seq_mrg_rec_valid),
      .mrg_rec_pop        (mrg_rec_pop),
      .seq_mrg_rec        (seq_mrg_rec)
  );

  // BLOCK-TABLE WALKER
  hh_bt #(
      .NUM_ROWS(NUM_ROWS)
  ) u_bt (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .cmd_abort     (cmd_abort),
      .cmd_pool_pages(cmd_pool_pages),
      .seq_walk_valid(seq_walk_valid),
      .bt_walk_ready (bt_walk_ready),
      .seq_walk      (seq_walk),
      .bt_m_arvalid  (bt_m_arvalid),
      .mp_bt_arready (mp_bt_arready),
      .bt_m_araddr   (bt_m_araddr),
      .bt_m_arlen    (bt_m_arlen),
      .mp_bt_rvalid  (mp_bt_rvalid),
      .mp_bt_rdata   (mp_bt_rdata),
      .mp_bt_rresp   (mp_bt_rresp),
      .mp_bt_rlast   (mp_bt_rlast),
      .bt_page_valid (bt_page_valid),
      .kvf_page_ready(kvf_page_ready),
      .bt_page       (bt_page),
      .bt_fault_valid(bt_fault_valid),
      .bt_fault_tag  (bt_fault_tag),
      .bt_fault_code (bt_fault_code)
  );

  // K/V FETCH
  hh_kvf #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_kvf (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .cmd_abort        (cmd_abort),
      .cmd_kpool_base   (cmd_kpool_base),
      .cmd_vpool_base   (cmd_vpool_base),
      .cmd_page_stride  (cmd_page_stride),
      .cmd_kscale_base  (cmd_kscale_base),
      .cmd_vscale_base  (cmd_vscale_base),
      .cmd_scale_stride (cmd_scale_stride),
      .seq_kvf_rec_valid(seq_kvf_rec_valid),
      .kvf_rec_pop      (kvf_rec_pop),
      .seq_kvf_rec      (seq_kvf_rec),
      .bt_page_valid    (bt_page_valid),
      .kvf_page_ready   (kvf_page_ready),
      .bt_page          (bt_page),
      .kvf_k_arvalid    (kvf_k_arvalid),
      .kg_arready       (kg_arready),
      .kvf_k_araddr     (kvf_k_araddr),
      .kvf_k_arid       (kvf_k_arid),
      .kvf_k_arlen      (kvf_k_arlen),
      .kg_rvalid        (kg_rvalid),
      .kvf_k_rready     (kvf_k_rready),
      .kg_rid           (kg_rid),
      .kg_rdata         (kg_rdata),
      .kg_rresp         (kg_rresp),
      .kg_rlast         (kg_rlast),
      .kvf_v_arvalid    (kvf_v_arvalid),
      .vg_arready       (vg_arready),
      .kvf_v_araddr     (kvf_v_araddr),
      .kvf_v_arid       (kvf_v_arid),
      .kvf_v_arlen      (kvf_v_arlen),
      .vg_rvalid        (vg_rvalid),
      .kvf_v_rready     (kvf_v_rready),
      .vg_rid           (vg_rid),
      .vg_rdata         (vg_rdata),
      .vg_rresp         (vg_rresp),
      .vg_rlast         (vg_rlast),
      .kvf_m_arvalid    (kvf_m_arvalid),
      .mp_kvf_arready   (mp_kvf_arready),
      .kvf_m_araddr     (kvf_m_araddr),
      .kvf_m_arlen      (kvf_m_arlen),
      .mp_kvf_rvalid    (mp_kvf_rvalid),
      .mp_kvf_rdata     (mp_kvf_rdata),
      .mp_kvf_rresp     (mp_kvf_rresp),
      .mp_kvf_rlast     (mp_kvf_rlast),
      .deq_q_loaded     (deq_q_loaded),
      .out_release      (out_release),
      .kvf_k_valid      (kvf_k_valid),
      .kvf_k_kind       (kvf_k_kind),
      .kvf_k_tag        (kvf_k_tag),
      .kvf_k_pos        (kvf_k_pos),
      .kvf_k_chunk      (kvf_k_chunk),
      .kvf_k_last       (kvf_k_last),
      .kvf_k_data       (kvf_k_data),
      .kvf_k_scale      (kvf_k_scale),
      .kvf_k_bscale     (kvf_k_bscale),
      .kvf_v_valid      (kvf_v_valid),
      .kvf_v_chunk      (kvf_v_chunk),
      .kvf_v_data       (kvf_v_data),
      .kvf_v_scale      (kvf_v_scale),
      .kvf_v_bscale     (kvf_v_bscale),
      .kvf_fault_valid  (kvf_fault_valid),
      .kvf_fault_tag    (kvf_fault_tag),
      .kvf_fault_code   (kvf_fault_code),
      .kvf_outst_k      (kvf_outst_k),
      .kvf_outst_v      (kvf_outst_v)
  );

  // DEQUANTIZATION AND QUERY LOAD
  hh_deq #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_deq (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .cmd_abort            (cmd_abort),
      .seq_deq_rec_valid    (seq_deq_rec_valid),
      .deq_rec_pop          (deq_rec_pop),
      .seq_deq_rec          (seq_deq_rec),
      .deq_m_arvalid        (deq_m_arvalid),
      .mp_deq_arready       (mp_deq_arready),
      .deq_m_araddr         (deq_m_araddr),
      .deq_m_arlen          (deq_m_arlen),
      .mp_deq_rvalid        (mp_deq_rvalid),
      .mp_deq_rdata         (mp_deq_rdata),
      .mp_deq_rresp         (mp_deq_rresp),
      .mp_deq_rlast         (mp_deq_rlast),
      .deq_q_we             (deq_q_we),
      .deq_q_bank           (deq_q_bank),
      .deq_q_row            (deq_q_row),
      .deq_q_beat           (deq_q_beat),
      .deq_q_data           (deq_q_data),
      .deq_q_nonfinite      (deq_q_nonfinite),
      .deq_q_loaded         (deq_q_loaded),
      .score_bank_free      (score_bank_free),
      .deq_tree_we          (deq_tree_we),
      .deq_tree_bank        (deq_tree_bank),
      .deq_tree_bitmap      (deq_tree_bitmap),
      .deq_tree_lo          (deq_tree_lo),
      .deq_rope_cfg_we      (deq_rope_cfg_we),
      .deq_rope_cfg_bank    (deq_rope_cfg_bank),
      .deq_rope_cfg_mode    (deq_rope_cfg_mode),
      .deq_rope_cfg_dim     (deq_rope_cfg_dim),
      .deq_rope_cfg_hd      (deq_rope_cfg_hd),
      .deq_rope_cfg_kfirst  (deq_rope_cfg_kfirst),
      .deq_rope_cfg_tree    (deq_rope_cfg_tree),
      .deq_rope_cfg_prefix  (deq_rope_cfg_prefix),
      .deq_rope_cfg_tsize   (deq_rope_cfg_tsize),
      .deq_rope_cfg_alibi   (deq_rope_cfg_alibi),
      .deq_rope_f_we        (deq_rope_f_we),
      .deq_rope_f_bank      (deq_rope_f_bank),
      .deq_rope_f_beat      (deq_rope_f_beat),
      .deq_rope_f_data      (deq_rope_f_data),
      .deq_rope_map_we      (deq_rope_map_we),
      .deq_rope_map_bank    (deq_rope_map_bank),
      .deq_rope_map_beat    (deq_rope_map_beat),
      .deq_rope_map_data    (deq_rope_map_data),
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
      .deq_logit_qpos       (deq_logit_qpos),
      .logit_bank_free      (logit_bank_free),
      .kvf_k_valid          (kvf_k_valid),
      .kvf_k_kind           (kvf_k_kind),
      .kvf_k_tag            (kvf_k_tag),
      .kvf_k_pos            (kvf_k_pos),
      .kvf_k_chunk          (kvf_k_chunk),
      .kvf_k_last           (kvf_k_last),
      .kvf_k_data           (kvf_k_data),
      .kvf_k_scale          (kvf_k_scale),
      .kvf_k_bscale         (kvf_k_bscale),
      .kvf_v_valid          (kvf_v_valid),
      .kvf_v_chunk          (kvf_v_chunk),
      .kvf_v_data           (kvf_v_data),
      .kvf_v_scale          (kvf_v_scale),
      .kvf_v_bscale         (kvf_v_bscale),
      .deq_k_valid          (deq_k_valid),
      .deq_k_kind           (deq_k_kind),
      .deq_k_tag            (deq_k_tag),
      .deq_k_pos            (deq_k_pos),
      .deq_k_chunk          (deq_k_chunk),
      .deq_k_last           (deq_k_last),
      .deq_k_elem           (deq_k_elem),
      .deq_k_scale          (deq_k_scale),
      .deq_k_nonfinite      (deq_k_nonfinite),
      .deq_v_valid          (deq_v_valid),
      .deq_v_chunk          (deq_v_chunk),
      .deq_v_elem           (deq_v_elem),
      .deq_v_scale          (deq_v_scale),
      .deq_v_nonfinite      (deq_v_nonfinite),
      .deq_fault_valid      (deq_fault_valid),
      .deq_fault_tag        (deq_fault_tag),
      .deq_fault_code       (deq_fault_code)
  );

  // KEY ROTATION
  // Every key item passes here. Keys of passes without RoPE leave in the same
  // cycle, widened to the key format with their values unchanged.
  hh_rope #(
      .DOT_WIDTH(DOT_WIDTH)
  ) u_rope (
      .clk                (clk),
      .rst_n              (rst_n_sync),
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
      .deq_k_valid        (deq_k_valid),
      .deq_k_kind         (deq_k_kind),
      .deq_k_tag          (deq_k_tag),
      .deq_k_pos          (deq_k_pos),
      .deq_k_chunk        (deq_k_chunk),
      .deq_k_last         (deq_k_last),
      .deq_k_elem         (deq_k_elem),
      .deq_k_scale        (deq_k_scale),
      .deq_k_nonfinite    (deq_k_nonfinite),
      .rope_k_valid       (rope_k_valid),
      .rope_k_kind        (rope_k_kind),
      .rope_k_tag         (rope_k_tag),
      .rope_k_pos         (rope_k_pos),
      .rope_k_position    (rope_k_position),
      .rope_k_chunk       (rope_k_chunk),
      .rope_k_last        (rope_k_last),
      .rope_k_elem        (rope_k_elem),
      .rope_k_scale       (rope_k_scale),
      .rope_k_nonfinite   (rope_k_nonfinite)
  );

  // SCORE ARRAY
  hh_score #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_score (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .seq_score_rec_valid(seq_score_rec_valid),
      .score_rec_pop      (score_rec_pop),
      .seq_score_rec      (seq_score_rec),
      .deq_q_we           (deq_q_we),
      .deq_q_bank         (deq_q_bank),
      .deq_q_row          (deq_q_row),
      .deq_q_beat         (deq_q_beat),
      .deq_q_data         (deq_q_data),
      .deq_q_nonfinite    (deq_q_nonfinite),
      .deq_tree_we        (deq_tree_we),
      .deq_tree_bank      (deq_tree_bank),
      .deq_tree_bitmap    (deq_tree_bitmap),
      .deq_tree_lo        (deq_tree_lo),
      .score_bank_free    (score_bank_free),
      .deq_k_valid        (rope_k_valid),
      .deq_k_kind         (rope_k_kind),
      .deq_k_tag          (rope_k_tag),
      .deq_k_pos          (rope_k_pos),
      .deq_k_position     (rope_k_position),
      .deq_k_chunk        (rope_k_chunk),
      .deq_k_last         (rope_k_last),
      .deq_k_elem         (rope_k_elem),
      .deq_k_scale        (rope_k_scale),
      .deq_k_nonfinite    (rope_k_nonfinite),
      .score_valid        (score_valid),
      .score_kind         (score_kind),
      .score_tag          (score_tag),
      .score_s            (score_s),
      .score_attend       (score_attend),
      .score_qnonfinite   (score_qnonfinite),
      .score_knonfinite   (score_knonfinite),
      .score_position     (score_position)
  );

  // SOFT CAP AND BIAS
  // Every score item passes here. Items of passes without logit leave in the
  // same cycle, unchanged.
  hh_logit #(
      .NUM_ROWS(NUM_ROWS)
  ) u_logit (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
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
      .deq_logit_qpos       (deq_logit_qpos),
      .logit_bank_free      (logit_bank_free),
      .score_valid          (score_valid),
      .score_kind           (score_kind),
      .score_tag            (score_tag),
      .score_s              (score_s),
      .score_attend         (score_attend),
      .score_qnonfinite     (score_qnonfinite),
      .score_knonfinite     (score_knonfinite),
      .score_position       (score_position),
      .logit_valid          (logit_valid),
      .logit_kind           (logit_kind),
      .logit_tag            (logit_tag),
      .logit_s              (logit_s),
      .logit_attend         (logit_attend),
      .logit_qnonfinite     (logit_qnonfinite),
      .logit_knonfinite     (logit_knonfinite)
  );

  // WEIGHT RECURRENCE
  hh_wgt #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_wgt (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .seq_wgt_rec_valid(seq_wgt_rec_valid),
      .wgt_rec_pop      (wgt_rec_pop),
      .seq_wgt_rec      (seq_wgt_rec),
      .score_valid      (logit_valid),
      .score_kind       (logit_kind),
      .score_tag        (logit_tag),
      .score_s          (logit_s),
      .score_attend     (logit_attend),
      .score_qnonfinite (logit_qnonfinite),
      .score_knonfinite (logit_knonfinite),
      .wgt_valid        (wgt_valid),
      .wgt_kind         (wgt_kind),
      .wgt_tag          (wgt_tag),
      .wgt_sub          (wgt_sub),
      .wgt_sub_b        (wgt_sub_b),
      .wgt_op           (wgt_op),
      .wgt_attend       (wgt_attend),
      .wgt_w            (wgt_w),
      .wgt_omw          (wgt_omw)
  );

  // OUTPUT ARRAY
  hh_out #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_out (
      .clk              (clk),
      .rst_n            (rst_n_sync),
      .seq_out_rec_valid(seq_out_rec_valid),
      .out_rec_pop      (out_rec_pop),
      .seq_out_rec      (seq_out_rec),
      .deq_v_valid      (deq_v_valid),
      .deq_v_chunk      (deq_v_chunk),
      .deq_v_elem       (deq_v_elem),
      .deq_v_scale      (deq_v_scale),
      .deq_v_nonfinite  (deq_v_nonfinite),
      .wgt_valid        (wgt_valid),
      .wgt_kind         (wgt_kind),
      .wgt_tag          (wgt_tag),
      .wgt_sub          (wgt_sub),
      .wgt_sub_b        (wgt_sub_b),
      .wgt_op           (wgt_op),
      .wgt_attend       (wgt_attend),
      .wgt_w            (wgt_w),
      .wgt_omw          (wgt_omw),
      .out_rd_valid     (out_rd_valid),
      .mrg_rd_ready     (mrg_rd_ready),
      .out_rd_kind      (out_rd_kind),
      .out_rd_tag       (out_rd_tag),
      .out_rd_row       (out_rd_row),
      .out_rd_slice     (out_rd_slice),
      .out_rd_last      (out_rd_last),
      .out_rd_data      (out_rd_data),
      .out_rd_s         (out_rd_s),
      .out_rd_lnw       (out_rd_lnw),
      .out_rd_empty     (out_rd_empty),
      .out_rd_poison    (out_rd_poison),
      .out_release      (out_release)
  );

  // MERGE AND WRITE-BACK
  hh_mrg #(
      .NUM_ROWS(NUM_ROWS)
  ) u_mrg (
      .clk               (clk),
      .rst_n             (rst_n_sync),
      .cmd_abort         (cmd_abort),
      .seq_mrg_rec_valid (seq_mrg_rec_valid),
      .mrg_rec_pop       (mrg_rec_pop),
      .seq_mrg_rec       (seq_mrg_rec),
      .out_rd_valid      (out_rd_valid),
      .mrg_rd_ready      (mrg_rd_ready),
      .out_rd_kind       (out_rd_kind),
      .out_rd_tag        (out_rd_tag),
      .out_rd_row        (out_rd_row),
      .out_rd_slice      (out_rd_slice),
      .out_rd_last       (out_rd_last),
      .out_rd_data       (out_rd_data),
      .out_rd_s          (out_rd_s),
      .out_rd_lnw        (out_rd_lnw),
      .out_rd_empty      (out_rd_empty),
      .out_rd_poison     (out_rd_poison),
      .mrg_m_arvalid     (mrg_m_arvalid),
      .mp_mrg_arready    (mp_mrg_arready),
      .mrg_m_araddr      (mrg_m_araddr),
      .mrg_m_arlen       (mrg_m_arlen),
      .mp_mrg_rvalid     (mp_mrg_rvalid),
      .mp_mrg_rdata      (mp_mrg_rdata),
      .mp_mrg_rresp      (mp_mrg_rresp),
      .mp_mrg_rlast      (mp_mrg_rlast),
      .mrg_m_awvalid     (mrg_m_awvalid),
      .mp_mrg_awready    (mp_mrg_awready),
      .mrg_m_awaddr      (mrg_m_awaddr),
      .mrg_m_awlen       (mrg_m_awlen),
      .mrg_m_wvalid      (mrg_m_wvalid),
      .mp_mrg_wready     (mp_mrg_wready),
      .mrg_m_wdata       (mrg_m_wdata),
      .mrg_m_wstrb       (mrg_m_wstrb),
      .mrg_m_wlast       (mrg_m_wlast),
      .mp_mrg_bvalid     (mp_mrg_bvalid),
      .mp_mrg_bresp      (mp_mrg_bresp),
      .mrg_done_valid    (mrg_done_valid),
      .cmd_done_ready    (cmd_done_ready),
      .mrg_done_tag      (mrg_done_tag),
      .mrg_done_nonfinite(mrg_done_nonfinite),
      .mrg_fault_valid   (mrg_fault_valid),
      .mrg_fault_tag     (mrg_fault_tag),
      .mrg_fault_code    (mrg_fault_code)
  );

endmodule
