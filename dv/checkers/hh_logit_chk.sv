// Bound assertions of hh_logit: one item out per cycle, order, paths, banks and their writes.
module hh_logit_chk #(
    parameter NUM_ROWS = 8
) (
    input logic                   clk,
    input logic                   rst_n,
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
    input logic                   logit_bank_free,
    input logic                   score_valid,
    input logic [            1:0] score_kind,
    input logic [            1:0] score_tag,
    input logic [NUM_ROWS*32-1:0] score_s,
    input logic [   NUM_ROWS-1:0] score_attend,
    input logic [   NUM_ROWS-1:0] score_qnonfinite,
    input logic                   score_knonfinite,
    input logic                   logit_valid,
    input logic [            1:0] logit_kind,
    input logic [            1:0] logit_tag,
    input logic [NUM_ROWS*32-1:0] logit_s,
    input logic [   NUM_ROWS-1:0] logit_attend,
    input logic [   NUM_ROWS-1:0] logit_qnonfinite,
    input logic                   logit_knonfinite,
    input logic                   path_take,
    input logic                   path_bank,
    input logic                   path_next,
    input logic                   path_long
);

  `include "hh_pipe.vh"
  `include "hh_arith.vh"

  // STAGE BUDGET
  // The rows' score register, tanh, cap product and bias add must fill the side
  // pipeline exactly, or scores leave beside another item's markers.
  localparam ROW_LAT = 1 + TANH_LAT + FP32_MUL_SPLIT_LAT + FP32_ADD_SPLIT_LAT;

  initial begin
    if (ROW_LAT != LOGIT_LAT) begin
      $fatal(1, "hh_logit rows take %0d cycles, LOGIT_LAT is %0d", ROW_LAT, LOGIT_LAT);
    end
  end

  localparam logic [1:0] KIND_DATA_C = 2'd0;
  localparam logic [1:0] KIND_START_C = 2'd1;
  localparam logic [1:0] KIND_END_C = 2'd2;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  wire in_start = score_valid && (score_kind == KIND_START_C);
  wire in_end = score_valid && (score_kind == KIND_END_C);
  wire short_in = score_valid && !path_take;
  wire end_out = logit_valid && (logit_kind == KIND_END_C);

  // ONE ITEM PER CYCLE
  a_one_out :
  assert property (!(path_long && short_in))
  else $error("a long-path and a short-path item leave hh_logit in one cycle");

  a_out_valid :
  assert property (logit_valid == (path_long || short_in));

  // The gate sends nothing after the END of a logit pass until that pass has left.
  a_gate_wait :
  assert property ((in_end && path_take) |=> !score_valid [* LOGIT_LAT]);

  // ITEM ORDER
  // START and JOB_END come between passes, data and END inside one. The proof
  // assumes this order and the gate's wait above.
  logic pass_open;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pass_open <= 1'b0;
    else if (in_start) pass_open <= 1'b1;
    else if (in_end) pass_open <= 1'b0;
  end

  a_item_order :
  assert property (score_valid |-> pass_open == (score_kind == KIND_DATA_C || score_kind == KIND_END_C))
  else $error("item of kind %0d where a pass is %s", score_kind, pass_open ? "open" : "closed");

  // A short-path item leaves at once, so it must find no long-path item inside.
  int unsigned long_inside;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) long_inside <= 0;
    else long_inside <= long_inside + (path_take ? 1 : 0) - (path_long ? 1 : 0);
  end

  a_in_order :
  assert property (short_in |-> long_inside == 0)
  else $error("a short-path item overtakes %0d long-path items", long_inside);

  // LONG PATH
  int unsigned live;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) live <= 0;
    else if (live < 64) live <= live + 1;
  end

  logic [4:0] long_hist[LOGIT_LAT];  // {entered, kind, tag}
  logic [NUM_ROWS-1:0] attend_hist[LOGIT_LAT];
  logic [NUM_ROWS-1:0] qflag_hist[LOGIT_LAT];
  logic knf_hist[LOGIT_LAT];
  always_ff @(posedge clk) begin
    long_hist[0] <= {path_take, score_kind, score_tag};
    attend_hist[0] <= score_attend;
    qflag_hist[0] <= score_qnonfinite;
    knf_hist[0] <= score_knonfinite;
    for (int t = 1; t < LOGIT_LAT; t++) begin
      long_hist[t] <= long_hist[t-1];
      attend_hist[t] <= attend_hist[t-1];
      qflag_hist[t] <= qflag_hist[t-1];
      knf_hist[t] <= knf_hist[t-1];
    end
  end

  a_long_latency :
  assert property ((live > LOGIT_LAT) |-> (path_long == long_hist[LOGIT_LAT-1][4]) &&
      (!path_long || {logit_kind, logit_tag} == long_hist[LOGIT_LAT-1][3:0]));

  a_long_fields :
  assert property ((live > LOGIT_LAT && path_long) |->
      (logit_attend == attend_hist[LOGIT_LAT-1]) && (logit_knonfinite == knf_hist[LOGIT_LAT-1]));

  // SHORT PATH
  // Items outside logit passes leave in their own cycle exactly as they came. The
  // fields are compared with === because the scores of a dropped key may be X in a
  // four-state run, and the path must carry those unchanged too.
  a_short_through :
  assert property (short_in |-> logit_valid && (logit_kind == score_kind) &&
      (logit_tag == score_tag) && (logit_s === score_s) && (logit_attend === score_attend) &&
      (logit_qnonfinite === score_qnonfinite) && (logit_knonfinite === score_knonfinite))
  else $error("a short-path item of kind %0d changed in hh_logit", score_kind);

  // BANKS
  // Pass n takes bank n mod 2, as the query banks do, and every pass's settings
  // are written, in pass order, before its START.
  logic starts_odd;
  logic cfg_odd;
  logic [1:0] written;  // settings in since the bank's last START
  logic [1:0] busy;  // from START until the END has left
  logic busy_bank;
  logic [1:0] bank_logit_c;
  logic [1:0] bank_softcap_c;
  logic [1:0] bank_alibi_c;
  logic [1:0] bank_cap_flag_c;
  logic [NUM_ROWS-1:0] bank_slope_flag_c[2];
  logic [NUM_ROWS-1:0] pass_flags;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      starts_odd <= 1'b0;
      cfg_odd <= 1'b0;
      written <= 2'b00;
      busy <= 2'b00;
      busy_bank <= 1'b0;
      bank_logit_c <= 2'b00;
    end else begin
      if (in_start) begin
        starts_odd <= !starts_odd;
        written[path_next] <= 1'b0;
        busy[path_next] <= 1'b1;
        busy_bank <= path_next;
      end
      if (deq_logit_cfg_we) begin
        cfg_odd <= !cfg_odd;
        written[deq_logit_cfg_bank] <= 1'b1;
        bank_logit_c[deq_logit_cfg_bank] <= deq_logit_cfg_softcap || deq_logit_cfg_alibi;
      end
      if (end_out) busy[busy_bank] <= 1'b0;
    end
  end

  // Flags of every bank as written, and of the pass as its START found them.
  // Like the unit's, they start clear, for a pass whose job was aborted before its
  // record returned.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_softcap_c <= 2'b00;
      bank_alibi_c <= 2'b00;
      bank_cap_flag_c <= 2'b00;
      bank_slope_flag_c[0] <= '0;
      bank_slope_flag_c[1] <= '0;
      pass_flags <= '0;
    end else begin
      if (deq_logit_cfg_we) begin
        bank_softcap_c[deq_logit_cfg_bank] <= deq_logit_cfg_softcap;
        bank_alibi_c[deq_logit_cfg_bank]   <= deq_logit_cfg_alibi;
      end
      if (deq_logit_cap_we) bank_cap_flag_c[deq_logit_cap_bank] <= (deq_logit_cap[30:23] == 8'hFF);
      for (int r = 0; r < NUM_ROWS; r++) begin
        if (deq_logit_slope_we[r])
          bank_slope_flag_c[deq_logit_slope_bank][r] <= (deq_logit_slope[32*r+23+:8] == 8'hFF);
      end
      if (in_start) begin
        pass_flags <= (bank_slope_flag_c[path_next] & {NUM_ROWS{bank_alibi_c[path_next]}}) |
            {NUM_ROWS{bank_softcap_c[path_next] && bank_cap_flag_c[path_next]}};
      end
    end
  end

  a_bank_count :
  assert property (in_start |-> path_next == starts_odd);

  a_bank_follows :
  assert property (in_start |=> path_bank == !starts_odd);

  a_cfg_order :
  assert property (deq_logit_cfg_we |-> deq_logit_cfg_bank == cfg_odd)
  else $error("logit settings written out of pass order");

  a_cfg_before_start :
  assert property (in_start |-> written[path_next])
  else $error("START of a pass whose logit settings were not written");

  // CAP, slopes and query positions follow the settings or come with them.
  wire [1:0] cfg_in = written | (deq_logit_cfg_we ? (deq_logit_cfg_bank ? 2'b10 : 2'b01) : 2'b00);

  a_cap_after_cfg :
  assert property (deq_logit_cap_we |-> cfg_in[deq_logit_cap_bank]);

  a_slope_after_cfg :
  assert property ((deq_logit_slope_we != '0) |-> cfg_in[deq_logit_slope_bank]);

  a_qpos_after_cfg :
  assert property ((deq_logit_qpos_we != '0) |-> cfg_in[deq_logit_qpos_bank]);

  a_path_choice :
  assert property (in_start |-> path_take == bank_logit_c[path_next])
  else $error("START takes the wrong path");

  // A non-finite CAP flags every row of a soft-cap pass and a non-finite slope its
  // own row of an ALiBi pass. Keys are checked, because a pass whose record read
  // failed writes a CAP and slopes of no defined value and drops its keys.
  a_flags :
  assert property ((live > LOGIT_LAT && path_long && logit_kind == KIND_DATA_C) |->
      logit_qnonfinite == (qflag_hist[LOGIT_LAT-1] | pass_flags))
  else
    $error("query flags %b, expected %b", logit_qnonfinite, qflag_hist[LOGIT_LAT-1] | pass_flags);

  // BANK WRITES (SC-2)
  // No bank is written while an item of its pass is inside hh_logit. A START
  // reads its bank's settings in its own cycle, and a key on the long path reads
  // the bank until it leaves.
  int unsigned bank_inside[2];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_inside[0] <= 0;
      bank_inside[1] <= 0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        bank_inside[b] <= bank_inside[b] +
            ((path_take && (in_start ? path_next : path_bank) == 1'(b)) ? 1 : 0) -
            ((path_long && path_bank == 1'(b)) ? 1 : 0);
      end
    end
  end

  wire in_pass_item = score_valid && (in_start || pass_open);
  wire item_bank = in_start ? path_next : path_bank;
  wire [1:0] key_inside = {
    (bank_inside[1] != 0) || (in_pass_item && item_bank),
    (bank_inside[0] != 0) || (in_pass_item && !item_bank)
  };

  a_cfg_no_key_inside :
  assert property (deq_logit_cfg_we |-> !key_inside[deq_logit_cfg_bank])
  else $error("logit settings written while a key of their bank's pass is inside");

  a_cap_no_key_inside :
  assert property (deq_logit_cap_we |-> !key_inside[deq_logit_cap_bank])
  else $error("CAP written while a key of its bank's pass is inside");

  a_slope_no_key_inside :
  assert property ((deq_logit_slope_we != '0) |-> !key_inside[deq_logit_slope_bank])
  else $error("slopes written while a key of their bank's pass is inside");

  a_qpos_no_key_inside :
  assert property ((deq_logit_qpos_we != '0) |-> !key_inside[deq_logit_qpos_bank])
  else $error("query positions written while a key of their bank's pass is inside");

  // hh_deq's own rule is stronger: a bank is written only after the END of its
  // last pass has left, that is after that pass's free pulse.
  wire [1:0] held = busy | (in_start ? (path_next ? 2'b10 : 2'b01) : 2'b00);
  wire any_write_bank_held = (deq_logit_cfg_we && held[deq_logit_cfg_bank]) ||
      (deq_logit_cap_we && held[deq_logit_cap_bank]) ||
      ((deq_logit_slope_we != '0) && held[deq_logit_slope_bank]) ||
      ((deq_logit_qpos_we != '0) && held[deq_logit_qpos_bank]);

  a_write_after_free :
  assert property (!any_write_bank_held)
  else $error("a logit bank written before the free pulse of its last pass");

  // FREE PULSE
  // Once per END, as the END leaves, whichever path it takes
  a_free_at_end :
  assert property (logit_bank_free == end_out)
  else
    $error(
        "logit_bank_free %0d where an END %s",
        logit_bank_free,
        end_out ? "leaves" : "does not leave"
    );

  // KNOWN CONTROL
  a_known :
  assert property (!$isunknown({logit_valid, logit_bank_free}));

endmodule

bind hh_logit hh_logit_chk #(
    .NUM_ROWS(NUM_ROWS)
) u_chk (
    .*,
    .path_take(u_path.in_take)
);
