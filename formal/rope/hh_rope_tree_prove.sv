// Proof harness of the key phases of hh_rope: a key's phase is its phase position times F, at a reduced width.
module hh_rope_tree_prove (
    input         clk,
    input         rst_n,
    input         cfg_we,
    input         cfg_bank,
    input [  1:0] cfg_mode,
    input [  1:0] cfg_dim,
    input [  1:0] cfg_hd,
    input [ 23:0] cfg_kfirst,
    input         cfg_tree,
    input         cfg_alibi,
    input [ 23:0] cfg_prefix,
    input [  6:0] cfg_tsize,
    input         f_we,
    input         f_bank,
    input [  4:0] f_beat,
    input [255:0] f_data,
    input         map_we,
    input         map_bank,
    input [  3:0] map_beat,
    input [255:0] map_data,
    input         k_valid,
    input [  1:0] k_kind,
    input [  1:0] k_tag,
    input [ 23:0] k_pos,
    input [  6:0] pick_in
);

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"
  `include "hh_rope_count.vh"

  // The unit as it ships, except that the followed lane keeps a 10-bit phase, the
  // low bits of its frequency and base product. Lane 5 holds pair 5 in slot 0 (beat
  // 1, word 1) and turns in every RoPE pass.
  localparam PHASE_W = 10;
  localparam LANE = 5;
  localparam [3:0] LANE_BEAT = LANE / 4;
  localparam LANE_WORD = LANE % 4;

  defparam dut.g_lane[LANE].u_lane.u_phase.PHASE_W = PHASE_W;

  /* verilator lint_off PINCONNECTEMPTY */
  hh_rope dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .deq_rope_cfg_we    (cfg_we),
      .deq_rope_cfg_bank  (cfg_bank),
      .deq_rope_cfg_mode  (cfg_mode),
      .deq_rope_cfg_dim   (cfg_dim),
      .deq_rope_cfg_hd    (cfg_hd),
      .deq_rope_cfg_kfirst(cfg_kfirst),
      .deq_rope_cfg_tree  (cfg_tree),
      .deq_rope_cfg_alibi (cfg_alibi),
      .deq_rope_cfg_prefix(cfg_prefix),
      .deq_rope_cfg_tsize (cfg_tsize),
      .deq_rope_f_we      (f_we),
      .deq_rope_f_bank    (f_bank),
      .deq_rope_f_beat    (f_beat),
      .deq_rope_f_data    (f_data),
      .deq_rope_map_we    (map_we),
      .deq_rope_map_bank  (map_bank),
      .deq_rope_map_beat  (map_beat),
      .deq_rope_map_data  (map_data),
      .deq_k_valid        (k_valid),
      .deq_k_kind         (k_kind),
      .deq_k_tag          (k_tag),
      .deq_k_pos          (k_pos),
      .deq_k_chunk        (1'b0),
      .deq_k_last         (1'b0),
      .deq_k_elem         ({(128 * DEC_W) {1'b0}}),
      .deq_k_scale        ({FP32_W{1'b0}}),
      .deq_k_nonfinite    (1'b0),
      .rope_k_valid       (),
      .rope_k_kind        (),
      .rope_k_tag         (),
      .rope_k_pos         (),
      .rope_k_position    (),
      .rope_k_chunk       (),
      .rope_k_last        (),
      .rope_k_elem        (),
      .rope_k_scale       (),
      .rope_k_nonfinite   ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // TAPS
  // The pass path and bank count are proved by hh_rope_path_prove.
  wire path_start = dut.path_start;
  wire path_take = dut.path_take;
  wire path_bank = dut.path_bank;
  wire path_next = dut.path_next;
  wire [23:0] key_position = dut.key_position;
  wire lane_step = dut.g_lane[LANE].u_lane.key_en;
  wire lane_bank = dut.g_lane[LANE].u_lane.key_bank;
  wire lane_slot = dut.g_lane[LANE].u_lane.key_slot;
  wire [6:0] lane_delta = dut.g_lane[LANE].u_lane.key_delta;
  wire [PHASE_W-1:0] lane_phase = dut.g_lane[LANE].u_lane.lane_phase[PHASE_W-1:0];
  wire [PHASE_W-1:0] lane_acc[0:3];
  wire [PHASE_W-1:0] lane_freq[0:3];
  genvar g;
  generate
    for (g = 0; g < 4; g = g + 1) begin : g_entry
      assign lane_acc[g]  = dut.g_lane[LANE].u_lane.u_phase.phase_acc_q[g][PHASE_W-1:0];
      assign lane_freq[g] = dut.g_lane[LANE].u_lane.u_phase.phase_freq_q[g][PHASE_W-1:0];
    end
  endgenerate

  // NODE
  // One node of one bank, chosen freely in the first cycle, stands for every node.
  reg started_q = 1'b0;
  reg sel_bank;
  reg [5:0] sel_node;
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) {sel_bank, sel_node} <= pick_in;
  end

  wire [5:0] sel_depth = dut.u_map.map_depth_q[{sel_bank, sel_node}];

  // SETTINGS AS WRITTEN
  reg [1:0] set_mode[0:1];
  reg [1:0] set_dim[0:1];
  reg [1:0] set_hd[0:1];
  reg [23:0] set_kfirst[0:1];
  reg set_tree[0:1];
  reg set_alibi[0:1];
  reg [23:0] set_prefix[0:1];
  reg [6:0] set_tsize[0:1];
  reg [1:0] set_valid;  // written since reset
  reg [1:0] set_fresh;  // written since the bank's last START
  reg [1:0] since_write[0:1];  // cycles since the bank's last write, up to 3

  always @(posedge clk) begin
    if (cfg_we) begin
      set_mode[cfg_bank]   <= cfg_mode;
      set_dim[cfg_bank]    <= cfg_dim;
      set_hd[cfg_bank]     <= cfg_hd;
      set_kfirst[cfg_bank] <= cfg_kfirst;
      set_tree[cfg_bank]   <= cfg_tree;
      set_alibi[cfg_bank]  <= cfg_alibi;
      set_prefix[cfg_bank] <= cfg_prefix;
      set_tsize[cfg_bank]  <= cfg_tsize;
    end
  end

  integer b;
  always @(posedge clk) begin
    if (!rst_n) begin
      set_valid      <= 2'b00;
      set_fresh      <= 2'b00;
      since_write[0] <= 2'd3;
      since_write[1] <= 2'd3;
    end else begin
      if (path_start) set_fresh[path_next] <= 1'b0;
      if (cfg_we) begin
        set_valid[cfg_bank] <= 1'b1;
        set_fresh[cfg_bank] <= 1'b1;
      end
      for (b = 0; b < 2; b = b + 1) begin
        if ((cfg_we && cfg_bank == b) || (f_we && f_bank == b) || (map_we && map_bank == b))
          since_write[b] <= 2'd0;
        else if (since_write[b] != 2'd3) since_write[b] <= since_write[b] + 1'b1;
      end
    end
  end

  // PASSES
  // A pass is open from START to END, and the gate waits ROPE_LAT cycles after the
  // END of a long pass. The bank of the pass is busy until then. A tree pass with
  // ALiBi takes the long path without RoPE, and its lanes do not turn.
  wire item_start = k_valid && (k_kind == KIND_START);
  wire item_end = k_valid && (k_kind == KIND_END);
  wire key_in = path_take && (k_kind == KIND_DATA);
  wire pass_rope = (set_mode[path_bank] != RMODE_NONE);
  wire pass_long_bank = pass_rope || (set_tree[path_bank] && set_alibi[path_bank]);

  reg pass_open;
  reg [4:0] drain;
  reg [23:0] next_pos;  // position of the pass's next key

  always @(posedge clk) begin
    if (!rst_n) begin
      pass_open <= 1'b0;
      drain     <= 5'd0;
    end else begin
      if (item_start) pass_open <= 1'b1;
      if (item_end) pass_open <= 1'b0;
      if (item_end && path_take) drain <= ROPE_LAT[4:0];
      else if (drain != 0) drain <= drain - 1'b1;
    end
    if (item_start) next_pos <= set_kfirst[path_next];
    else if (key_in) next_pos <= next_pos + 1'b1;
  end

  wire busy_any = pass_open || (drain != 0);
  wire [1:0] busy = (busy_any ? (path_bank ? 2'b10 : 2'b01) : 2'b00) |
      (item_start ? (path_next ? 2'b10 : 2'b01) : 2'b00);

  // BITMAP OF THE NODE
  // A beat written in the cycle of its bank's settings belongs to no pass.
  reg map_s1;
  reg map_stale_s1;
  reg map_bank_s1;
  reg [3:0] map_beat_s1;
  reg [63:0] map_word_s1;
  reg [6:0] map_tsize_s1;
  reg sel_loaded;  // the node's beat landed since its bank's settings
  reg [63:0] sel_bits;
  reg [6:0] sel_tsize;

  always @(posedge clk) begin
    map_stale_s1 <= cfg_we && (cfg_bank == map_bank);
    map_bank_s1  <= map_bank;
    map_beat_s1  <= map_beat;
    map_word_s1  <= map_data[64*sel_node[1:0]+:64];
    map_tsize_s1 <= set_tsize[map_bank];
    if (!rst_n) begin
      map_s1     <= 1'b0;
      sel_loaded <= 1'b0;
    end else begin
      map_s1 <= map_we;
      if (map_s1 && !map_stale_s1 && (map_bank_s1 == sel_bank) && (map_beat_s1 == sel_node[5:2])) begin
        sel_loaded <= 1'b1;
        sel_bits   <= map_word_s1;
        sel_tsize  <= map_tsize_s1;
      end
      if (cfg_we && (cfg_bank == sel_bank)) sel_loaded <= 1'b0;
    end
  end

  // c_m - 1 from the bitmap and N, as the interface specification counts it
  function automatic [63:0] below_of;
    input [6:0] tsize;
    integer i;
    begin
      for (i = 0; i < 64; i = i + 1) below_of[i] = (i < tsize);
    end
  endfunction

  function automatic [5:0] depth_of;
    input [63:0] bits;
    input [6:0] tsize;
    reg [6:0] count;
    begin
      count = count_of(bits & below_of(tsize));
      depth_of = (count == 0) ? 6'd0 : count[5:0] - 1'b1;
    end
  endfunction

  // The set-bit count of a bitmap word is proved by hh_rope_count_prove (task
  // count) and taken as given for the four words of the depth table's write.
  genvar w;
  generate
    for (w = 0; w < 4; w = w + 1) begin : g_count
      always @(*) begin
        assume (dut.u_map.g_word[w].count ==
                count_of(dut.u_map.map_data_s1[64*w+:64] & dut.u_map.map_below_s1));
      end
    end
  endgenerate

  // FREQUENCIES OF THE LANE
  reg f_s1;
  reg f_s2;
  reg f_stale_s1;
  reg f_stale_s2;
  reg f_bank_s1;
  reg f_bank_s2;
  reg [4:0] f_beat_s1;
  reg [4:0] f_beat_s2;
  reg [PHASE_W-1:0] f_freq_s1;
  reg [PHASE_W-1:0] f_freq_s2;
  reg [23:0] f_kfirst_s1;
  reg [23:0] f_kfirst_s2;

  always @(posedge clk) begin
    f_stale_s1  <= cfg_we && (cfg_bank == f_bank);
    f_stale_s2  <= f_stale_s1 || (cfg_we && (cfg_bank == f_bank_s1));
    f_bank_s1   <= f_bank;
    f_bank_s2   <= f_bank_s1;
    f_beat_s1   <= f_beat;
    f_beat_s2   <= f_beat_s1;
    f_freq_s1   <= f_data[64*LANE_WORD+:PHASE_W];
    f_freq_s2   <= f_freq_s1;
    f_kfirst_s1 <= set_kfirst[f_bank];
    f_kfirst_s2 <= f_kfirst_s1;
    if (!rst_n) begin
      f_s1 <= 1'b0;
      f_s2 <= 1'b0;
    end else begin
      f_s1 <= f_we;
      f_s2 <= f_s1;
    end
  end

  wire lane_land = f_s2 && (f_beat_s2[3:0] == LANE_BEAT);
  wire [1:0] land_entry = {f_bank_s2, f_beat_s2[4]};
  wire [PHASE_W-1:0] land_base = f_kfirst_s2[PHASE_W-1:0] * f_freq_s2;

  // REFERENCE OF THE LANE
  // Entry {bank, slot} keeps its F, the position of its next step and the phase of
  // that position, which adds F once per step.
  wire [1:0] step_entry = {lane_bank, lane_slot};
  reg [PHASE_W-1:0] ref_freq[0:3];
  reg [PHASE_W-1:0] ref_acc[0:3];
  reg [23:0] ref_pos[0:3];
  reg [3:0] ref_loaded;  // landed since the bank's settings
  reg [3:0] ref_fresh;  // and not stepped since
  integer e;

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_loaded <= 4'b0000;
      ref_fresh  <= 4'b0000;
    end else begin
      if (lane_step) begin
        ref_acc[step_entry]   <= ref_acc[step_entry] + ref_freq[step_entry];
        ref_pos[step_entry]   <= ref_pos[step_entry] + 1'b1;
        ref_fresh[step_entry] <= 1'b0;
      end
      if (lane_land && !f_stale_s2) begin
        ref_freq[land_entry]   <= f_freq_s2;
        ref_acc[land_entry]    <= land_base;
        ref_pos[land_entry]    <= f_kfirst_s2;
        ref_loaded[land_entry] <= 1'b1;
        ref_fresh[land_entry]  <= 1'b1;
      end
      if (cfg_we) begin
        for (e = 0; e < 4; e = e + 1) begin
          if (e / 2 == cfg_bank) ref_loaded[e] <= 1'b0;
        end
      end
    end
  end

  // KEYS IN FLIGHT
  reg key_s1;
  reg key_s2;
  reg [23:0] pos_s1;
  reg [23:0] pos_s2;

  always @(posedge clk) begin
    pos_s1 <= k_pos;
    pos_s2 <= pos_s1;
    if (!rst_n) begin
      key_s1 <= 1'b0;
      key_s2 <= 1'b0;
    end else begin
      key_s1 <= key_in;
      key_s2 <= key_s1;
    end
  end

  // PHASE POSITION
  // Tree key j = PREFIX + m sits at PREFIX + c_m - 1 and adds c_m - 1 - m to its own
  // position. Every other key sits at j.
  function automatic [24:0] offset_of;
    input [23:0] pos;
    begin
      offset_of = {1'b0, pos} - {1'b0, set_prefix[path_bank]};
    end
  endfunction

  function automatic tree_key_of;
    input [23:0] pos;
    reg [24:0] offset;
    begin
      offset = offset_of(pos);
      tree_key_of = set_tree[path_bank] && !offset[24] && (offset < {18'd0, set_tsize[path_bank]});
    end
  endfunction

  wire [24:0] arrive_offset = offset_of(k_pos);
  wire arrive_tree = tree_key_of(k_pos);
  wire arrive_sel = arrive_tree && (path_bank == sel_bank) && (arrive_offset[5:0] == sel_node);
  wire [24:0] step_offset = offset_of(pos_s2);
  wire step_tree = tree_key_of(pos_s2);
  wire step_sel = step_tree && (path_bank == sel_bank) && (step_offset[5:0] == sel_node);
  wire step_checked = !step_tree || step_sel;
  wire arrive_checked = !arrive_tree || arrive_sel;
  wire [5:0] sel_want = depth_of(sel_bits, set_tsize[sel_bank]);
  wire [6:0] step_delta = step_tree ? ({1'b0, sel_want} - {1'b0, step_offset[5:0]}) : 7'd0;
  wire [PHASE_W-1:0] step_delta_ext = {{(PHASE_W - 7) {step_delta[6]}}, step_delta};
  wire [PHASE_W-1:0] lane_delta_ext = {{(PHASE_W - 7) {lane_delta[6]}}, lane_delta};

  // NEIGHBOURS
  // Each rule is asserted in simulation by hh_rope_chk: writes only to an idle
  // bank, the START's own cycle included, and beats after their settings
  // (a_*_idle_write, a_freq_after_cfg, a_map_after_cfg), a START after its
  // settings and after its writes have landed (a_cfg_before_start,
  // a_write_lands), item order and the gate's wait (a_item_order, a_gate_wait),
  // keys at consecutive positions from KFIRST (a_key_order), tree keys below
  // PREFIX + N (a_tree_key_range), and a depth or phase read only of an entry
  // written for the pass (a_depth_read_written, a_phase_read_written). The key
  // order comes from hh_deq and cannot be proved here. The settings take the
  // interface's codes, and passes of d = 256 are left out.
  always @(*) begin
    assume (started_q || !rst_n);
    if (rst_n) begin
      if (cfg_we) begin
        assume (!busy[cfg_bank]);
        assume (cfg_mode != 2'd3);
        assume (cfg_dim != 2'd3);
        assume ((cfg_hd == HD_64) || (cfg_hd == HD_128));
      end
      if (f_we) assume (set_fresh[f_bank] && !busy[f_bank]);
      if (map_we) assume (set_fresh[map_bank] && !busy[map_bank]);
      if (k_valid) begin
        assume (drain == 0);
        assume (pass_open == ((k_kind == KIND_DATA) || (k_kind == KIND_END)));
        if (k_kind == KIND_START) assume (set_fresh[path_next] && (since_write[path_next] == 2'd3));
      end
      if (key_in) begin
        assume (k_pos == next_pos);
        if (set_tree[path_bank]) begin
          assume ({1'b0, k_pos} < {1'b0, set_prefix[path_bank]} + {18'd0, set_tsize[path_bank]});
          assume (set_tsize[path_bank] <= 7'd64);
        end
        if (arrive_sel) assume (sel_loaded);
      end
      if (lane_step) assume (ref_loaded[step_entry]);
    end
  end

`ifdef PROVE_MATH
  // PROPERTY
  // On the reference alone: the position that a key's delta moves the reference
  // to is the key's phase position, PREFIX + c_m - 1 for a tree key and p for any
  // other. The state task shows that the lane steps at the key in the second
  // register with the reference's position, a tree key's node below 64 and the
  // key's delta, and that its phase is the reference's accumulator plus delta x F.
  // The math task of hh_rope_phase_prove shows, for the same reference steps,
  // that this phase is the moved position times F.
  wire [23:0] step_delta_pos = {{17{step_delta[6]}}, step_delta};
  wire [23:0] tree_position = set_prefix[path_bank] + {18'd0, sel_want};

  always @(*) begin
    if (rst_n && started_q && lane_step) begin
      assume (ref_pos[step_entry] == pos_s2);
      if (step_tree) assume (step_offset < 25'd64);
    end
  end

  always @(*) begin
    if (rst_n && started_q && lane_step && step_checked) begin
      assert (ref_pos[step_entry] + step_delta_pos == (step_tree ? tree_position : pos_s2));
    end
  end
`else
  // PROPERTIES
  // Every key of a RoPE pass steps the lane once, two cycles after it arrives, at
  // the reference's position for the pass's bank, with the key's delta, and the
  // phase is the accumulator plus delta x F. A key of a long pass without RoPE
  // steps nothing. Every key of a long pass enters the side record with its
  // position, PREFIX + c_m - 1 for a tree key and p for any other.
  wire [23:0] arrive_position = arrive_tree ? (set_prefix[path_bank] + {18'd0, sel_want}) : k_pos;

  always @(*) begin
    if (rst_n && started_q) begin
      assert (lane_step == (key_s2 && pass_rope));
      if (key_in && arrive_checked) assert (key_position == arrive_position);
      if (lane_step) begin
        assert ((lane_bank == path_bank) && !lane_slot);
        assert (ref_pos[step_entry] == pos_s2);
        if (step_tree) assert (step_offset < 25'd64);
        if (step_checked) assert (lane_delta == step_delta);
        assert (lane_phase == ref_acc[step_entry] + lane_delta_ext * ref_freq[step_entry]);
      end
    end
  end

  // INVARIANTS
  wire pass_long = pass_open && pass_long_bank;
  wire [1:0] pass_entry = {path_bank, 1'b0};
  wire [7:0] pass_pairs = (8'd32 << set_hd[path_bank]) >> set_dim[path_bank];

  always @(*) begin
    if (rst_n && started_q) begin
      // Settings and the pass's copy
      for (b = 0; b < 2; b = b + 1) begin
        if (set_valid[b]) begin
          assert (dut.cfg_mode_q[b] == set_mode[b]);
          assert (dut.cfg_dim_q[b] == set_dim[b]);
          assert (dut.cfg_hd_q[b] == set_hd[b]);
          assert (dut.cfg_kfirst_q[b] == set_kfirst[b]);
          assert (dut.cfg_tree_q[b] == set_tree[b]);
          assert (dut.cfg_alibi_q[b] == set_alibi[b]);
          assert (dut.cfg_prefix_q[b] == set_prefix[b]);
          assert (dut.cfg_tsize_q[b] == set_tsize[b]);
          assert ((set_mode[b] != 2'd3) && (set_dim[b] != 2'd3) && !set_hd[b][1]);
        end
        if (set_fresh[b]) assert (set_valid[b]);
      end
      assert (dut.u_path.path_long_q == pass_long);
      if (busy_any) begin
        assert (set_valid[path_bank] && !set_fresh[path_bank]);
        if (pass_long_bank) begin
          assert (dut.pass_tree_q == set_tree[path_bank]);
          assert (dut.pass_prefix_q == set_prefix[path_bank]);
          assert (dut.pass_inter_q == (set_mode[path_bank] == RMODE_INTERLEAVED));
          assert (dut.pass_half_q == (set_mode[path_bank] == RMODE_HALF));
          assert (!dut.pass_cross_q);
          assert (dut.pass_pairs_q == pass_pairs);
        end
      end
      assert (!dut.pass_cross_q);
      // Keys in flight
      assert (dut.data_s1 == key_s1);
      assert (dut.data_s2 == key_s2);
      if (key_s1) assert (busy_any && pass_long_bank && (pos_s1 == next_pos - 1'b1));
      if (key_s2) assert (busy_any && pass_long_bank && (pos_s2 == next_pos - 1'b1 - key_s1));
      if (key_s2 && step_checked) assert (dut.delta_s2 == step_delta);
      if (key_s1 && !key_s2) assert (drain <= ROPE_LAT - 1);
      // The node's depth
      if (sel_loaded) begin
        assert (set_valid[sel_bank] && (sel_tsize == set_tsize[sel_bank]));
        assert (sel_depth == depth_of(sel_bits, sel_tsize));
      end
      // The lane's entries
      for (e = 0; e < 4; e = e + 1) begin
        if (ref_loaded[e]) begin
          assert (set_valid[e/2]);
          assert (lane_acc[e] == ref_acc[e]);
          assert (lane_freq[e] == ref_freq[e]);
          if (set_fresh[e/2]) assert (ref_fresh[e]);
        end
        if (ref_loaded[e] && ref_fresh[e]) assert (ref_pos[e] == set_kfirst[e/2]);
      end
      if (busy_any && pass_rope && ref_loaded[pass_entry])
        assert (ref_pos[pass_entry] == next_pos - key_s1 - key_s2);
    end
  end
`endif

endmodule
