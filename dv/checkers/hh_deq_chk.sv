// Bound assertions of hh_deq: latencies, query, tree-mask and logit loads, and bank credits.
module hh_deq_chk #(
    parameter int NUM_ROWS = 8,
    parameter int CHUNK_W  = 2304  // decoded elements of a chunk
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            3:0] cmd_abort,
    input logic                   seq_deq_rec_valid,
    input logic                   deq_rec_pop,
    input logic                   deq_m_arvalid,
    input logic                   mp_deq_arready,
    input logic [           47:0] deq_m_araddr,
    input logic [            7:0] deq_m_arlen,
    input logic                   mp_deq_rvalid,
    input logic [          255:0] mp_deq_rdata,
    input logic                   deq_q_we,
    input logic                   deq_q_bank,
    input logic                   deq_q_loaded,
    input logic                   score_bank_free,
    input logic                   kvf_k_valid,
    input logic [            1:0] kvf_k_kind,
    input logic [            1:0] kvf_k_tag,
    input logic [           23:0] kvf_k_pos,
    input logic                   kvf_k_chunk,
    input logic                   kvf_k_last,
    input logic                   kvf_v_valid,
    input logic                   kvf_v_chunk,
    input logic [           63:0] kvf_k_bscale,
    input logic [           63:0] kvf_v_bscale,
    input logic                   deq_k_valid,
    input logic [            1:0] deq_k_kind,
    input logic [            1:0] deq_k_tag,
    input logic [           23:0] deq_k_pos,
    input logic                   deq_k_chunk,
    input logic                   deq_k_last,
    input logic                   deq_k_nonfinite,
    input logic [    CHUNK_W-1:0] deq_k_elem,
    input logic                   deq_v_valid,
    input logic                   deq_v_chunk,
    input logic                   deq_v_nonfinite,
    input logic [    CHUNK_W-1:0] deq_v_elem,
    input logic [            1:0] deq_cur_dtype,
    input logic [            1:0] deq_cur_bfmt,
    input logic [            1:0] deq_cur_hd,
    input logic                   deq_k_scale_flag,
    input logic                   deq_v_scale_flag,
    input logic                   deq_fault_valid,
    input logic                   deq_pp_valid,
    input logic                   deq_pp_in_ready,
    input logic [            1:0] deq_pp_tag,
    input logic [            1:0] deq_cur_tag_q,
    input logic                   deq_bf_valid,
    input logic [            1:0] deq_bank_busy,
    input logic                   deq_bank_free_ptr,
    input logic                   deq_issue_any,
    input logic [            1:0] deq_issue_tag,
    input logic                   mp_deq_rlast,
    input logic [            1:0] deq_rsp_tag,
    input logic [            1:0] deq_fault_tag,
    input logic [            7:0] deq_fault_code,
    input logic                   deq_rsp_mask,
    input logic                   deq_rsp_freq,
    input logic                   deq_issue_mask,
    input logic                   deq_issue_freq,
    input logic [           11:5] deq_mask_addr,
    input logic [            3:0] deq_mask_len,
    input logic [           47:0] deq_rec_maddr,
    input logic [            3:0] deq_rec_mlen,
    input logic [            1:0] deq_rec_hd,
    input logic [            1:0] deq_rec_rmode,
    input logic [            1:0] deq_rec_rdim,
    input logic [           47:0] deq_rec_raddr,
    input logic                   deq_rope_cfg_we,
    input logic                   deq_rope_cfg_bank,
    input logic                   deq_rope_cfg_alibi,
    input logic                   deq_rope_f_we,
    input logic                   deq_rope_f_bank,
    input logic [            4:0] deq_rope_f_beat,
    input logic                   deq_rope_map_we,
    input logic                   deq_rope_map_bank,
    input logic [            3:0] deq_rope_map_beat,
    input logic [            1:0] deq_rec_tag,
    input logic [            2:0] deq_rec_type,
    input logic                   deq_rec_tree,
    input logic                   deq_rec_empty,
    input logic [            6:0] deq_rec_tsize,
    input logic [   NUM_ROWS-1:0] deq_rec_rows,
    input logic [   NUM_ROWS-1:0] deq_tree_we,
    input logic                   deq_tree_bank,
    input logic [NUM_ROWS*64-1:0] deq_tree_bitmap,
    input logic                   deq_tree_done,
    input logic                   deq_tree_done_slot,
    input logic [            1:0] deq_slot_valid,
    input logic                   deq_issue_cap,
    input logic                   deq_issue_slope,
    input logic                   deq_rsp_cap,
    input logic                   deq_rsp_slope,
    input logic                   deq_rsp_bank,
    input logic                   deq_rsp_beat,
    input logic                   deq_rec_softcap,
    input logic                   deq_rec_alibi,
    input logic [           47:0] deq_rec_laddr,
    input logic [            5:0] deq_rec_kvh,
    input logic [            3:0] deq_rec_group,
    input logic [           23:0] deq_rec_qpos,
    input logic [           23:0] deq_rec_prefix,
    input logic [ NUM_ROWS*3-1:0] deq_rec_token,
    input logic                   logit_bank_free,
    input logic                   deq_logit_cfg_we,
    input logic                   deq_logit_cfg_bank,
    input logic                   deq_logit_cfg_softcap,
    input logic                   deq_logit_cfg_alibi,
    input logic                   deq_logit_cap_we,
    input logic                   deq_logit_cap_bank,
    input logic [           31:0] deq_logit_cap,
    input logic [   NUM_ROWS-1:0] deq_logit_slope_we,
    input logic                   deq_logit_slope_bank,
    input logic [NUM_ROWS*32-1:0] deq_logit_slope,
    input logic [   NUM_ROWS-1:0] deq_logit_qpos_we,
    input logic                   deq_logit_qpos_bank,
    input logic [NUM_ROWS*24-1:0] deq_logit_qpos
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"

  localparam KIND_DATA_C = 2'd0;
  localparam KIND_START_C = 2'd1;
  localparam KIND_END_C = 2'd2;
  localparam KIND_JOB_END_C = 2'd3;

  // HISTORY
  // Comparisons with earlier cycles start once the pipeline has been out of
  // reset for its whole depth.
  int unsigned live_cycles;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live_cycles <= 0;
    else if (live_cycles < 64) live_cycles <= live_cycles + 1;
  end
  wire history = (live_cycles >= 16);

  // The score scale leaves the shared multiplier with the decoded elements.
  initial begin
    a_scale_latency : assert (DEQ_K_LAT == 1 + FP32_MUL_LAT);
  end

  // LATENCY AND ORDER
  a_k_latency :
  assert property (@(posedge clk) disable iff (!rst_n) history |-> (deq_k_valid == $past(
      kvf_k_valid, DEQ_K_LAT
  )));

  a_k_fields :
  assert property (@(posedge clk) disable iff (!rst_n)
    (history && deq_k_valid) |-> (deq_k_kind == $past(
      kvf_k_kind, DEQ_K_LAT
  )) && (deq_k_tag == $past(
      kvf_k_tag, DEQ_K_LAT
  )) && (deq_k_pos == $past(
      kvf_k_pos, DEQ_K_LAT
  )) && (deq_k_chunk == $past(
      kvf_k_chunk, DEQ_K_LAT
  )) && (deq_k_last == $past(
      kvf_k_last, DEQ_K_LAT
  )));

  a_v_latency :
  assert property (@(posedge clk) disable iff (!rst_n) history |-> (deq_v_valid == $past(
      kvf_v_valid, DEQ_V_LAT
  )) && (!deq_v_valid || (deq_v_chunk == $past(
      kvf_v_chunk, DEQ_V_LAT
  ))));

  // PASS PARAMETERS
  // Every START finds the parameters of its pass, loaded and in order.
  a_start_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kvf_k_valid && (kvf_k_kind == KIND_START_C)) |-> deq_pp_valid && (deq_pp_tag == kvf_k_tag));

  // Keys and the END belong to the pass of the last START. A JOB_END may
  // close a job that had no pass at all, so it is not compared.
  a_data_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kvf_k_valid && ((kvf_k_kind == KIND_DATA_C) || (kvf_k_kind == KIND_END_C))) |->
      (kvf_k_tag == deq_cur_tag_q));

  a_pass_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) deq_q_loaded |-> deq_pp_in_ready);

  // QUERY BANKS
  a_bank_free_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    score_bank_free |-> deq_bank_busy[deq_bank_free_ptr]);

  a_write_taken_bank :
  assert property (@(posedge clk) disable iff (!rst_n) deq_q_we |-> deq_bank_busy[deq_q_bank]);

  // M PORT
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mp_deq_rvalid |-> deq_bf_valid);

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_m_arvalid && !mp_deq_arready) |=> deq_m_arvalid && $stable(
      deq_m_araddr
  ) && $stable(
      deq_m_arlen
  ));

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_m_arvalid |-> (deq_m_araddr[4:0] == 5'd0) && (deq_m_arlen <= 8'd31) &&
      ({1'b0, deq_m_araddr[11:5]} + {1'b0, deq_m_arlen[6:0]} < 9'd128));

  a_no_read_after_abort :
  assert property (@(posedge clk) disable iff (!rst_n) deq_issue_any |-> !cmd_abort[deq_issue_tag]);

  // READS PER TAG
  // A job's JOB_END passes only once none of its reads is outstanding here:
  // every pass credit waits for the reads of its pass.
  int unsigned outstanding[4];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < 4; t++) outstanding[t] <= 0;
    end else begin
      for (int t = 0; t < 4; t++) begin
        outstanding[t] <= outstanding[t] + (deq_issue_any && (deq_issue_tag == 2'(t))) -
            (mp_deq_rvalid && mp_deq_rlast && (deq_rsp_tag == 2'(t)));
      end
    end
  end

  a_job_end_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kvf_k_valid && (kvf_k_kind == KIND_JOB_END_C)) |-> (outstanding[kvf_k_tag] == 0));

  // CREDITS
  // Credits never run ahead of the records taken.
  int unsigned pops;
  int unsigned credits;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pops    <= 0;
      credits <= 0;
    end else begin
      pops    <= pops + deq_rec_pop;
      credits <= credits + deq_q_loaded;
    end
  end

  a_credit_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n) deq_q_loaded |-> (credits < pops));

  a_pop_has_record :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rec_pop |-> seq_deq_rec_valid);

  // TREE-MASK AND FREQUENCY BURSTS
  // The record popped last is the one whose bursts are issued. A RoPE or ALiBi
  // tree pass reads the words of all N nodes from its record's first word, any
  // other tree pass one to three beats, and a RoPE pass R / 8 beats of its
  // frequency record.
  logic [47:0] iss_maddr;
  logic [3:0] iss_mlen;
  logic iss_rope;
  logic iss_alibi;
  logic iss_tree;
  logic [6:0] iss_tsize;
  logic [47:0] iss_raddr;
  logic [5:0] iss_fbeats;

  always_ff @(posedge clk) begin
    if (deq_rec_pop) begin
      iss_maddr  <= deq_rec_maddr;
      iss_mlen   <= deq_rec_mlen;
      iss_rope   <= (deq_rec_rmode != 2'd0);
      iss_alibi  <= deq_rec_alibi;
      iss_tree   <= deq_rec_tree;
      iss_tsize  <= deq_rec_tsize;
      iss_raddr  <= deq_rec_raddr;
      iss_fbeats <= 6'(((64 << deq_rec_hd) >> deq_rec_rdim) / 8);
    end
  end

  a_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_mask |-> iss_tree && (deq_mask_addr == iss_maddr[11:5]) &&
      (deq_mask_len == iss_mlen) && ({1'b0, deq_mask_addr} + {4'd0, deq_mask_len} < 8'd128));

  a_mask_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_mask && !iss_rope && !iss_alibi |-> (deq_mask_len <= 4'd2));

  a_mask_all_nodes :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_mask && (iss_rope || iss_alibi) |-> (iss_maddr[8:0] == 9'd0) &&
      (7'(deq_mask_len) == (iss_tsize + 7'd3) / 7'd4 - 7'd1));

  a_freq_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_freq |=> deq_m_arvalid && iss_rope && (deq_m_araddr == iss_raddr) &&
      (deq_m_araddr[9:0] == 10'd0) && (deq_m_arlen == 8'(iss_fbeats) - 8'd1));

  int unsigned freq_issued;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) freq_issued <= 0;
    else if (deq_rec_pop) freq_issued <= 0;
    else if (deq_issue_freq) freq_issued <= freq_issued + 1;
  end

  a_freq_once :
  assert property (@(posedge clk) disable iff (!rst_n) deq_issue_freq |-> (freq_issued == 0));

  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_fault_valid |-> (deq_fault_code == ($past(
      deq_rsp_mask
  ) ? ERR_MASK_READ : $past(
      deq_rsp_freq
  ) ? ERR_ROPE_READ : ($past(
      deq_rsp_cap
  ) || $past(
      deq_rsp_slope
  )) ? ERR_LOGIT_READ : ERR_Q_READ)));

  // TREE-MASK ROWS
  // Pass n uses bank n mod 2, counted at the record pop and at the gate's START.
  // Bits at or above N never reach a bank.
  logic pop_bank;
  logic gate_bank;
  logic [6:0] bank_tsize[2];
  logic [NUM_ROWS-1:0] bank_written[2];
  logic [NUM_TAGS-1:0] faulted;
  logic [NUM_TAGS-1:0] abort_q;
  logic [NUM_ROWS:0] pass_queue[$];  // {tree with keys, rows}
  logic [NUM_ROWS:0] gate_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_bank <= 1'b0;
      gate_bank <= 1'b1;
      gate_pass <= '0;
      bank_written[0] <= '0;
      bank_written[1] <= '0;
      faulted <= '0;
      abort_q <= '0;
      pass_queue.delete();
    end else begin
      if (deq_rec_pop) begin
        pop_bank <= !pop_bank;
        bank_tsize[pop_bank] <= deq_rec_tsize;
        pass_queue.push_back({deq_rec_tree && !deq_rec_empty, deq_rec_rows});
      end
      if (kvf_k_valid && (kvf_k_kind == KIND_START_C)) begin
        gate_bank <= !gate_bank;
        if (pass_queue.size() != 0) gate_pass <= pass_queue.pop_front();
      end
      if (score_bank_free) bank_written[deq_bank_free_ptr] <= '0;
      if (deq_tree_we != '0) begin
        bank_written[deq_tree_bank] <= deq_tree_we |
            ((score_bank_free && (deq_bank_free_ptr == deq_tree_bank)) ?
            '0 : bank_written[deq_tree_bank]);
      end
      // A faulted job keeps the mark until its abort ends with its completion.
      abort_q <= cmd_abort;
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (deq_fault_valid && (deq_fault_tag == 2'(t))) faulted[t] <= 1'b1;
        else if (abort_q[t] && !cmd_abort[t]) faulted[t] <= 1'b0;
      end
    end
  end

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_row
    a_bits_below_size :
    assert property (@(posedge clk) disable iff (!rst_n)
      deq_tree_we[r] |-> ((deq_tree_bitmap[r*64+:64] >> bank_tsize[deq_tree_bank]) == '0));
  end

  a_tree_keys_after_bitmaps :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kvf_k_valid && (kvf_k_kind == KIND_DATA_C) && gate_pass[NUM_ROWS] && !cmd_abort[kvf_k_tag] &&
      !faulted[kvf_k_tag]) |-> ((bank_written[gate_bank] & gate_pass[NUM_ROWS-1:0]) == gate_pass[NUM_ROWS-1:0]));

  // hh_score loads each tree row's own lower bound at START, so the rows are
  // written before the START of their pass leaves the gate.
  logic [NUM_ROWS:0] next_pass;
  always_comb next_pass = (pass_queue.size() != 0) ? pass_queue[0] : '0;

  a_tree_start_after_bitmaps :
  assert property (@(posedge clk) disable iff (!rst_n)
    (kvf_k_valid && (kvf_k_kind == KIND_START_C) && next_pass[NUM_ROWS] &&
      !cmd_abort[kvf_k_tag] && !faulted[kvf_k_tag]) |->
      ((bank_written[!gate_bank] & next_pass[NUM_ROWS-1:0]) == next_pass[NUM_ROWS-1:0]));

  a_tree_write_loaded_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_tree_we != '0) |-> deq_bank_busy[deq_tree_bank]);

  // A bitmap burst ends only in a pass slot that issued it.
  a_tree_done_live_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_tree_done |-> deq_slot_valid[deq_tree_done_slot]);

  // ROTATION BANK WRITES
  // Every pass record writes its settings to its bank in pass order. A RoPE pass
  // that loads has written beats 0 to R / 8 - 1 of its frequency record, and on a
  // tree the bitmap beats of all N nodes, by the time it earns its credit.
  typedef struct packed {
    logic [31:0] index;  // pass count from reset
    logic [1:0] tag;
    logic bank;
    logic rope;
    logic loads;
    logic tree;
    logic depth;  // RoPE or ALiBi tree pass
    logic [5:0] fbeats;
    logic [4:0] mbeats;
    logic softcap;
    logic alibi;
    logic [47:0] laddr;
    logic [9:0] q0;  // first query head
    logic [3:0] group;
    logic [23:0] qpos;
    logic [23:0] prefix;
    logic [NUM_ROWS-1:0] rows;
    logic [NUM_ROWS*3-1:0] token;
  } load_t;

  logic cfg_bank;
  logic cfg_rope[2];
  logic cfg_depth[2];
  logic [5:0] cfg_fbeats[2];
  logic [4:0] cfg_mbeats[2];
  logic [31:0] f_written[2];
  logic [15:0] map_written[2];
  load_t load_queue[$];
  load_t load_head;
  load_t load_pop;

  always_comb begin
    load_pop.index = 32'(pops);
    load_pop.tag = deq_rec_tag;
    load_pop.bank = pop_bank;
    load_pop.rope = (deq_rec_rmode != 2'd0);
    load_pop.loads = !deq_rec_empty && (deq_rec_type != 3'd4);
    load_pop.tree = deq_rec_tree;
    load_pop.depth = deq_rec_tree && ((deq_rec_rmode != 2'd0) || deq_rec_alibi);
    load_pop.softcap = deq_rec_softcap;
    load_pop.alibi = deq_rec_alibi;
    load_pop.laddr = deq_rec_laddr;
    load_pop.q0 = 10'(deq_rec_kvh * deq_rec_group);
    load_pop.group = deq_rec_group;
    load_pop.qpos = deq_rec_qpos;
    load_pop.prefix = deq_rec_prefix;
    load_pop.rows = deq_rec_rows;
    load_pop.token = deq_rec_token;
    load_pop.fbeats = 6'(((64 << deq_rec_hd) >> deq_rec_rdim) / 8);
    load_pop.mbeats = 5'((deq_rec_tsize + 7'd3) / 7'd4);
    load_head = (load_queue.size() != 0) ? load_queue[0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_bank <= 1'b0;
      load_queue.delete();
    end else begin
      if (deq_rope_cfg_we) begin
        cfg_bank <= !cfg_bank;
        f_written[deq_rope_cfg_bank] <= '0;
        map_written[deq_rope_cfg_bank] <= '0;
      end
      if (deq_rope_f_we) f_written[deq_rope_f_bank][deq_rope_f_beat] <= 1'b1;
      if (deq_rope_map_we) map_written[deq_rope_map_bank][deq_rope_map_beat] <= 1'b1;
      if (deq_rec_pop) begin
        load_queue.push_back(load_pop);
        cfg_rope[pop_bank]   <= load_pop.rope;
        cfg_depth[pop_bank]  <= load_pop.depth;
        cfg_fbeats[pop_bank] <= load_pop.fbeats;
        cfg_mbeats[pop_bank] <= load_pop.tree ? load_pop.mbeats : 5'd0;
      end
      if (deq_q_loaded && (load_queue.size() != 0)) void'(load_queue.pop_front());
    end
  end

  a_cfg_after_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_rec_pop |=> deq_rope_cfg_we && (deq_rope_cfg_bank == $past(
      pop_bank
  )) && (deq_rope_cfg_alibi == $past(
      deq_rec_tree && deq_rec_alibi
  )));

  a_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rope_cfg_we |-> (deq_rope_cfg_bank == cfg_bank));

  a_freq_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_rope_f_we |-> cfg_rope[deq_rope_f_bank] && deq_bank_busy[deq_rope_f_bank] &&
      (6'(deq_rope_f_beat) < cfg_fbeats[deq_rope_f_bank]));

  a_map_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_rope_map_we |-> cfg_depth[deq_rope_map_bank] && deq_bank_busy[deq_rope_map_bank] &&
      (5'(deq_rope_map_beat) < cfg_mbeats[deq_rope_map_bank]));

  a_freq_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_q_loaded && load_head.rope && load_head.loads && !cmd_abort[load_head.tag] &&
      !faulted[load_head.tag]) |->
      (f_written[load_head.bank] == ((64'd1 << load_head.fbeats) - 1)));

  a_map_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_q_loaded && load_head.depth && load_head.loads && !cmd_abort[load_head.tag] &&
      !faulted[load_head.tag]) |->
      (map_written[load_head.bank] == ((32'd1 << load_head.mbeats) - 1)));

  a_loaded_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) deq_q_loaded |-> (load_queue.size() != 0));

  c_freq_loaded :
  cover property (@(posedge clk) disable iff (!rst_n)
    deq_q_loaded && load_head.rope && load_head.loads && load_head.tree && (load_head.mbeats == 5'd16));

  c_freq_error :
  cover property (@(posedge clk) disable iff (!rst_n) deq_fault_valid && (deq_fault_code == ERR_ROPE_READ));

  // LOGIT RECORD BURSTS
  // A SOFTCAP pass reads beat 0 of its logit record in one burst, and an ALiBi
  // pass the one or two beats that hold slopes q0 to q0 + G - 1 in another.
  load_t iss_pass;
  logic [47:0] slope_addr;
  logic [7:0] slope_len;
  int unsigned cap_issued;
  int unsigned slope_issued;

  always_comb begin
    slope_addr = iss_pass.laddr + 48'(32 * (1 + int'(iss_pass.q0) / 8));
    slope_len  = 8'((int'(iss_pass.q0) + int'(iss_pass.group) - 1) / 8 - int'(iss_pass.q0) / 8);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_issued   <= 0;
      slope_issued <= 0;
    end else if (deq_rec_pop) begin
      iss_pass     <= load_pop;
      cap_issued   <= 0;
      slope_issued <= 0;
    end else begin
      cap_issued   <= cap_issued + deq_issue_cap;
      slope_issued <= slope_issued + deq_issue_slope;
    end
  end

  a_cap_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_cap |=> deq_m_arvalid && iss_pass.softcap && (deq_m_araddr == iss_pass.laddr) &&
      (deq_m_araddr[11:0] == 12'd0) && (deq_m_arlen == 8'd0));

  a_slope_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_issue_slope |=> deq_m_arvalid && iss_pass.alibi && (deq_m_araddr == slope_addr) &&
      (deq_m_arlen == slope_len));

  a_cap_once :
  assert property (@(posedge clk) disable iff (!rst_n) deq_issue_cap |-> (cap_issued == 0));

  a_slope_once :
  assert property (@(posedge clk) disable iff (!rst_n) deq_issue_slope |-> (slope_issued == 0));

  c_slope_two_beats :
  cover property (@(posedge clk) disable iff (!rst_n) deq_issue_slope && (slope_len == 8'd1));

  c_logit_error :
  cover property (@(posedge clk) disable iff (!rst_n)
    deq_fault_valid && (deq_fault_code == ERR_LOGIT_READ));

  // LOGIT RECORD BEATS AND ROW BITMAPS, BY BANK
  logic [31:0] beat_cap[2];
  logic cap_seen[2];
  logic [255:0] beat_slope[2][2];
  logic [1:0] slope_seen[2];
  logic [63:0] row_bitmap[2][NUM_ROWS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_seen[0]   <= 1'b0;
      cap_seen[1]   <= 1'b0;
      slope_seen[0] <= '0;
      slope_seen[1] <= '0;
    end else begin
      if (deq_rec_pop) begin
        cap_seen[pop_bank]   <= 1'b0;
        slope_seen[pop_bank] <= '0;
      end
      if (mp_deq_rvalid && deq_rsp_cap) begin
        beat_cap[deq_rsp_bank] <= mp_deq_rdata[31:0];
        cap_seen[deq_rsp_bank] <= 1'b1;
      end
      if (mp_deq_rvalid && deq_rsp_slope) begin
        beat_slope[deq_rsp_bank][deq_rsp_beat] <= mp_deq_rdata;
        slope_seen[deq_rsp_bank][deq_rsp_beat] <= 1'b1;
      end
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (deq_tree_we[r]) row_bitmap[deq_tree_bank][r] <= deq_tree_bitmap[r*64+:64];
      end
    end
  end

  // LOGIT BANK WRITES
  // Pass n writes logit bank n mod 2 only after the free pulse of pass n - 2, the
  // pulses counting passes in order, and all its writes come no later than its
  // credit. The writer of a bank is the oldest pass without credit that uses it.
  int unsigned logit_frees;
  load_t writer[2];
  logic writer_ok[2];
  logic [31:0] cfg_pass[2];
  logic [31:0] cap_pass[2];
  logic [31:0] slope_pass[2][NUM_ROWS];
  logic [31:0] qpos_pass[2][NUM_ROWS];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      writer[b] = '0;
      writer_ok[b] = 1'b0;
      for (int i = 0; i < load_queue.size(); i++) begin
        if (!writer_ok[b] && (load_queue[i].bank == 1'(b))) begin
          writer[b] = load_queue[i];
          writer_ok[b] = 1'b1;
        end
      end
    end
  end

  // Two passes without credit never share a bank, so a beat's bank names its pass.
  a_cap_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mp_deq_rvalid && deq_rsp_cap) |-> writer_ok[deq_rsp_bank] && writer[deq_rsp_bank].softcap);

  a_slope_beat_due :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mp_deq_rvalid && deq_rsp_slope) |-> writer_ok[deq_rsp_bank] && writer[deq_rsp_bank].alibi);

  // A pass whose job sees an abort or a fault at any time after its pop may
  // write what it likes.
  logic bank_tainted[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_tainted[0] <= 1'b0;
      bank_tainted[1] <= 1'b0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (writer_ok[b] && (cmd_abort[writer[b].tag] || faulted[writer[b].tag] ||
                             (deq_fault_valid && (deq_fault_tag == writer[b].tag)))) begin
          bank_tainted[b] <= 1'b1;
        end
      end
      if (deq_rec_pop) begin
        bank_tainted[pop_bank] <= cmd_abort[deq_rec_tag] || faulted[deq_rec_tag] ||
            (deq_fault_valid && (deq_fault_tag == deq_rec_tag));
      end
    end
  end

  // Assertions sample these signals, not a function's view after the edge.
  logic bank_open[2];
  logic writer_quiet[2];
  logic [31:0] expected_slope[2][NUM_ROWS];
  logic [23:0] expected_qpos[2][NUM_ROWS];
  always_comb begin
    int word;
    int count;
    for (int b = 0; b < 2; b++) begin
      bank_open[b] = writer_ok[b] && (logit_frees + 1 >= writer[b].index);
      writer_quiet[b] = !bank_tainted[b] && !cmd_abort[writer[b].tag] && !faulted[writer[b].tag] &&
          !(deq_fault_valid && (deq_fault_tag == writer[b].tag)) && writer[b].loads;
      for (int r = 0; r < NUM_ROWS; r++) begin
        word = int'(writer[b].q0 % 8) + r % ((writer[b].group == 0) ? 1 : int'(writer[b].group));
        expected_slope[b][r] = beat_slope[b][word/8][(word%8)*32+:32];
        count = $countones(row_bitmap[b][r]);
        if (count == 0) count = 1;
        expected_qpos[b][r] = writer[b].tree ? writer[b].prefix + 24'(count - 1) :
            writer[b].qpos + 24'(writer[b].token[r*3+:3]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      logit_frees <= 0;
      for (int b = 0; b < 2; b++) begin
        cfg_pass[b] <= '1;
        cap_pass[b] <= '1;
        for (int r = 0; r < NUM_ROWS; r++) begin
          slope_pass[b][r] <= '1;
          qpos_pass[b][r]  <= '1;
        end
      end
    end else begin
      logit_frees <= logit_frees + logit_bank_free;
      if (deq_logit_cfg_we) cfg_pass[deq_logit_cfg_bank] <= writer[deq_logit_cfg_bank].index;
      if (deq_logit_cap_we) cap_pass[deq_logit_cap_bank] <= writer[deq_logit_cap_bank].index;
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (deq_logit_slope_we[r]) begin
          slope_pass[deq_logit_slope_bank][r] <= writer[deq_logit_slope_bank].index;
        end
        if (deq_logit_qpos_we[r]) begin
          qpos_pass[deq_logit_qpos_bank][r] <= writer[deq_logit_qpos_bank].index;
        end
      end
    end
  end

  int unsigned logit_cfgs;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) logit_cfgs <= 0;
    else logit_cfgs <= logit_cfgs + deq_logit_cfg_we;
  end

  a_logit_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_logit_cfg_we |-> (deq_logit_cfg_bank == logit_cfgs[0]));

  // The pass being written is the next to earn its credit. Its settings, CAP,
  // slopes and positions are written in the cycle of its credit.
  wire logit_rows_we = (deq_logit_slope_we != '0) || (deq_logit_qpos_we != '0);

  a_logit_cap_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_logit_cap_we |-> (deq_logit_cap_bank == credits[0]));

  a_logit_slope_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_slope_we != '0) |-> (deq_logit_slope_bank == credits[0]));

  a_logit_qpos_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_qpos_we != '0) |-> (deq_logit_qpos_bank == credits[0]));

  a_logit_cfg_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_cap_we || logit_rows_we) |-> deq_logit_cfg_we);

  a_logit_cfg_credit :
  assert property (@(posedge clk) disable iff (!rst_n) deq_q_loaded == deq_logit_cfg_we);

  // A free pulse names a credited pass not yet freed, as the bank proof assumes
  a_logit_free_known :
  assert property (@(posedge clk) disable iff (!rst_n) logit_bank_free |-> (logit_frees < credits));

  // No write before the bank's free pulse
  a_logit_cfg_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_logit_cfg_we |-> bank_open[deq_logit_cfg_bank]);

  a_logit_cap_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_logit_cap_we |-> bank_open[deq_logit_cap_bank]);

  a_logit_slope_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_slope_we != '0) |-> bank_open[deq_logit_slope_bank]);

  a_logit_qpos_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_qpos_we != '0) |-> bank_open[deq_logit_qpos_bank]);

  // Values written
  a_logit_cfg_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_logit_cfg_we |-> (deq_logit_cfg_softcap == writer[deq_logit_cfg_bank].softcap) &&
      (deq_logit_cfg_alibi == writer[deq_logit_cfg_bank].alibi));

  a_logit_cap_value :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_logit_cap_we && writer_quiet[deq_logit_cap_bank]) |->
      writer[deq_logit_cap_bank].softcap && cap_seen[deq_logit_cap_bank] &&
      (deq_logit_cap == beat_cap[deq_logit_cap_bank]));

  for (genvar r = 0; r < NUM_ROWS; r++) begin : g_logit_row
    a_logit_slope_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      (deq_logit_slope_we[r] && writer_quiet[deq_logit_slope_bank] &&
        writer[deq_logit_slope_bank].rows[r]) |-> writer[deq_logit_slope_bank].alibi &&
        (deq_logit_slope[r*32+:32] == expected_slope[deq_logit_slope_bank][r]));

    a_logit_qpos_value :
    assert property (@(posedge clk) disable iff (!rst_n)
      (deq_logit_qpos_we[r] && writer_quiet[deq_logit_qpos_bank] &&
        writer[deq_logit_qpos_bank].rows[r]) |->
        (deq_logit_qpos[r*24+:24] == expected_qpos[deq_logit_qpos_bank][r]));
  end

  // The credit waits for the logit bank
  logic [NUM_ROWS-1:0] slope_done;
  logic [NUM_ROWS-1:0] qpos_done;
  always_comb begin
    for (int r = 0; r < NUM_ROWS; r++) begin
      slope_done[r] = (slope_pass[load_head.bank][r] == load_head.index) ||
          (deq_logit_slope_we[r] && (deq_logit_slope_bank == load_head.bank));
      qpos_done[r] = (qpos_pass[load_head.bank][r] == load_head.index) ||
          (deq_logit_qpos_we[r] && (deq_logit_qpos_bank == load_head.bank));
    end
  end

  a_loaded_logit_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_q_loaded |-> (logit_frees + 1 >= load_head.index));

  a_loaded_logit_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
    deq_q_loaded |-> (cfg_pass[load_head.bank] == load_head.index) ||
      (deq_logit_cfg_we && (deq_logit_cfg_bank == load_head.bank)));

  a_loaded_logit_cap :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_q_loaded && load_head.softcap && writer_quiet[load_head.bank]) |->
      (cap_pass[load_head.bank] == load_head.index) ||
      (deq_logit_cap_we && (deq_logit_cap_bank == load_head.bank)));

  a_loaded_logit_rows :
  assert property (@(posedge clk) disable iff (!rst_n)
    (deq_q_loaded && load_head.alibi && writer_quiet[load_head.bank]) |->
      ((slope_done & load_head.rows) == load_head.rows) &&
      ((qpos_done & load_head.rows) == load_head.rows));

  c_logit_bank_wait :
  cover property (@(posedge clk) disable iff (!rst_n) deq_logit_cfg_we && $past(
      logit_bank_free, 2
  ) && (logit_frees + 1 == writer[deq_logit_cfg_bank].index));

  c_logit_tree_rows :
  cover property (@(posedge clk) disable iff (!rst_n)
    deq_q_loaded && load_head.alibi && load_head.tree && load_head.loads);

  // FP4 FOLD
  // A folded element stays within the ranges of its block format, and a chunk is
  // flagged exactly when a block scale that it uses is NaN, an element reaches
  // 2^128 or its FP32 scale is non-finite. Bytes past d = 64 scale no element.
  function automatic logic scale_nan(input logic [63:0] bscale, input logic [1:0] bfmt,
                                     input logic [1:0] hd);
    int bytes;
    logic [7:0] code;
    scale_nan = 1'b0;
    bytes = ((bfmt == BFMT_NV) ? 8 : 4) >> (hd == HD_64);
    for (int b = 0; b < bytes; b++) begin
      code = bscale[b*8+:8];
      if ((bfmt == BFMT_NV) ? (code[6:0] == 7'h7F) : (code == 8'hFF)) scale_nan = 1'b1;
    end
  endfunction

  function automatic logic chunk_over(input logic [CHUNK_W-1:0] elems);
    int mag;
    int top;
    chunk_over = 1'b0;
    for (int e = 0; e < CHUNK_W / DEC_W; e++) begin
      mag = int'(elems[e*DEC_W+DEC_MAG_LSB+:DEC_MAG_W]);
      top = int'($signed(elems[e*DEC_W+DEC_EXP_LSB+:DEC_EXP_W]));
      for (int m = mag; m > 1; m = m / 2) top++;
      if ((mag != 0) && (top >= 128)) chunk_over = 1'b1;
    end
  endfunction

  function automatic logic chunk_in_range(input logic [CHUNK_W-1:0] elems, input logic [1:0] bfmt);
    int mag;
    int exponent;
    chunk_in_range = 1'b1;
    for (int e = 0; e < CHUNK_W / DEC_W; e++) begin
      mag = int'(elems[e*DEC_W+DEC_MAG_LSB+:DEC_MAG_W]);
      exponent = int'($signed(elems[e*DEC_W+DEC_EXP_LSB+:DEC_EXP_W]));
      if ((bfmt == BFMT_NV) ? ((mag > 45) || (exponent < -10) || (exponent > 6)) :
          ((mag > 3) || (exponent < -128) || (exponent > 129))) begin
        chunk_in_range = 1'b0;
      end
    end
  endfunction

  wire k_fp4_in = kvf_k_valid && (kvf_k_kind == KIND_DATA_C) && (deq_cur_dtype == DTYPE_FP4);
  wire v_fp4_in = kvf_v_valid && (deq_cur_dtype == DTYPE_FP4);
  wire k_nan_in = scale_nan(kvf_k_bscale, deq_cur_bfmt, deq_cur_hd);
  wire v_nan_in = scale_nan(kvf_v_bscale, deq_cur_bfmt, deq_cur_hd);

  a_fp4_format :
  assert property (@(posedge clk) disable iff (!rst_n)
    (k_fp4_in || v_fp4_in) |-> (deq_cur_bfmt == BFMT_MX) || (deq_cur_bfmt == BFMT_NV));

  a_k_fp4_range :
  assert property (@(posedge clk) disable iff (!rst_n) history && $past(
      k_fp4_in, DEQ_K_LAT
  ) |-> chunk_in_range(
      deq_k_elem, $past(deq_cur_bfmt, DEQ_K_LAT)
  ));

  a_v_fp4_range :
  assert property (@(posedge clk) disable iff (!rst_n) history && $past(
      v_fp4_in, DEQ_V_LAT
  ) |-> chunk_in_range(
      deq_v_elem, $past(deq_cur_bfmt, DEQ_V_LAT)
  ));

  a_k_fp4_flag :
  assert property (@(posedge clk) disable iff (!rst_n) history && $past(
      k_fp4_in, DEQ_K_LAT
  ) |-> deq_k_nonfinite == ($past(
      k_nan_in, DEQ_K_LAT
  ) || chunk_over(
      deq_k_elem
  ) || deq_k_scale_flag));

  a_v_fp4_flag :
  assert property (@(posedge clk) disable iff (!rst_n) history && $past(
      v_fp4_in, DEQ_V_LAT
  ) |-> deq_v_nonfinite == ($past(
      v_nan_in, DEQ_V_LAT
  ) || chunk_over(
      deq_v_elem
  ) || deq_v_scale_flag));

  c_k_fp4_over :
  cover property (@(posedge clk) disable iff (!rst_n) history && $past(
      k_fp4_in, DEQ_K_LAT
  ) && chunk_over(
      deq_k_elem
  ) && !$past(
      k_nan_in, DEQ_K_LAT
  ));

  c_v_fp4_nan_scale :
  cover property (@(posedge clk) disable iff (!rst_n)
    v_fp4_in && v_nan_in && (deq_cur_bfmt == BFMT_NV));

  // KNOWN CONTROL
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        deq_m_arvalid,
        deq_q_we,
        deq_q_loaded,
        deq_k_valid,
        deq_v_valid,
        deq_fault_valid,
        deq_rec_pop,
        deq_tree_we,
        deq_logit_cfg_we,
        deq_logit_cap_we,
        deq_logit_slope_we,
        deq_logit_qpos_we
      }
  ));

endmodule

bind hh_deq hh_deq_chk #(
    .NUM_ROWS(NUM_ROWS),
    .CHUNK_W (DOT_WIDTH * DEC_W)
) u_chk (
    .*,
    .deq_cur_dtype     (deq_cur_dtype_q),
    .deq_cur_bfmt      (deq_cur_bfmt_q),
    .deq_cur_hd        (deq_cur_hd_q),
    .deq_k_scale_flag  (deq_k_scale_nonfinite_s3),
    .deq_v_scale_flag  (deq_v_scale_nonfinite_s3),
    .deq_pp_tag        (deq_pp_out[1:0]),
    .deq_bf_valid      (u_qload.deq_bf_valid),
    .deq_bank_busy     (u_qload.deq_bank_busy_q),
    .deq_bank_free_ptr (u_qload.deq_bank_free_ptr_q),
    .deq_issue_any     (u_qload.deq_issue_any),
    .deq_issue_tag     (u_qload.deq_cur_tag_q),
    .deq_rsp_tag       (u_qload.deq_rsp_tag),
    .deq_rsp_mask      (u_qload.deq_bf_mask),
    .deq_rsp_freq      (u_qload.deq_bf_freq),
    .deq_issue_mask    (u_qload.deq_issue_mask),
    .deq_issue_freq    (u_qload.deq_issue_freq),
    .deq_rec_maddr     (seq_deq_rec[R_MADDR_LSB+:ADDR_W]),
    .deq_rec_mlen      (seq_deq_rec[R_MLEN_LSB+:R_MLEN_W]),
    .deq_rec_hd        (seq_deq_rec[R_HD_LSB+:HD_W]),
    .deq_rec_rmode     (seq_deq_rec[R_RMODE_LSB+:RMODE_W]),
    .deq_rec_rdim      (seq_deq_rec[R_RDIM_LSB+:RDIM_W]),
    .deq_rec_raddr     (seq_deq_rec[R_RADDR_LSB+:ADDR_W]),
    .deq_rec_tag       (seq_deq_rec[R_TAG_LSB+:TAG_W]),
    .deq_rec_type      (seq_deq_rec[R_TYPE_LSB+:JOB_TYPE_W]),
    .deq_mask_addr     (u_qload.deq_cur_maddr_q[11:5]),
    .deq_mask_len      (u_qload.deq_cur_mlen_q),
    .deq_rec_tree      (seq_deq_rec[R_TREE_BIT]),
    .deq_rec_empty     (seq_deq_rec[R_EMPTY_BIT]),
    .deq_rec_tsize     (seq_deq_rec[R_TSIZE_LSB+:TSIZE_W]),
    .deq_rec_rows      (seq_deq_rec[R_ROWS_LSB+:NUM_ROWS]),
    .deq_tree_done     (u_qload.deq_tree_done),
    .deq_tree_done_slot(u_qload.deq_tree_done_slot),
    .deq_slot_valid    (u_qload.deq_slot_valid_q),
    .deq_issue_cap     (u_qload.deq_issue_cap),
    .deq_issue_slope   (u_qload.deq_issue_slope),
    .deq_rsp_cap       (u_qload.deq_bf_cap),
    .deq_rsp_slope     (u_qload.deq_bf_slope),
    .deq_rsp_bank      (u_qload.deq_bf_bank),
    .deq_rsp_beat      (u_qload.deq_beat_q[0]),
    .deq_rec_softcap   (seq_deq_rec[R_SOFTCAP_BIT]),
    .deq_rec_alibi     (seq_deq_rec[R_ALIBI_BIT]),
    .deq_rec_laddr     (seq_deq_rec[R_LADDR_LSB+:ADDR_W]),
    .deq_rec_kvh       (seq_deq_rec[R_KVH_LSB+:KVH_W]),
    .deq_rec_group     (seq_deq_rec[R_GROUP_LSB+:GROUP_W]),
    .deq_rec_qpos      (seq_deq_rec[R_QPOS_LSB+:POS_W]),
    .deq_rec_prefix    (seq_deq_rec[R_PREFIX_LSB+:POS_W]),
    .deq_rec_token     (seq_deq_rec[R_TOKEN_LSB+:NUM_ROWS*R_TOKEN_W])
);
