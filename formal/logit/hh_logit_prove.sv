// Proof harness of the logit path and banks: one item out per cycle, in order, no bank written under its pass.
module hh_logit_prove (
    input       clk,
    input       rst_n,
    input       score_valid,
    input [1:0] score_kind,
    input [1:0] score_tag,
    input       score_attend,
    input       score_qnonfinite,
    input       score_knonfinite,
    input       cfg_we,
    input       cfg_softcap,
    input       cfg_alibi,
    input       cap_we,
    input       slope_we,
    input       qpos_we,
    input       write_bank,
    input       deq_loaded
);

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  // One row, with every operand at zero. The properties read only the item
  // stream and the bank control, which no operand reaches.
  localparam NUM_ROWS = 1;

  wire logit_bank_free;
  wire logit_valid;
  wire [KIND_W-1:0] logit_kind;
  wire [TAG_W-1:0] logit_tag;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_ROWS*FP32_W-1:0] logit_s;
  wire [NUM_ROWS-1:0] logit_attend;
  wire [NUM_ROWS-1:0] logit_qnonfinite;
  wire logit_knonfinite;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_logit #(
      .NUM_ROWS(NUM_ROWS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .deq_logit_cfg_we     (cfg_we),
      .deq_logit_cfg_bank   (write_bank),
      .deq_logit_cfg_softcap(cfg_softcap),
      .deq_logit_cfg_alibi  (cfg_alibi),
      .deq_logit_cap_we     (cap_we),
      .deq_logit_cap_bank   (write_bank),
      .deq_logit_cap        ({FP32_W{1'b0}}),
      .deq_logit_slope_we   (slope_we),
      .deq_logit_slope_bank (write_bank),
      .deq_logit_slope      ({NUM_ROWS * FP32_W{1'b0}}),
      .deq_logit_qpos_we    (qpos_we),
      .deq_logit_qpos_bank  (write_bank),
      .deq_logit_qpos       ({NUM_ROWS * POS_W{1'b0}}),
      .logit_bank_free      (logit_bank_free),
      .score_valid          (score_valid),
      .score_kind           (score_kind),
      .score_tag            (score_tag),
      .score_s              ({NUM_ROWS * FP32_W{1'b0}}),
      .score_attend         (score_attend),
      .score_qnonfinite     (score_qnonfinite),
      .score_knonfinite     (score_knonfinite),
      .score_position       ({POS_W{1'b0}}),
      .logit_valid          (logit_valid),
      .logit_kind           (logit_kind),
      .logit_tag            (logit_tag),
      .logit_s              (logit_s),
      .logit_attend         (logit_attend),
      .logit_qnonfinite     (logit_qnonfinite),
      .logit_knonfinite     (logit_knonfinite)
  );

  // REFERENCE
  // Written from the path and bank rules of the architecture note (Logit soft cap
  // and bias), not from the RTL. Passes are numbered from reset, and pass n uses
  // bank n mod 2. hh_deq writes the passes in order, and the settings it writes
  // for pass n decide whether pass n is a logit pass. An item takes the long path
  // when it is the START of a logit pass, or a key or the END of an open logit
  // pass. JOB_END and the items of other passes take the short path.
  wire arrive_start = score_valid && (score_kind == KIND_START);
  wire arrive_end = score_valid && (score_kind == KIND_END);
  wire arrive_job_end = score_valid && (score_kind == KIND_JOB_END);
  wire any_write = cfg_we || cap_we || slope_we || qpos_we;

  reg [2:0] start_count_q;  // passes started, modulo 8
  reg [2:0] load_count_q;  // passes written by hh_deq
  reg [2:0] free_count_q;  // free pulses seen
  reg pass_open_q;  // from START to END
  reg pass_logit_q;  // the open or last pass is a logit pass
  reg pass_bank_q;  // bank of the open or last pass
  reg [1:0] ref_logit_q;  // settings written into each bank
  reg cfg_written_q;  // the pass being written has its settings

  always @(posedge clk) begin
    if (!rst_n) begin
      start_count_q <= 3'd0;
      load_count_q  <= 3'd0;
      free_count_q  <= 3'd0;
      pass_open_q   <= 1'b0;
      pass_logit_q  <= 1'b0;
      pass_bank_q   <= 1'b0;
      ref_logit_q   <= 2'b00;
      cfg_written_q <= 1'b0;
    end else begin
      if (arrive_start) begin
        start_count_q <= start_count_q + 3'd1;
        pass_open_q   <= 1'b1;
        pass_logit_q  <= ref_logit_q[start_count_q[0]];
        pass_bank_q   <= start_count_q[0];
      end else if (arrive_end) begin
        pass_open_q <= 1'b0;
      end
      if (cfg_we) begin
        ref_logit_q[write_bank] <= cfg_softcap || cfg_alibi;
      end
      if (deq_loaded) begin
        load_count_q  <= load_count_q + 3'd1;
        cfg_written_q <= 1'b0;
      end else if (cfg_we) begin
        cfg_written_q <= 1'b1;
      end
      if (logit_bank_free) begin
        free_count_q <= free_count_q + 3'd1;
      end
    end
  end

  wire start_logit = ref_logit_q[start_count_q[0]];
  reg  ref_long;
  always @(*) begin
    if (!score_valid || arrive_job_end) ref_long = 1'b0;
    else if (arrive_start) ref_long = start_logit;
    else ref_long = pass_open_q && pass_logit_q;
  end

  // Bank of the arriving item's pass
  wire arrive_bank = arrive_start ? start_count_q[0] : pass_bank_q;
  wire arrive_in_pass = score_valid && !arrive_job_end;

  // Long-path items in flight, each with its kind, tag and bank
  reg [4:0] ref_item[1:LOGIT_LAT];
  reg ref_valid[1:LOGIT_LAT];
  integer t;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 1; t <= LOGIT_LAT; t = t + 1) ref_valid[t] <= 1'b0;
    end else begin
      ref_valid[1] <= ref_long;
      ref_item[1]  <= {arrive_bank, score_kind, score_tag};
      for (t = 2; t <= LOGIT_LAT; t = t + 1) begin
        ref_valid[t] <= ref_valid[t-1];
        ref_item[t]  <= ref_item[t-1];
      end
    end
  end

  reg [1:0] bank_inside;  // an item of a pass on bank b is inside
  reg long_ahead;  // a long-path item is in flight and does not leave now
  always @(*) begin
    bank_inside = 2'b00;
    long_ahead  = 1'b0;
    if (arrive_in_pass) bank_inside[arrive_bank] = 1'b1;
    for (t = 1; t <= LOGIT_LAT; t = t + 1) begin
      if (ref_valid[t]) bank_inside[ref_item[t][4]] = 1'b1;
    end
    for (t = 1; t < LOGIT_LAT; t = t + 1) begin
      if (ref_valid[t]) long_ahead = 1'b1;
    end
  end

  // WRITE RULE OF HH_DEQ
  // hh_deq writes pass n into bank n mod 2, settings first, and only in cycles
  // after the free pulse of pass n - 2, the pass that last used the bank. It
  // counts pass n as loaded in the cycle of its settings or later, and the gate
  // lets a START in only for a loaded pass. The hh_deq_logit proof shows the
  // write and load rules for hh_deq.
  wire [2:0] loaded_ahead = load_count_q - start_count_q;
  wire [2:0] held_passes = load_count_q - free_count_q;

  always @(*) begin
    if (rst_n) begin
      if (any_write) begin
        assume (write_bank == load_count_q[0]);
        assume (held_passes <= 3'd1);
      end
      if (cap_we || slope_we || qpos_we || deq_loaded) assume (cfg_written_q || cfg_we);
      if (deq_loaded) assume (held_passes <= 3'd1);
      if (arrive_start) assume (loaded_ahead != 3'd0);
    end
  end

  // ENTRY GATE
  // Passes open at START and close at END, and a JOB_END comes between passes.
  // After the END of a logit pass the gate waits for out_release, which is later
  // than LOGIT_LAT cycles. The harness counts only that wait, and lets any item
  // follow the END of a pass without logit at once. The bound checker asserts
  // both rules in simulation.
  reg [4:0] wait_q;
  reg started_q = 1'b0;
  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!rst_n) begin
      wait_q <= 5'd0;
    end else if (arrive_end && pass_logit_q) begin
      wait_q <= LOGIT_LAT[4:0];
    end else if (wait_q != 0) begin
      wait_q <= wait_q - 1'b1;
    end
  end

  always @(*) begin
    assume (started_q || !rst_n);
    if (score_valid) begin
      assume (wait_q == 0);
      if (score_kind == KIND_START || score_kind == KIND_JOB_END) assume (!pass_open_q);
      if (score_kind == KIND_DATA || score_kind == KIND_END) assume (pass_open_q);
    end
  end

  // PROPERTIES
  wire short_out = score_valid && !ref_long;
  always @(*) begin
    if (rst_n && started_q) begin
      // One item out per cycle
      assert (!(ref_valid[LOGIT_LAT] && short_out));
      // In order: a short-path item never overtakes a long-path one
      assert (!(short_out && long_ahead));
      // Every item leaves exactly once, in its own cycle, with its kind and tag
      assert (logit_valid == (ref_valid[LOGIT_LAT] || short_out));
      if (ref_valid[LOGIT_LAT])
        assert ({logit_kind, logit_tag} == ref_item[LOGIT_LAT][3:0]);
        else if (score_valid) assert ({logit_kind, logit_tag} == {score_kind, score_tag});
      // A bank is freed once per END, as the END leaves
      assert (logit_bank_free == (logit_valid && (logit_kind == KIND_END)));
      // A free pulse names a loaded pass not yet freed
      if (logit_bank_free) assert (held_passes != 3'd0);
      // No bank is written while an item of its pass is inside
      if (any_write) assert (!bank_inside[write_bank]);
    end
  end

endmodule
