// Proof harness of the logit bank writes: bank n mod 2, settings first, after the free pulse of pass n - 2.
module hh_deq_logit_prove #(
    parameter NUM_ROWS  = 8,
    parameter DOT_WIDTH = 128
) (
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
    kvf_v_bscale
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input seq_deq_rec_valid;
  input [REC_W-1:0] seq_deq_rec;
  input mp_deq_arready;
  input mp_deq_rvalid;
  input [M_DATA_W-1:0] mp_deq_rdata;
  input [1:0] mp_deq_rresp;
  input mp_deq_rlast;
  input score_bank_free;
  input logit_bank_free;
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

  wire deq_q_loaded;
  wire deq_logit_cfg_we;
  wire deq_logit_cfg_bank;
  wire deq_logit_cap_we;
  wire deq_logit_cap_bank;
  wire [NUM_ROWS-1:0] deq_logit_slope_we;
  wire deq_logit_slope_bank;
  wire [NUM_ROWS-1:0] deq_logit_qpos_we;
  wire deq_logit_qpos_bank;

  // The whole of hh_deq is taken, because hh_deq_logit writes whenever its pass
  // completes and the wait for a free bank is made in hh_deq_qload. Outputs that
  // reach no logit write are left open.
  hh_deq #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cmd_abort            (cmd_abort),
      .seq_deq_rec_valid    (seq_deq_rec_valid),
      .deq_rec_pop          (),
      .seq_deq_rec          (seq_deq_rec),
      .deq_m_arvalid        (),
      .mp_deq_arready       (mp_deq_arready),
      .deq_m_araddr         (),
      .deq_m_arlen          (),
      .mp_deq_rvalid        (mp_deq_rvalid),
      .mp_deq_rdata         (mp_deq_rdata),
      .mp_deq_rresp         (mp_deq_rresp),
      .mp_deq_rlast         (mp_deq_rlast),
      .deq_q_we             (),
      .deq_q_bank           (),
      .deq_q_row            (),
      .deq_q_beat           (),
      .deq_q_data           (),
      .deq_q_nonfinite      (),
      .deq_q_loaded         (deq_q_loaded),
      .score_bank_free      (score_bank_free),
      .deq_tree_we          (),
      .deq_tree_bank        (),
      .deq_tree_bitmap      (),
      .deq_tree_lo          (),
      .deq_rope_cfg_we      (),
      .deq_rope_cfg_bank    (),
      .deq_rope_cfg_mode    (),
      .deq_rope_cfg_dim     (),
      .deq_rope_cfg_hd      (),
      .deq_rope_cfg_kfirst  (),
      .deq_rope_cfg_tree    (),
      .deq_rope_cfg_prefix  (),
      .deq_rope_cfg_tsize   (),
      .deq_rope_cfg_alibi   (),
      .deq_rope_f_we        (),
      .deq_rope_f_bank      (),
      .deq_rope_f_beat      (),
      .deq_rope_f_data      (),
      .deq_rope_map_we      (),
      .deq_rope_map_bank    (),
      .deq_rope_map_beat    (),
      .deq_rope_map_data    (),
      .deq_logit_cfg_we     (deq_logit_cfg_we),
      .deq_logit_cfg_bank   (deq_logit_cfg_bank),
      .deq_logit_cfg_softcap(),
      .deq_logit_cfg_alibi  (),
      .deq_logit_cap_we     (deq_logit_cap_we),
      .deq_logit_cap_bank   (deq_logit_cap_bank),
      .deq_logit_cap        (),
      .deq_logit_slope_we   (deq_logit_slope_we),
      .deq_logit_slope_bank (deq_logit_slope_bank),
      .deq_logit_slope      (),
      .deq_logit_qpos_we    (deq_logit_qpos_we),
      .deq_logit_qpos_bank  (deq_logit_qpos_bank),
      .deq_logit_qpos       (),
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
      .deq_k_valid          (),
      .deq_k_kind           (),
      .deq_k_tag            (),
      .deq_k_pos            (),
      .deq_k_chunk          (),
      .deq_k_last           (),
      .deq_k_elem           (),
      .deq_k_scale          (),
      .deq_k_nonfinite      (),
      .deq_v_valid          (),
      .deq_v_chunk          (),
      .deq_v_elem           (),
      .deq_v_scale          (),
      .deq_v_nonfinite      (),
      .deq_fault_valid      (),
      .deq_fault_tag        (),
      .deq_fault_code       ()
  );

  // REFERENCE
  // Written from the bank rule of the architecture note (Logit soft cap and bias),
  // not from the RTL. Passes are numbered in credit order (deq_q_loaded), and the
  // pass being written is the next one to earn its credit. Pass n writes bank
  // n mod 2, its settings first and once, and only in cycles after the free pulse
  // of pass n - 2, the pass that last used the bank. Free pulses count passes in
  // the same order.
  wire rows_we = (deq_logit_slope_we != {NUM_ROWS{1'b0}}) ||
      (deq_logit_qpos_we != {NUM_ROWS{1'b0}});
  wire any_write = deq_logit_cfg_we || deq_logit_cap_we || rows_we;

  reg [2:0] load_count_q;  // credits
  reg [2:0] free_count_q;  // free pulses

  always @(posedge clk) begin
    if (!rst_n) begin
      load_count_q  <= 3'd0;
      free_count_q  <= 3'd0;
    end else begin
      if (deq_q_loaded) begin
        load_count_q <= load_count_q + 3'd1;
      end
      if (logit_bank_free) begin
        free_count_q <= free_count_q + 3'd1;
      end
    end
  end

  wire [2:0] held_passes = load_count_q - free_count_q;
  wire pass_bank = load_count_q[0];

  // FREE PULSES
  // hh_logit pulses logit_bank_free once per END that leaves it, in pass order
  // (the hh_logit proof), and the gate lets a START in only after its pass's
  // credit. A pulse therefore names a credited pass not yet freed. Nothing else
  // is assumed of it, nor of the records, the M port, the aborts or the streams.
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    assume (started_q || !rst_n);
    if (rst_n && logit_bank_free) assume (held_passes != 3'd0);
  end

`ifdef REACH
  // COVER
  reg [1:0] free_delay_q;
  reg loaded_q;
  reg quiet_q;  // no abort and no read error so far

  always @(posedge clk) begin
    if (!rst_n) begin
      free_delay_q <= 2'b00;
      loaded_q <= 1'b0;
      quiet_q <= 1'b1;
    end else begin
      free_delay_q <= {free_delay_q[0], logit_bank_free};
      loaded_q <= deq_q_loaded;
      if ((cmd_abort != {NUM_TAGS{1'b0}}) || (mp_deq_rvalid && mp_deq_rresp[1])) quiet_q <= 1'b0;
    end
  end

  wire full_write = deq_logit_cfg_we && deq_logit_cap_we && rows_we && quiet_q;

  always @(posedge clk) begin
    if (started_q && rst_n) begin
      // Pass 2 writes everything two cycles after the free pulse of pass 0, while
      // pass 1 holds the other bank
      cover (full_write && free_delay_q[1] && (load_count_q == 3'd2) && (held_passes == 3'd1));
      // Credits and settings in consecutive cycles
      cover (deq_q_loaded && loaded_q);
    end
  end
`else
  // PROPERTIES
  always @(*) begin
    if (rst_n && started_q) begin
      // Every write goes to the bank of its pass
      if (deq_logit_cfg_we) assert (deq_logit_cfg_bank == pass_bank);
      if (deq_logit_cap_we) assert (deq_logit_cap_bank == pass_bank);
      if (deq_logit_slope_we != {NUM_ROWS{1'b0}}) assert (deq_logit_slope_bank == pass_bank);
      if (deq_logit_qpos_we != {NUM_ROWS{1'b0}}) assert (deq_logit_qpos_bank == pass_bank);
      // No write or credit before the free pulse of pass n - 2
      if (any_write || deq_q_loaded) assert (held_passes <= 3'd1);
      // CAP, slopes and positions only with the settings
      if (deq_logit_cap_we || rows_we) assert (deq_logit_cfg_we);
      // The bank is written in the cycle of the pass's credit
      assert (deq_q_loaded == deq_logit_cfg_we);
    end
  end
`endif

endmodule
