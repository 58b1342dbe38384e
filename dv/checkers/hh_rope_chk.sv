// Bound assertions of hh_rope: paths, banks, write rules, key order, phases and positions.
module hh_rope_chk #(
    parameter DOT_WIDTH = 128
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    deq_rope_cfg_we,
    input logic                    deq_rope_cfg_bank,
    input logic [             1:0] deq_rope_cfg_mode,
    input logic [             1:0] deq_rope_cfg_dim,
    input logic [             1:0] deq_rope_cfg_hd,
    input logic [            23:0] deq_rope_cfg_kfirst,
    input logic                    deq_rope_cfg_tree,
    input logic                    deq_rope_cfg_alibi,
    input logic [            23:0] deq_rope_cfg_prefix,
    input logic [             6:0] deq_rope_cfg_tsize,
    input logic                    deq_rope_f_we,
    input logic                    deq_rope_f_bank,
    input logic [             4:0] deq_rope_f_beat,
    input logic [           255:0] deq_rope_f_data,
    input logic                    deq_rope_map_we,
    input logic                    deq_rope_map_bank,
    input logic [             3:0] deq_rope_map_beat,
    input logic [           255:0] deq_rope_map_data,
    input logic                    deq_k_valid,
    input logic [             1:0] deq_k_kind,
    input logic [             1:0] deq_k_tag,
    input logic [            23:0] deq_k_pos,
    input logic                    deq_k_chunk,
    input logic [DOT_WIDTH*18-1:0] deq_k_elem,
    input logic                    rope_k_valid,
    input logic [             1:0] rope_k_kind,
    input logic [             1:0] rope_k_tag,
    input logic [            23:0] rope_k_position,
    input logic [DOT_WIDTH*27-1:0] rope_k_elem,
    input logic                    path_take,
    input logic                    path_long,
    input logic                    path_bank,
    input logic                    path_next,
    input logic                    in_tree_key,
    input logic [            24:0] in_offset,
    input logic [             6:0] delta_s1
);

  `include "hh_pipe.vh"

  localparam logic [1:0] KIND_DATA_C = 2'd0;
  localparam logic [1:0] KIND_START_C = 2'd1;
  localparam logic [1:0] KIND_END_C = 2'd2;
  localparam int LANES = DOT_WIDTH / 2;
  localparam int KEY_RING = 128;  // keys between a key's entry and its lanes' steps

  wire in_start = deq_k_valid && (deq_k_kind == KIND_START_C);
  wire in_end = deq_k_valid && (deq_k_kind == KIND_END_C);
  wire in_data = deq_k_valid && (deq_k_kind == KIND_DATA_C);
  wire short_out = deq_k_valid && !path_take;

  // ONE ITEM PER CYCLE
  a_one_out :
  assert property (@(posedge clk) disable iff (!rst_n) !(path_long && short_out))
  else $error("a long-path and a short-path item leave hh_rope in one cycle");

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rope_k_valid == (path_long || short_out));

  // The gate sends nothing after the END of a RoPE pass until that pass has left.
  a_gate_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_end && path_take) |=> !deq_k_valid [* ROPE_LAT]);

  // ITEM ORDER
  // START and JOB_END come between passes, data and END inside one. The path
  // proof assumes this order and the gate's wait above.
  logic pass_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_open <= 1'b0;
    else if (in_start) pass_open <= 1'b1;
    else if (in_end) pass_open <= 1'b0;
  end

  a_item_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_k_valid |-> pass_open == (deq_k_kind == KIND_DATA_C || deq_k_kind == KIND_END_C))
  else $error("item of kind %0d where a pass is %s", deq_k_kind, pass_open ? "open" : "closed");

  // LONG-PATH LATENCY
  logic [4:0] long_hist[ROPE_LAT];  // {entered, kind, tag}
  int unsigned live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 0;
    else if (live < 64) live <= live + 1;
  end
  always_ff @(posedge clk) begin
    long_hist[0] <= {path_take, deq_k_kind, deq_k_tag};
    for (int t = 1; t < ROPE_LAT; t++) long_hist[t] <= long_hist[t-1];
  end
  a_long_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
      (live > ROPE_LAT) |-> (path_long == long_hist[ROPE_LAT-1][4]) &&
      (!path_long || {rope_k_kind, rope_k_tag} == long_hist[ROPE_LAT-1][3:0]));

  // BANKS
  // Pass n takes bank n mod 2, as the query banks do, and every pass's settings
  // are written, in pass order, before its START and after the bank's previous
  // pass has left.
  logic starts_odd;
  logic cfg_odd;
  logic [1:0] written;  // settings in since the bank's last START
  logic [1:0] busy;  // from START until the END has left
  logic busy_bank;
  int unsigned since_write[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_odd <= 1'b0;
      cfg_odd <= 1'b0;
      written <= 2'b00;
      busy <= 2'b00;
      busy_bank <= 1'b0;
      since_write[0] <= 100;
      since_write[1] <= 100;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if ((deq_rope_cfg_we && deq_rope_cfg_bank == 1'(b)) || (deq_rope_f_we && deq_rope_f_bank == 1'(b)) ||
            (deq_rope_map_we && deq_rope_map_bank == 1'(b)))
          since_write[b] <= 0;
        else if (since_write[b] < 100) since_write[b] <= since_write[b] + 1;
      end
      if (in_start) begin
        starts_odd <= !starts_odd;
        written[path_next] <= 1'b0;
        busy[path_next] <= 1'b1;
        busy_bank <= path_next;
      end
      if (deq_rope_cfg_we) begin
        cfg_odd <= !cfg_odd;
        written[deq_rope_cfg_bank] <= 1'b1;
      end
      if ((in_end && !path_take) || (path_long && rope_k_kind == KIND_END_C))
        busy[busy_bank] <= 1'b0;
    end
  end

  a_bank_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> path_next == starts_odd);

  a_bank_follows :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |=> path_bank == !starts_odd);

  a_cfg_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_rope_cfg_we |-> deq_rope_cfg_bank == cfg_odd)
  else $error("pass settings written out of pass order");

  a_cfg_before_start :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> written[path_next])
  else $error("START of a pass whose settings were not written");

  // Each rule is its own assertion, because the simulator of the coverage runs
  // does not apply disable iff to every operand of a property and.
  a_freq_after_cfg :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rope_f_we |-> written[deq_rope_f_bank]);

  a_map_after_cfg :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_rope_map_we |-> written[deq_rope_map_bank]);

  // The bank of a START counts as busy in the START's own cycle, because the START
  // reads its settings then.
  wire [1:0] held = busy | (in_start ? (path_next ? 2'b10 : 2'b01) : 2'b00);

  a_cfg_idle_write :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rope_cfg_we |-> !held[deq_rope_cfg_bank])
  else $error("settings written while their bank's pass is in hh_rope");

  a_freq_idle_write :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rope_f_we |-> !held[deq_rope_f_bank])
  else $error("frequencies written while their bank's pass is in hh_rope");

  a_map_idle_write :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rope_map_we |-> !held[deq_rope_map_bank])
  else $error("depths written while their bank's pass is in hh_rope");

  a_write_lands :
  assert property (@(posedge clk) disable iff (!rst_n) in_start |-> since_write[path_next] >= 3)
  else $error("START before its bank writes have landed");

  // SETTINGS SEEN BY THE CHECKER
  logic [1:0] cfg_mode_c[2];
  logic [1:0] cfg_dim_c[2];
  logic [1:0] cfg_hd_c[2];
  logic [23:0] cfg_kfirst_c[2];
  logic cfg_tree_c[2];
  logic cfg_alibi_c[2];
  logic [23:0] cfg_prefix_c[2];
  logic [6:0] cfg_tsize_c[2];
  logic [47:0] freq_c[2][128];
  logic [63:0] bitmap_c[2][64];
  always_ff @(posedge clk) begin
    if (deq_rope_cfg_we) begin
      cfg_mode_c[deq_rope_cfg_bank] <= deq_rope_cfg_mode;
      cfg_dim_c[deq_rope_cfg_bank] <= deq_rope_cfg_dim;
      cfg_hd_c[deq_rope_cfg_bank] <= deq_rope_cfg_hd;
      cfg_kfirst_c[deq_rope_cfg_bank] <= deq_rope_cfg_kfirst;
      cfg_tree_c[deq_rope_cfg_bank] <= deq_rope_cfg_tree;
      cfg_alibi_c[deq_rope_cfg_bank] <= deq_rope_cfg_alibi;
      cfg_prefix_c[deq_rope_cfg_bank] <= deq_rope_cfg_prefix;
      cfg_tsize_c[deq_rope_cfg_bank] <= deq_rope_cfg_tsize;
    end
    if (deq_rope_f_we) begin
      for (int w = 0; w < 4; w++)
      freq_c[deq_rope_f_bank][4*deq_rope_f_beat+w] <= deq_rope_f_data[64*w+:48];
    end
    if (deq_rope_map_we) begin
      for (int w = 0; w < 4; w++)
      bitmap_c[deq_rope_map_bank][4*deq_rope_map_beat+w] <= deq_rope_map_data[64*w+:64];
    end
  end

  // A pass takes the long path for RoPE, and for the key positions of a tree
  // with ALiBi.
  a_path_choice :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_start |-> path_take == ((cfg_mode_c[path_next] != 2'd0) ||
      (cfg_tree_c[path_next] && cfg_alibi_c[path_next])))
  else $error("START takes the wrong path");

  // KEY ORDER
  // The keys of a RoPE pass arrive at consecutive positions from its first key,
  // and the chunks of a key at d = 256 on consecutive cycles.
  logic pass_wide;
  logic pass_cross;  // half pairs across the chunks
  int unsigned pass_pairs;  // R / 2
  logic [23:0] next_pos;
  logic chunk_due;
  int unsigned pass_keys;
  logic [23:0] key_phase_pos[KEY_RING];  // phase positions of the latest keys
  wire start_cross = (cfg_mode_c[path_next] == 2'd2) && (cfg_hd_c[path_next] == 2'd2) &&
      (cfg_dim_c[path_next] == 2'd0);
  // A tree pass with ALiBi and without RoPE turns no pair
  wire [7:0] start_pairs = (cfg_mode_c[path_next] == 2'd0) ? 8'd0 :
      8'((32 << cfg_hd_c[path_next]) >> cfg_dim_c[path_next]);
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_due  <= 1'b0;
      pass_cross <= 1'b0;
    end else begin
      if (in_start) begin
        pass_wide  <= (cfg_hd_c[path_next] == 2'd2);
        pass_cross <= start_cross;
        pass_pairs <= start_pairs;
        next_pos   <= cfg_kfirst_c[path_next];
        pass_keys  <= 0;
      end
      chunk_due <= in_data && path_take && pass_wide && !deq_k_chunk;
      if (in_data && path_take && !deq_k_chunk) begin
        next_pos  <= deq_k_pos + 24'd1;
        pass_keys <= pass_keys + 1;
      end
    end
  end

  function automatic logic [23:0] phase_position(logic bank, logic [23:0] pos);
    logic [24:0] offset;
    int count;
    offset = {1'b0, pos} - {1'b0, cfg_prefix_c[bank]};
    if (!cfg_tree_c[bank] || offset[24] || offset >= 25'(cfg_tsize_c[bank])) return pos;
    count = 0;
    for (int b = 0; b < 64; b++)
    if (b < cfg_tsize_c[bank] && bitmap_c[bank][offset[5:0]][b]) count++;
    return cfg_prefix_c[bank] + 24'((count == 0 ? 1 : count) - 1);
  endfunction

  // A pass of any length is checked, because each key's phase position is kept
  // only until its lanes have stepped, in a ring indexed by the key's number.
  // The key's delta, its phase position less its position, is checked in the next
  // cycle against the first delta register.
  logic key_due_s1;
  logic [6:0] key_delta_s1;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_due_s1 <= 1'b0;
    end else begin
      key_due_s1 <= in_data && path_take && !deq_k_chunk;
      if (in_data && path_take && !deq_k_chunk) begin
        logic [23:0] position;
        position = phase_position(path_bank, deq_k_pos);
        key_phase_pos[pass_keys%KEY_RING] <= position;
        key_delta_s1 <= 7'(position - deq_k_pos);
      end
    end
  end

  a_key_delta :
  assert property (@(posedge clk) disable iff (!rst_n) key_due_s1 |-> delta_s1 == key_delta_s1)
  else $error("key delta %0d, expected %0d", $signed(delta_s1), $signed(key_delta_s1));

  a_key_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_data && path_take && !deq_k_chunk) |-> deq_k_pos == next_pos)
  else $error("key at %0d where the pass expects %0d", deq_k_pos, next_pos);

  a_chunk_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_data && path_take) |-> (deq_k_chunk == chunk_due) && (pass_wide || !deq_k_chunk));

  // The keys of a tree pass end at LENGTH - 1, which is PREFIX + N - 1.
  a_tree_key_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_data && path_take && cfg_tree_c[path_bank]) |->
      ({1'b0, deq_k_pos} < {1'b0, cfg_prefix_c[path_bank]} + 25'(cfg_tsize_c[path_bank])) &&
      (cfg_tsize_c[path_bank] <= 7'd64))
  else
    $error(
        "tree key at %0d, PREFIX %0d, N %0d",
        deq_k_pos,
        cfg_prefix_c[path_bank],
        cfg_tsize_c[path_bank]
    );

  // KEY POSITIONS AND PLAIN ELEMENTS
  // A key leaves with its phase position on the long path and with its own
  // position on the short one. A long pass without RoPE leaves every element as
  // the short path maps it: sign kept, exponent sign-extended from 9 to 10 bits,
  // magnitude zero-extended from 8 to 16 bits.
  function automatic logic [26:0] widened(logic [17:0] element);
    return {element[17], element[16], element[16:8], 8'd0, element[7:0]};
  endfunction

  logic plain_hist[ROPE_LAT];
  logic [23:0] position_hist[ROPE_LAT];
  logic [DOT_WIDTH*18-1:0] elem_hist[ROPE_LAT];
  always_ff @(posedge clk) begin
    plain_hist[0] <= in_data && path_take && (cfg_mode_c[path_bank] == 2'd0);
    position_hist[0] <= (in_data && path_take) ? phase_position(path_bank, deq_k_pos) : 24'd0;
    elem_hist[0] <= deq_k_elem;
    for (int t = 1; t < ROPE_LAT; t++) begin
      plain_hist[t] <= plain_hist[t-1];
      position_hist[t] <= position_hist[t-1];
      elem_hist[t] <= elem_hist[t-1];
    end
  end

  wire out_data = rope_k_valid && (rope_k_kind == KIND_DATA_C);
  wire [23:0] want_position = path_long ? position_hist[ROPE_LAT-1] : deq_k_pos;

  a_key_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((live > ROPE_LAT) && out_data) |-> rope_k_position == want_position)
  else
    $error(
        "key leaves at position %0d, expected %0d",
        $sampled(
            rope_k_position
        ),
        $sampled(
            want_position
        )
    );

  logic [DOT_WIDTH-1:0] plain_bad;
  always_comb begin
    for (int e = 0; e < DOT_WIDTH; e++) begin
      plain_bad[e] = rope_k_elem[27*e+:27] !== widened(elem_hist[ROPE_LAT-1][18*e+:18]);
    end
  end

  a_plain_elements :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((live > ROPE_LAT) && path_long && plain_hist[ROPE_LAT-1]) |-> plain_bad == '0)
  else
    $error(
        "element %0d of a long pass without RoPE was changed", first_element($sampled(plain_bad))
    );

  function automatic int first_element(logic [DOT_WIDTH-1:0] elements);
    for (int e = 0; e < DOT_WIDTH; e++) if (elements[e]) return e;
    return -1;
  endfunction

  // WRITES LANDED
  // A bitmap beat reaches the depth table one cycle after it arrives, and a
  // frequency beat reaches the lanes two cycles after. An entry counts as written
  // for its bank's pass once its beat has landed after the bank's settings, so a
  // beat still in flight when the settings are written counts for nothing.
  logic map_s1;
  logic map_stale_s1;
  logic map_bank_s1;
  logic [3:0] map_beat_s1;
  logic f_s1;
  logic f_s2;
  logic f_stale_s1;
  logic f_stale_s2;
  logic f_bank_s1;
  logic f_bank_s2;
  logic [4:0] f_beat_s1;
  logic [4:0] f_beat_s2;
  logic [15:0] map_landed[2];
  logic [31:0] freq_landed[2];
  logic started;  // a START since reset
  logic key_s1;
  logic key_s2;
  logic chunk_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_s1         <= 1'b0;
      f_s1           <= 1'b0;
      f_s2           <= 1'b0;
      map_landed[0]  <= '0;
      map_landed[1]  <= '0;
      freq_landed[0] <= '0;
      freq_landed[1] <= '0;
      started        <= 1'b0;
      key_s1         <= 1'b0;
      key_s2         <= 1'b0;
    end else begin
      map_s1       <= deq_rope_map_we;
      map_stale_s1 <= deq_rope_cfg_we && (deq_rope_cfg_bank == deq_rope_map_bank);
      map_bank_s1  <= deq_rope_map_bank;
      map_beat_s1  <= deq_rope_map_beat;
      f_s1         <= deq_rope_f_we;
      f_s2         <= f_s1;
      f_stale_s1   <= deq_rope_cfg_we && (deq_rope_cfg_bank == deq_rope_f_bank);
      f_stale_s2   <= f_stale_s1 || (deq_rope_cfg_we && (deq_rope_cfg_bank == f_bank_s1));
      f_bank_s1    <= deq_rope_f_bank;
      f_bank_s2    <= f_bank_s1;
      f_beat_s1    <= deq_rope_f_beat;
      f_beat_s2    <= f_beat_s1;
      if (map_s1 && !map_stale_s1) map_landed[map_bank_s1][map_beat_s1] <= 1'b1;
      if (f_s2 && !f_stale_s2) freq_landed[f_bank_s2][f_beat_s2] <= 1'b1;
      if (deq_rope_cfg_we) begin
        map_landed[deq_rope_cfg_bank]  <= '0;
        freq_landed[deq_rope_cfg_bank] <= '0;
      end
      if (in_start) started <= 1'b1;
      key_s1   <= in_data && path_take;
      key_s2   <= key_s1;
      chunk_s1 <= deq_k_chunk;
    end
  end

  // PHASES
  // Every lane is checked at every step, not a rotating selection. The checker
  // reads the lanes by upward name from the bound hh_rope, because a port list
  // cannot be written as a loop.
  logic [LANES-1:0] lane_en;
  logic [LANES-1:0] lane_slot;
  logic [47:0] lane_phase[LANES];
  for (genvar r = 0; r < LANES; r++) begin : g_tap
    assign lane_en[r] = g_lane[r].u_lane.key_en;
    assign lane_slot[r] = g_lane[r].u_lane.key_slot;
    assign lane_phase[r] = g_lane[r].u_lane.lane_phase;
  end

  // STATE THAT A RESET LEAVES
  // The depth table, the lanes' frequencies and accumulators and the pass bank
  // keep no value from reset that is used. A depth is read only for a tree key of
  // a RoPE pass and a lane's phase only at its step, each from an entry written for
  // the pass, and the pass bank is read only after a START. The proofs of mutants
  // M48, M50, M58 and M64 rest on these rules.
  a_depth_read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_data && path_take && in_tree_key) |-> map_landed[path_bank][in_offset[5:2]])
  else $error("depth of node %0d read before its bitmap beat was written", in_offset[5:0]);

  logic [LANES-1:0] lane_landed;
  for (genvar r = 0; r < LANES; r++) begin : g_landed
    assign lane_landed[r] = freq_landed[path_bank][int'(lane_slot[r])*(LANES/4)+r/4];
  end

  a_phase_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_en & ~lane_landed) == 0)
  else
    $error(
        "lane %0d stepped an entry whose frequency beat was not written",
        first_lane(
            $sampled(lane_en & ~lane_landed)
        )
    );

  // A lane steps two cycles after its key arrives, and for half pairs across the
  // chunks as the key's second chunk arrives and a cycle later.
  wire step_due = pass_cross ? ((in_data && path_take && deq_k_chunk) || (key_s1 && chunk_s1)) :
      key_s2;

  a_step_follows_key :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_en != 0) |-> step_due)
  else $error("lanes stepped with no key due");

  a_bank_read_after_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((lane_en != 0) || (in_data && path_take && in_tree_key)) |-> started)
  else $error("pass bank read before a START");

  // Frequency beats written since the bank's settings
  logic [31:0] freq_seen[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_seen[0] <= '0;
      freq_seen[1] <= '0;
    end else begin
      if (deq_rope_cfg_we) freq_seen[deq_rope_cfg_bank] <= '0;
      if (deq_rope_f_we) freq_seen[deq_rope_f_bank][deq_rope_f_beat] <= 1'b1;
    end
  end

  // The low 48 bits of the product need only its low 64 bits, so the simulator
  // forms it without wide arithmetic.
  function automatic logic [47:0] phase_of(logic [23:0] pos, logic [47:0] freq);
    logic [63:0] product;
    product = 64'(pos) * 64'(freq);
    return product[47:0];
  endfunction

  // The lanes' checks are formed once per cycle at the clock edge and asserted in
  // the next cycle, because checks that followed every change of a lane's phase
  // took longer to simulate. The n-th step of a lane's slot in a pass belongs to
  // the pass's n-th key. The step counts are read and written by this block alone,
  // so they are updated at once, and each check vector is written once a cycle.
  int unsigned lane_steps[LANES][2];
  logic [LANES-1:0] step_bad;
  logic [LANES-1:0] freq_bad;
  logic [LANES-1:0] phase_bad;
  logic [LANES-1:0] count_bad;
  int bad_lane;
  int count_lane;
  logic [47:0] bad_phase;
  logic [47:0] bad_want;
  wire long_end_out = path_long && (rope_k_kind == KIND_END_C);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_bad  <= '0;
      freq_bad  <= '0;
      phase_bad <= '0;
      count_bad <= '0;
    end else begin
      logic [LANES-1:0] step_fail;
      logic [LANES-1:0] freq_fail;
      logic [LANES-1:0] phase_fail;
      logic [LANES-1:0] count_fail;
      step_fail  = '0;
      freq_fail  = '0;
      phase_fail = '0;
      count_fail = '0;

      // Pair r + 64 s steps once per key when it lies below R / 2, and never otherwise.
      if (long_end_out) begin
        for (int r = LANES - 1; r >= 0; r--) begin
          if (lane_steps[r][0] != (r < pass_pairs ? pass_keys : 0) ||
              lane_steps[r][1] != (r + LANES < pass_pairs ? pass_keys : 0)) begin
            count_fail[r] = 1'b1;
            count_lane <= r;
          end
        end
      end

      // Most cycles step no lane, and the lanes are visited only in those that do.
      if (lane_en != 0) begin
        for (int r = LANES - 1; r >= 0; r--) begin
          if (lane_en[r]) begin
            int unsigned n;
            int unsigned pair;
            logic [47:0] want;
            n = lane_steps[r][lane_slot[r]];
            pair = r + LANES * int'(lane_slot[r]);
            want = phase_of(key_phase_pos[n%KEY_RING], freq_c[path_bank][pair]);
            step_fail[r] = !(n < pass_keys && pass_keys - n <= KEY_RING);
            freq_fail[r] = !freq_seen[path_bank][pair/4];
            if (lane_phase[r] !== want) begin
              phase_fail[r] = 1'b1;
              bad_lane  <= r;
              bad_phase <= lane_phase[r];
              bad_want  <= want;
            end
            lane_steps[r][lane_slot[r]] = n + 1;
          end
        end
      end

      if (in_start) begin
        for (int r = 0; r < LANES; r++) begin
          lane_steps[r][0] = 0;
          lane_steps[r][1] = 0;
        end
      end

      step_bad  <= step_fail;
      freq_bad  <= freq_fail;
      phase_bad <= phase_fail;
      count_bad <= count_fail;
    end
  end

  function automatic int first_lane(logic [LANES-1:0] lanes);
    for (int r = 0; r < LANES; r++) if (lanes[r]) return r;
    return -1;
  endfunction

  a_step_key :
  assert property (@(posedge clk) disable iff (!rst_n) step_bad == 0)
  else $error("lane %0d stepped for a key that had not entered", first_lane($sampled(step_bad)));

  a_freq_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) freq_bad == 0)
  else
    $error(
        "lane %0d stepped a pair whose frequency was not loaded", first_lane($sampled(freq_bad))
    );

  // A message shows the registers of the latest failure, which stay until the next one.
  a_phase :
  assert property (@(posedge clk) disable iff (!rst_n) phase_bad == 0)
  else $error("lane %0d: phase %h, expected %h", bad_lane, bad_phase, bad_want);

  a_step_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_bad == 0)
  else $error("lane %0d stepped other than once per key below R / 2", count_lane);

endmodule

bind hh_rope hh_rope_chk #(.DOT_WIDTH(DOT_WIDTH)) u_chk (.*);
