// Bound assertions of hh_seq: atomic pass pushes, FIFO discipline and job framing.
module hh_seq_chk #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_job_valid,
    seq_job_ready,
    cmd_job,
    seq_walk_valid,
    bt_walk_ready,
    seq_walk,
    seq_kvf_rec_valid,
    kvf_rec_pop,
    seq_deq_rec_valid,
    deq_rec_pop,
    seq_score_rec_valid,
    score_rec_pop,
    seq_wgt_rec_valid,
    wgt_rec_pop,
    seq_out_rec_valid,
    out_rec_pop,
    seq_mrg_rec_valid,
    mrg_rec_pop,
    seq_pass_push,
    seq_walk_push,
    seq_rec_room,
    seq_walk_room,
    seq_rec,
    seq_walk_in,
    seq_started_q,
    seq_tag
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  input logic clk;
  input logic rst_n;
  input logic [NUM_TAGS-1:0] cmd_abort;
  input logic cmd_job_valid;
  input logic seq_job_ready;
  input logic [JOB_W-1:0] cmd_job;
  input logic seq_walk_valid;
  input logic bt_walk_ready;
  input logic [WALK_W-1:0] seq_walk;
  input logic seq_kvf_rec_valid;
  input logic kvf_rec_pop;
  input logic seq_deq_rec_valid;
  input logic deq_rec_pop;
  input logic seq_score_rec_valid;
  input logic score_rec_pop;
  input logic seq_wgt_rec_valid;
  input logic wgt_rec_pop;
  input logic seq_out_rec_valid;
  input logic out_rec_pop;
  input logic seq_mrg_rec_valid;
  input logic mrg_rec_pop;
  input logic seq_pass_push;
  input logic seq_walk_push;
  input logic seq_rec_room;
  input logic seq_walk_room;
  input logic [REC_W-1:0] seq_rec;
  input logic [WALK_W-1:0] seq_walk_in;
  input logic seq_started_q;
  input logic [TAG_W-1:0] seq_tag;

  wire [KIND_W-1:0] walk_in_kind = seq_walk_in[W_KIND_LSB+:KIND_W];
  wire job_take = cmd_job_valid && seq_job_ready;
  wire job_end_push = seq_walk_push && (walk_in_kind == KIND_JOB_END);

  // HANDSHAKES
  a_walk_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_walk_valid && !bt_walk_ready |=> seq_walk_valid && $stable(
      seq_walk
  ));

  a_kvf_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) kvf_rec_pop |-> seq_kvf_rec_valid);
  a_deq_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rec_pop |-> seq_deq_rec_valid);
  a_score_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) score_rec_pop |-> seq_score_rec_valid);
  a_wgt_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wgt_rec_pop |-> seq_wgt_rec_valid);
  a_out_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_rec_pop |-> seq_out_rec_valid);
  a_mrg_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_rec_pop |-> seq_mrg_rec_valid);

  // ATOMIC PUSH
  a_pass_all_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec_room && seq_walk_room);

  a_walk_room :
  assert property (@(posedge clk) disable iff (!rst_n) seq_walk_push |-> seq_walk_room);

  a_pass_has_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_walk_push && (walk_in_kind == KIND_DATA));

  a_walk_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_walk_push && (walk_in_kind == KIND_DATA) |-> seq_pass_push);

  // JOB FRAMING
  // One JOB_END per job, after its last pass and before the next job is taken.
  logic job_open_q;
  logic job_reject_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_open_q   <= 1'b0;
      job_reject_q <= 1'b0;
    end else if (job_take) begin
      job_open_q   <= 1'b1;
      job_reject_q <= cmd_job[J_REJECT_BIT];
    end else if (job_end_push) begin
      job_open_q <= 1'b0;
    end
  end

  a_take_when_closed :
  assert property (@(posedge clk) disable iff (!rst_n) job_take |-> !job_open_q);

  a_job_end_when_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_end_push |-> job_open_q);

  a_reject_no_pass :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pass_push |-> !job_reject_q);

  a_last_then_job_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && seq_rec[R_LAST_BIT] |=> !seq_pass_push until_with job_end_push);

  a_abort_before_first :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && cmd_abort[seq_tag] |-> seq_started_q && seq_rec[R_LAST_BIT]);

  a_job_end_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
    job_end_push |-> seq_walk_in[W_TAG_LSB+:TAG_W] == seq_tag);

  // RECORD AND WALK AGREE
  a_empty_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push |-> seq_rec[R_EMPTY_BIT] == seq_walk_in[W_EMPTY_BIT]);

  a_range_agrees :
  assert property (@(posedge clk) disable iff (!rst_n)
    seq_pass_push && !seq_rec[R_EMPTY_BIT] |->
      (seq_rec[R_KFIRST_LSB+:POS_W] == seq_walk_in[W_KFIRST_LSB+:POS_W]) &&
      (seq_rec[R_KLAST_LSB+:POS_W] == seq_walk_in[W_KLAST_LSB+:POS_W]) &&
      (seq_walk_in[W_KFIRST_LSB+:POS_W] <= seq_walk_in[W_KLAST_LSB+:POS_W]) &&
      (seq_walk_in[W_PFIRST_LSB+:PIDX_W] <= seq_walk_in[W_PLAST_LSB+:PIDX_W]));

  // Every row with keys lies inside the pass range.
  logic rows_inside;

  always_comb begin
    rows_inside = 1'b1;
    for (int r = 0; r < NUM_ROWS; r++) begin
      if (seq_rec[R_LO_LSB+r*POS_W+:POS_W] <= seq_rec[R_HI_LSB+r*POS_W+:POS_W]) begin
        if (seq_rec[R_EMPTY_BIT] || !seq_rec[R_ROWS_LSB+r] ||
            (seq_rec[R_LO_LSB+r*POS_W+:POS_W] < seq_rec[R_KFIRST_LSB+:POS_W]) ||
            (seq_rec[R_HI_LSB+r*POS_W+:POS_W] > seq_rec[R_KLAST_LSB+:POS_W])) begin
          rows_inside = 1'b0;
        end
      end
    end
  end

  a_rows_inside :
  assert property (@(posedge clk) disable iff (!rst_n) seq_pass_push |-> rows_inside);

  // COVERAGE
  c_pass_waits :
  cover property (@(posedge clk) disable iff (!rst_n)
    !seq_pass_push && !seq_rec_room ##1 seq_pass_push);

  c_abort_mid_job :
  cover property (@(posedge clk) disable iff (!rst_n) seq_pass_push && cmd_abort[seq_tag]);

endmodule

bind hh_seq hh_seq_chk #(.NUM_ROWS(NUM_ROWS)) u_chk (.*);
