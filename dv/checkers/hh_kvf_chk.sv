// Assertions bound into hh_kvf: AXI read rules, reorder-buffer ownership, gate and V timing.
module hh_kvf_chk #(
    parameter DOT_WIDTH = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [             3:0] cmd_abort,
    input logic                    kvf_k_arvalid,
    input logic                    kg_arready,
    input logic [            47:0] kvf_k_araddr,
    input logic [             4:0] kvf_k_arid,
    input logic [             7:0] kvf_k_arlen,
    input logic                    kg_rvalid,
    input logic                    kvf_k_rready,
    input logic [             4:0] kg_rid,
    input logic                    kg_rlast,
    input logic                    kvf_v_arvalid,
    input logic                    vg_arready,
    input logic [            47:0] kvf_v_araddr,
    input logic [             4:0] kvf_v_arid,
    input logic [             7:0] kvf_v_arlen,
    input logic                    vg_rvalid,
    input logic                    kvf_v_rready,
    input logic [             4:0] vg_rid,
    input logic                    vg_rlast,
    input logic                    kvf_m_arvalid,
    input logic                    mp_kvf_arready,
    input logic [            47:0] kvf_m_araddr,
    input logic [             7:0] kvf_m_arlen,
    input logic                    mp_kvf_rvalid,
    input logic                    deq_q_loaded,
    input logic                    out_release,
    input logic                    kvf_k_valid,
    input logic [             1:0] kvf_k_kind,
    input logic [             1:0] kvf_k_tag,
    input logic [            23:0] kvf_k_pos,
    input logic                    kvf_k_chunk,
    input logic                    kvf_k_last,
    input logic [DOT_WIDTH*16-1:0] kvf_k_data,
    input logic [            31:0] kvf_k_scale,
    input logic [            63:0] kvf_k_bscale,
    input logic                    kvf_v_valid,
    input logic                    kvf_v_chunk,
    input logic [DOT_WIDTH*16-1:0] kvf_v_data,
    input logic [            31:0] kvf_v_scale,
    input logic [            63:0] kvf_v_bscale,
    input logic                    kvf_fault_valid,
    input logic [             7:0] kvf_fault_code,
    input logic [             5:0] kvf_outst_k,
    input logic [             5:0] kvf_outst_v,
    input logic                    item_push,
    input logic                    item_room,
    input logic                    kburst_push,
    input logic                    kburst_room,
    input logic                    vburst_push,
    input logic                    vburst_room,
    input logic                    sreq_push,
    input logic                    sreq_room,
    input logic                    job_end_valid,
    input logic [             1:0] job_end_tag,
    input logic [            23:0] k_outst_tag,
    input logic [            23:0] v_outst_tag,
    input logic [            31:0] s_outst_tag,
    input logic                    cmd_read,
    input logic                    cmd_clear,
    input logic [             8:0] cmd_addr,
    input logic [           511:0] k_resident,
    input logic                    vcmd_read,
    input logic                    vcmd_clear,
    input logic [             8:0] vcmd_addr,
    input logic                    two_chunks,
    input logic                    rope_pass,
    input logic                    logit_pass,
    input logic                    kvf_rec_pop,
    input logic [             1:0] kvf_rec_rmode,
    input logic                    kvf_rec_tree,
    input logic                    kvf_rec_softcap,
    input logic                    kvf_rec_alibi,
    input logic [             1:0] kvf_rec_dtype,
    input logic [             1:0] kvf_rec_hd,
    input logic [             1:0] kvf_rec_bfmt
);

  `include "hh_pipe.vh"

  localparam logic [1:0] KIND_DATA = 2'd0;
  localparam logic [1:0] KIND_START = 2'd1;
  localparam logic [1:0] KIND_END = 2'd2;
  localparam logic [1:0] KIND_JOB_END = 2'd3;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // AR CHANNELS HOLD UNTIL ACCEPTED
  a_k_ar_stable :
  assert property (kvf_k_arvalid && !kg_arready |=> kvf_k_arvalid && $stable(
      kvf_k_araddr
  ) && $stable(
      kvf_k_arid
  ) && $stable(
      kvf_k_arlen
  ));
  a_v_ar_stable :
  assert property (kvf_v_arvalid && !vg_arready |=> kvf_v_arvalid && $stable(
      kvf_v_araddr
  ) && $stable(
      kvf_v_arid
  ) && $stable(
      kvf_v_arlen
  ));
  a_m_ar_stable :
  assert property (kvf_m_arvalid && !mp_kvf_arready |=> kvf_m_arvalid && $stable(
      kvf_m_araddr
  ) && $stable(
      kvf_m_arlen
  ));

  // BURST SHAPE
  function automatic bit inside_block(logic [47:0] addr, logic [7:0] len, int beat_bytes,
                                      int block_bytes);
    return int'(addr % block_bytes) + (len + 1) * beat_bytes <= block_bytes;
  endfunction

  a_k_ar_shape :
  assert property (kvf_k_arvalid |-> kvf_k_araddr[6:0] == 0 && kvf_k_arlen < 16 && inside_block(
      kvf_k_araddr, kvf_k_arlen, 128, 2048
  ));
  a_v_ar_shape :
  assert property (kvf_v_arvalid |-> kvf_v_araddr[6:0] == 0 && kvf_v_arlen < 16 && inside_block(
      kvf_v_araddr, kvf_v_arlen, 128, 2048
  ));
  a_m_ar_shape :
  assert property (kvf_m_arvalid |-> kvf_m_araddr[4:0] == 0 && kvf_m_arlen < 8 && inside_block(
      kvf_m_araddr, kvf_m_arlen, 32, 4096
  ));
  // Scale bursts are cut at every 256 bytes.
  a_m_ar_256 :
  assert property (kvf_m_arvalid |-> {1'b0, kvf_m_araddr[7:5]} + kvf_m_arlen[3:0] < 4'd8);

  // IDS: ONE BURST PER ID AT A TIME, RETURNS ONLY ON OUTSTANDING IDS
  logic [31:0] k_busy_q;
  logic [31:0] v_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_busy_q <= '0;
      v_busy_q <= '0;
    end else begin
      if (kvf_k_arvalid && kg_arready) k_busy_q[kvf_k_arid] <= 1'b1;
      if (kg_rvalid && kvf_k_rready && kg_rlast) k_busy_q[kg_rid] <= 1'b0;
      if (kvf_v_arvalid && vg_arready) v_busy_q[kvf_v_arid] <= 1'b1;
      if (vg_rvalid && kvf_v_rready && vg_rlast) v_busy_q[vg_rid] <= 1'b0;
    end
  end

  a_k_id_free :
  assert property (kvf_k_arvalid && kg_arready |-> !k_busy_q[kvf_k_arid]);
  a_v_id_free :
  assert property (kvf_v_arvalid && vg_arready |-> !v_busy_q[kvf_v_arid]);
  a_k_r_known :
  assert property (kg_rvalid && kvf_k_rready |-> k_busy_q[kg_rid]);
  a_v_r_known :
  assert property (vg_rvalid && kvf_v_rready |-> v_busy_q[vg_rid]);

  // The ports count bursts one cycle after the bus.
  logic [5:0] k_busy_count_q;
  logic [5:0] v_busy_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      k_busy_count_q <= '0;
      v_busy_count_q <= '0;
    end else begin
      k_busy_count_q <= 6'($countones(k_busy_q));
      v_busy_count_q <= 6'($countones(v_busy_q));
    end
  end

  a_k_outst :
  assert property (kvf_outst_k == k_busy_count_q);
  a_v_outst :
  assert property (kvf_outst_v == v_busy_count_q);

  // RREADY IS HIGH WHILE THE WRITE QUEUE HAS ROOM FOR EVERY BEAT IN FLIGHT
  // In flight are the beats in the input and capture registers, and one taken
  // in every cycle with RREADY high.
  wire [3:0] k_in_flight = 4'(u_kport.in_valid_q) + 4'(u_kport.cap_valid_q) + 4'(kvf_k_rready);
  wire [3:0] v_in_flight = 4'(u_vport.in_valid_q) + 4'(u_vport.cap_valid_q) + 4'(kvf_v_rready);
  wire [3:0] k_wq_free = 4'(u_kport.wq_free);
  wire [3:0] v_wq_free = 4'(u_vport.wq_free);

  a_k_rready :
  assert property (rst_n && k_wq_free > k_in_flight |=> kvf_k_rready);
  a_v_rready :
  assert property (rst_n && v_wq_free > v_in_flight |=> kvf_v_rready);
  a_k_room :
  assert property (k_wq_free >= k_in_flight);
  a_v_room :
  assert property (v_wq_free >= v_in_flight);

  // RREADY AND THE AR SLICE IN RESET
  // The state before the first clock edge is not checked. A two-state simulator that
  // starts from random values misses the reset of flops whose reset net already holds
  // its active value, and they only take it at that edge.
  logic powered = 1'b0;

  always @(posedge clk) powered <= 1'b1;

  a_k_reset_idle :
  assert property (disable iff (1'b0) powered && !rst_n
      |-> !kvf_k_rready && !u_kport.cap_valid_q && !kvf_k_arvalid
      && !u_kport.u_ar_slice.skid_valid_q);
  a_v_reset_idle :
  assert property (disable iff (1'b0) powered && !rst_n
      |-> !kvf_v_rready && !u_vport.cap_valid_q && !kvf_v_arvalid
      && !u_vport.u_ar_slice.skid_valid_q);

  // A BURST IN THE SKID REGISTER WAITS BEHIND THE ONE PRESENTED
  a_k_skid :
  assert property (u_kport.u_ar_slice.skid_valid_q |-> kvf_k_arvalid);
  a_v_skid :
  assert property (u_vport.u_ar_slice.skid_valid_q |-> kvf_v_arvalid);

  // REORDER BUFFER OWNERSHIP
  a_k_park :
  assert property (u_kport.park |-> u_kport.park_found);
  a_v_park :
  assert property (u_vport.park |-> u_vport.park_found);
  a_k_bank :
  assert property (u_kport.wr_valid && u_kport.rd_en |-> u_kport.wr_bank != u_kport.rd_bank);
  a_v_bank :
  assert property (u_vport.wr_valid && u_vport.rd_en |-> u_vport.wr_bank != u_vport.rd_bank);
  a_k_no_overwrite :
  assert property (u_kport.wr_valid |-> !u_kport.resident_q[u_kport.wr_addr]);
  a_v_no_overwrite :
  assert property (u_vport.wr_valid |-> !u_vport.resident_q[u_vport.wr_addr]);
  a_k_read_resident :
  assert property (cmd_read || cmd_clear |-> k_resident[cmd_addr]);
  a_v_read_resident :
  assert property (vcmd_read || vcmd_clear |-> u_vport.resident_q[vcmd_addr]);
  a_rob_used :
  assert property (u_plan.rob_used_q <= 512);
  a_sring_used :
  assert property (u_plan.sring_used_k_q <= 256 && u_plan.sring_used_v_q <= 256);

  // QUEUES
  a_item_room :
  assert property (item_push |-> item_room);
  a_kburst_room :
  assert property (kburst_push |-> kburst_room);
  a_vburst_room :
  assert property (vburst_push |-> vburst_room);
  a_sreq_room :
  assert property (sreq_push |-> sreq_room);
  a_route_head :
  assert property (mp_kvf_rvalid |-> u_scale.route_valid);

  // JOB END ONLY WITH NOTHING OUTSTANDING
  a_job_end_quiet :
  assert property (job_end_valid |-> k_outst_tag[job_end_tag*6+:6] == 0
      && v_outst_tag[job_end_tag*6+:6] == 0 && s_outst_tag[job_end_tag*8+:8] == 0);

  // ENTRY GATE: A CREDIT PER START, ONE PASS IN THE DATAPATH
  int credits_q;
  bit waiting_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= 0;
      waiting_q <= 1'b0;
    end else begin
      credits_q <= credits_q + int'(deq_q_loaded) - int'(kvf_k_valid && kvf_k_kind == KIND_START);
      if (kvf_k_valid && kvf_k_kind == KIND_END) waiting_q <= 1'b1;
      else if (out_release) waiting_q <= 1'b0;
    end
  end

  a_start_credit :
  assert property (kvf_k_valid && kvf_k_kind == KIND_START |-> credits_q > 0);
  a_credit_range :
  assert property (deq_q_loaded |-> u_gate.credit_q != 3'd7);
  a_release :
  assert property (waiting_q |-> !kvf_k_valid);

  // KEY PERIOD
  // Keys leave no closer than the beats per key on one port.
  int since_key_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_key_q <= 8;
    end else if (kvf_k_valid && kvf_k_kind == KIND_DATA && !kvf_k_chunk) begin
      since_key_q <= 1;
    end else if (since_key_q < 8) begin
      since_key_q <= since_key_q + 1;
    end
  end

  a_key_period :
  assert property (kvf_k_valid && kvf_k_kind == KIND_DATA && !kvf_k_chunk
      |-> since_key_q > int'(u_gate.beats_m1));

  // CHUNK ORDER
  a_chunk_order :
  assert property (kvf_k_valid && kvf_k_kind == KIND_DATA && kvf_k_chunk |-> kvf_k_last);

  // V TIMING
  // The first V chunk of a key leaves exactly its pass's V delay after the key's
  // last K chunk, and a second one on the next cycle. No V chunk leaves otherwise.
  // The delay is V_DELAY, plus ROPE_LAT when the keys take the long path of
  // hh_rope (RoPE, or a tree with ALiBi), plus LOGIT_LAT when the scores take the
  // long path of hh_logit (soft cap or ALiBi). Each pass's paths are taken from
  // its record.
  localparam int V_MAX = V_DELAY + ROPE_LAT + LOGIT_LAT;

  // The cache layout of the pass is taken from the record as well.
  bit pass_rope_q;
  bit pass_logit_q;
  bit rec_rope_q[$];
  bit rec_logit_q[$];
  logic [5:0] pass_layout_q;
  logic [5:0] rec_layout_q[$];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_rope_q   <= 1'b0;
      pass_logit_q  <= 1'b0;
      pass_layout_q <= '0;
      rec_rope_q.delete();
      rec_logit_q.delete();
      rec_layout_q.delete();
    end else begin
      if (kvf_rec_pop) begin
        rec_rope_q.push_back(kvf_rec_rmode != 2'd0 || (kvf_rec_tree && kvf_rec_alibi));
        rec_logit_q.push_back(kvf_rec_softcap || kvf_rec_alibi);
        rec_layout_q.push_back({kvf_rec_bfmt, kvf_rec_hd, kvf_rec_dtype});
      end
      if (kvf_k_valid && kvf_k_kind == KIND_START && rec_rope_q.size() != 0) begin
        pass_rope_q   <= rec_rope_q.pop_front();
        pass_logit_q  <= rec_logit_q.pop_front();
        pass_layout_q <= rec_layout_q.pop_front();
      end
    end
  end

  a_start_record :
  assert property (kvf_k_valid && kvf_k_kind == KIND_START |-> rec_rope_q.size() != 0);

  // Bit n of a due vector: a V chunk is due n cycles from now.
  int pass_v_delay;
  logic [V_MAX:0] v0_due_q;
  logic [V_MAX:0] v1_due_q;
  wire k_key_last = kvf_k_valid && kvf_k_kind == KIND_DATA && kvf_k_last;

  assign pass_v_delay = V_DELAY + (pass_rope_q ? ROPE_LAT : 0) + (pass_logit_q ? LOGIT_LAT : 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v0_due_q <= '0;
      v1_due_q <= '0;
    end else begin
      v0_due_q <= (v0_due_q >> 1) | ((V_MAX + 1)'(k_key_last) << (pass_v_delay - 1));
      v1_due_q <= (v1_due_q >> 1) | ((V_MAX + 1)'(k_key_last && two_chunks) << pass_v_delay);
    end
  end

  wire v0_due = v0_due_q[0];
  wire v1_due = v1_due_q[0];

  // The V delay depends on the pass layout and paths, which may change only with
  // no V chunk due.
  a_v_layout :
  assert property (two_chunks != $past(
      two_chunks
  ) || rope_pass != $past(
      rope_pass
  ) || logit_pass != $past(
      logit_pass
  ) |-> v0_due_q == '0 && v1_due_q == '0);
  // Every key's V delay is that of its pass's K and score paths.
  a_v_path :
  assert property (kvf_k_valid && kvf_k_kind == KIND_DATA
      |-> rope_pass == pass_rope_q && logit_pass == pass_logit_q);
  a_v_due :
  assert property (kvf_v_valid == (v0_due || v1_due));
  a_v_chunk :
  assert property (kvf_v_valid |-> kvf_v_chunk == v1_due);

  // KEY LAYOUT
  // The key period is the larger of the chunk count and the 128-byte beats of
  // a key: 1, 2 and 4 cycles for BF16 at d = 64, 128 and 256, and 1, 1 and 2
  // for 8-bit and FP4 elements. Keys of d = 256 have two chunks.
  localparam logic [1:0] DTYPE_BF16 = 2'd0;
  localparam logic [1:0] DTYPE_FP4 = 2'd3;
  localparam logic [1:0] BFMT_NV = 2'd1;

  wire [1:0] pass_dtype = pass_layout_q[1:0];
  wire [1:0] pass_hd = pass_layout_q[3:2];
  wire [1:0] pass_bfmt = pass_layout_q[5:4];
  wire pass_fp4 = (pass_dtype == DTYPE_FP4);
  wire k_data = kvf_k_valid && kvf_k_kind == KIND_DATA;
  int key_period;

  always_comb begin
    if (pass_dtype == DTYPE_BF16) key_period = 1 << pass_hd;
    else key_period = (pass_hd == 2'd2) ? 2 : 1;
  end

  a_key_period_layout :
  assert property (k_data && !kvf_k_chunk |-> since_key_q >= key_period);
  a_two_chunks :
  assert property (k_data |-> two_chunks == (pass_hd == 2'd2));

  // FP4 CHUNKS
  // Element i's code is in bits 16 i + 3 to 16 i, every other bit is zero, and
  // so are the elements past 64 at d = 64. The chunk's block scales take B bytes
  // (d / 32 with MX, d / 16 with NV), half of them at d = 256, and the FP32
  // scale is zero. Other passes have no block scales.
  logic [DOT_WIDTH*16-1:0] code_mask;
  logic [63:0] bscale_mask;
  int scale_bytes;

  always_comb begin
    code_mask = '0;
    for (int e = 0; e < DOT_WIDTH; e++) begin
      if (pass_hd != 2'd0 || e < 64) code_mask[16*e+:4] = 4'hF;
    end
    scale_bytes = (pass_bfmt == BFMT_NV) ? (4 << pass_hd) : (2 << pass_hd);
    if (pass_hd == 2'd2) scale_bytes = scale_bytes / 2;
    bscale_mask = '0;
    for (int b = 0; b < 8; b++) begin
      if (b < scale_bytes) bscale_mask[8*b+:8] = 8'hFF;
    end
  end

  a_k_fp4_codes :
  assert property (k_data && pass_fp4 |-> (kvf_k_data & ~code_mask) == '0);
  a_v_fp4_codes :
  assert property (kvf_v_valid && pass_fp4 |-> (kvf_v_data & ~code_mask) == '0);
  a_k_fp4_scales :
  assert property (k_data && pass_fp4 |-> kvf_k_scale == '0 && (kvf_k_bscale & ~bscale_mask) == '0);
  a_v_fp4_scales :
  assert property (kvf_v_valid && pass_fp4 |-> kvf_v_scale == '0
                   && (kvf_v_bscale & ~bscale_mask) == '0);
  a_k_no_bscale :
  assert property (kvf_k_valid && !(k_data && pass_fp4) |-> kvf_k_bscale == '0);
  a_v_no_bscale :
  assert property (kvf_v_valid && !pass_fp4 |-> kvf_v_bscale == '0);

  // FAULT CODES
  a_fault_code :
  assert property (kvf_fault_valid |-> kvf_fault_code == 8'h05 || kvf_fault_code == 8'h06);

  // COVER
  c_k_collision :
  cover property (u_kport.in_valid_q && u_kport.in_blocked);
  c_k_park :
  cover property (u_kport.park);
  c_k_rready_low :
  cover property (kg_rvalid && !kvf_k_rready);
  c_k_32_outstanding :
  cover property (kvf_outst_k == 32);
  c_abort_outstanding :
  cover property (|cmd_abort && kvf_outst_k != 0);
  c_fp4_split :
  cover property (k_data && pass_fp4 && pass_hd == 2'd2 && kvf_k_chunk);
  c_v_rope :
  cover property (k_key_last && pass_rope_q && !pass_logit_q);
  c_v_logit :
  cover property (k_key_last && !pass_rope_q && pass_logit_q);
  c_v_rope_logit :
  cover property (k_key_last && pass_rope_q && pass_logit_q);
  c_fp4_quarter_start :
  cover property (k_data && pass_fp4 && pass_hd == 2'd0 && $past(
      kvf_k_valid && kvf_k_kind == KIND_START
  ) && kvf_k_pos[1:0] == 2'd3);

endmodule

bind hh_kvf hh_kvf_chk #(
    .DOT_WIDTH(DOT_WIDTH)
) u_chk (
    .*,
    .kvf_rec_rmode  (seq_kvf_rec[R_RMODE_LSB+:RMODE_W]),
    .kvf_rec_tree   (seq_kvf_rec[R_TREE_BIT]),
    .kvf_rec_softcap(seq_kvf_rec[R_SOFTCAP_BIT]),
    .kvf_rec_alibi  (seq_kvf_rec[R_ALIBI_BIT]),
    .kvf_rec_dtype  (seq_kvf_rec[R_DTYPE_LSB+:DTYPE_W]),
    .kvf_rec_hd     (seq_kvf_rec[R_HD_LSB+:HD_W]),
    .kvf_rec_bfmt   (seq_kvf_rec[R_BFMT_LSB+:BFMT_W])
);
