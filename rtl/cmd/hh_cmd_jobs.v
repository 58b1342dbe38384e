// Job tags, dispatch order, fault codes and the watchdog.
module hh_cmd_jobs #(
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,

    parse_valid,
    jobs_ready,
    parse_job,
    parse_fence,
    parse_code,
    parse_subcode,
    parse_user_tag,
    parse_index,

    cmd_job_valid,
    seq_job_ready,
    cmd_job,
    cmd_abort,

    bt_fault_valid,
    bt_fault_tag,
    bt_fault_code,
    kvf_fault_valid,
    kvf_fault_tag,
    kvf_fault_code,
    deq_fault_valid,
    deq_fault_tag,
    deq_fault_code,
    mrg_fault_valid,
    mrg_fault_tag,
    mrg_fault_code,

    mrg_done_valid,
    cmd_done_ready,
    mrg_done_tag,
    mrg_done_nonfinite,

    regs_wdog_limit,
    cmpl_room,
    cmpl_retire,

    jobs_busy,
    jobs_done,
    jobs_nonfinite,
    jobs_code,
    jobs_subcode,
    jobs_user_tag,
    jobs_index,
    jobs_oldest,
    jobs_count,
    jobs_draining
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"
  `include "hh_stream.vh"

  localparam NUM_SRC = 5;  // bt, kvf, deq, mrg, watchdog
  localparam COUNT_W = 3;

  input clk;
  input rst_n;

  // PARSED JOBS
  input parse_valid;
  output jobs_ready;
  input [JOB_W-1:0] parse_job;
  input parse_fence;
  input [CODE_W-1:0] parse_code;
  input [SUBCODE_W-1:0] parse_subcode;
  input [D_USER_TAG_W-1:0] parse_user_tag;
  input [RING_IDX_W-1:0] parse_index;

  // JOBS TO HH_SEQ
  output cmd_job_valid;
  input seq_job_ready;
  output [JOB_W-1:0] cmd_job;
  output [NUM_TAGS-1:0] cmd_abort;

  // FAULT REPORTS
  input bt_fault_valid;
  input [TAG_W-1:0] bt_fault_tag;
  input [CODE_W-1:0] bt_fault_code;
  input kvf_fault_valid;
  input [TAG_W-1:0] kvf_fault_tag;
  input [CODE_W-1:0] kvf_fault_code;
  input deq_fault_valid;
  input [TAG_W-1:0] deq_fault_tag;
  input [CODE_W-1:0] deq_fault_code;
  input mrg_fault_valid;
  input [TAG_W-1:0] mrg_fault_tag;
  input [CODE_W-1:0] mrg_fault_code;

  // JOB DONE
  input mrg_done_valid;
  output cmd_done_ready;
  input [TAG_W-1:0] mrg_done_tag;
  input mrg_done_nonfinite;

  input [31:0] regs_wdog_limit;
  input cmpl_room;
  input cmpl_retire;

  // TAG TABLE
  output [NUM_TAGS-1:0] jobs_busy;
  output [NUM_TAGS-1:0] jobs_done;
  output [NUM_TAGS-1:0] jobs_nonfinite;
  output [NUM_TAGS*CODE_W-1:0] jobs_code;
  output [NUM_TAGS*SUBCODE_W-1:0] jobs_subcode;
  output [NUM_TAGS*D_USER_TAG_W-1:0] jobs_user_tag;
  output [NUM_TAGS*RING_IDX_W-1:0] jobs_index;
  output [TAG_W-1:0] jobs_oldest;
  output [COUNT_W-1:0] jobs_count;
  output jobs_draining;

  // TABLE STATE
  reg [NUM_TAGS-1:0] busy_q;
  reg [NUM_TAGS-1:0] done_q;
  reg [NUM_TAGS-1:0] nonfinite_q;
  reg [CODE_W-1:0] code_q[0:NUM_TAGS-1];
  reg [SUBCODE_W-1:0] subcode_q[0:NUM_TAGS-1];
  reg [D_USER_TAG_W-1:0] user_tag_q[0:NUM_TAGS-1];
  reg [RING_IDX_W-1:0] index_q[0:NUM_TAGS-1];
  reg [TAG_W-1:0] alloc_q;
  reg [TAG_W-1:0] oldest_q;

  // DISPATCH
  // A rejected job skips the fence because it issues no read.
  reg job_valid_q;
  reg [JOB_W-1:0] job_q;

  wire out_free = !job_valid_q || seq_job_ready;
  wire fence_clear = !parse_fence || (busy_q == {NUM_TAGS{1'b0}});
  assign jobs_ready = out_free && !busy_q[alloc_q] && fence_clear;
  wire dispatch = parse_valid && jobs_ready;

  wire [JOB_W-1:0] tag_mask = {{(JOB_W - TAG_W) {1'b0}}, alloc_q} << J_TAG_LSB;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_q <= 1'b0;
      alloc_q     <= {TAG_W{1'b0}};
    end else begin
      if (dispatch) begin
        job_valid_q <= 1'b1;
        alloc_q     <= alloc_q + 1'b1;
      end else if (seq_job_ready) begin
        job_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (dispatch) begin
      job_q <= parse_job | tag_mask;
    end
  end

  assign cmd_job_valid = job_valid_q;
  assign cmd_job = job_q;

  // WATCHDOG
  // Only the oldest job is charged, and only while the completion ring has room.
  reg [31:0] wdog_count_q;
  reg wdog_fired_q;

  wire oldest_running = busy_q[oldest_q] && !done_q[oldest_q];
  wire wdog_on = (regs_wdog_limit != 32'd0);
  wire wdog_charge = wdog_on && oldest_running && cmpl_room && (wdog_count_q != regs_wdog_limit);
  wire wdog_expire = wdog_on && oldest_running && !wdog_fired_q &&
      (wdog_count_q == regs_wdog_limit);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdog_count_q <= 32'd0;
      wdog_fired_q <= 1'b0;
    end else if (cmpl_retire) begin
      wdog_count_q <= 32'd0;
      wdog_fired_q <= 1'b0;
    end else begin
      if (wdog_charge) begin
        wdog_count_q <= wdog_count_q + 1'b1;
      end
      if (wdog_expire) begin
        wdog_fired_q <= 1'b1;
      end
    end
  end

  // FAULT AND DONE CAPTURE
  // Faults and done reports are registered together so that a fault arriving with
  // its job's done report still lands in the entry.
  reg [NUM_SRC-1:0] fault_valid_s1;
  reg [TAG_W-1:0] fault_tag_s1[0:NUM_SRC-1];
  reg [CODE_W-1:0] fault_code_s1[0:NUM_SRC-1];
  reg done_valid_s1;
  reg [TAG_W-1:0] done_tag_s1;
  reg done_nonfinite_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fault_valid_s1 <= {NUM_SRC{1'b0}};
      done_valid_s1  <= 1'b0;
    end else begin
      fault_valid_s1 <= {
        wdog_expire, mrg_fault_valid, deq_fault_valid, kvf_fault_valid, bt_fault_valid
      };
      done_valid_s1 <= mrg_done_valid;
    end
  end

  always @(posedge clk) begin
    fault_tag_s1[0]   <= bt_fault_tag;
    fault_code_s1[0]  <= bt_fault_code;
    fault_tag_s1[1]   <= kvf_fault_tag;
    fault_code_s1[1]  <= kvf_fault_code;
    fault_tag_s1[2]   <= deq_fault_tag;
    fault_code_s1[2]  <= deq_fault_code;
    fault_tag_s1[3]   <= mrg_fault_tag;
    fault_code_s1[3]  <= mrg_fault_code;
    fault_tag_s1[4]   <= oldest_q;
    fault_code_s1[4]  <= ERR_WATCHDOG;
    done_tag_s1       <= mrg_done_tag;
    done_nonfinite_s1 <= mrg_done_nonfinite;
  end

  assign cmd_done_ready = 1'b1;

  // Lowest fault code per tag
  reg [NUM_TAGS-1:0] fault_hit;
  reg [CODE_W-1:0] fault_low[0:NUM_TAGS-1];
  integer t;
  integer s;
  always @(*) begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      fault_hit[t] = 1'b0;
      fault_low[t] = {CODE_W{1'b1}};
      for (s = 0; s < NUM_SRC; s = s + 1) begin
        if (fault_valid_s1[s] && (fault_tag_s1[s] == t[TAG_W-1:0]) &&
            (fault_code_s1[s] != ERR_NONE)) begin
          fault_hit[t] = 1'b1;
          if (fault_code_s1[s] < fault_low[t]) begin
            fault_low[t] = fault_code_s1[s];
          end
        end
      end
    end
  end

  // TABLE UPDATE
  integer k;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q      <= {NUM_TAGS{1'b0}};
      done_q      <= {NUM_TAGS{1'b0}};
      nonfinite_q <= {NUM_TAGS{1'b0}};
      oldest_q    <= {TAG_W{1'b0}};
      for (k = 0; k < NUM_TAGS; k = k + 1) begin
        code_q[k]     <= ERR_NONE;
        subcode_q[k]  <= MAL_NONE;
        user_tag_q[k] <= {D_USER_TAG_W{1'b0}};
        index_q[k]    <= {RING_IDX_W{1'b0}};
      end
    end else begin
      for (k = 0; k < NUM_TAGS; k = k + 1) begin
        if (dispatch && (alloc_q == k[TAG_W-1:0])) begin
          busy_q[k]      <= 1'b1;
          done_q[k]      <= 1'b0;
          nonfinite_q[k] <= 1'b0;
          code_q[k]      <= parse_code;
          subcode_q[k]   <= parse_subcode;
          user_tag_q[k]  <= parse_user_tag;
          index_q[k]     <= parse_index;
        end else begin
          if (cmpl_retire && (oldest_q == k[TAG_W-1:0])) begin
            busy_q[k] <= 1'b0;
          end
          if (busy_q[k] && !done_q[k] && (code_q[k] == ERR_NONE) && fault_hit[k]) begin
            code_q[k] <= fault_low[k];
          end
          if (done_valid_s1 && (done_tag_s1 == k[TAG_W-1:0]) && busy_q[k]) begin
            done_q[k]      <= 1'b1;
            nonfinite_q[k] <= done_nonfinite_s1;
          end
        end
      end
      if (cmpl_retire) begin
        oldest_q <= oldest_q + 1'b1;
      end
    end
  end

  // ABORT VECTOR
  reg [NUM_TAGS-1:0] faulted;
  always @(*) begin
    for (t = 0; t < NUM_TAGS; t = t + 1) begin
      faulted[t] = busy_q[t] && (code_q[t] != ERR_NONE);
    end
  end

  assign cmd_abort = faulted;

  // TABLE OUTPUTS
  genvar g;
  generate
    for (g = 0; g < NUM_TAGS; g = g + 1) begin : g_table
      assign jobs_code[g*CODE_W+:CODE_W] = code_q[g];
      assign jobs_subcode[g*SUBCODE_W+:SUBCODE_W] = subcode_q[g];
      assign jobs_user_tag[g*D_USER_TAG_W+:D_USER_TAG_W] = user_tag_q[g];
      assign jobs_index[g*RING_IDX_W+:RING_IDX_W] = index_q[g];
    end
  endgenerate

  assign jobs_busy = busy_q;
  assign jobs_done = done_q;
  assign jobs_nonfinite = nonfinite_q;
  assign jobs_oldest = oldest_q;
  assign jobs_count = {2'b00, busy_q[0]} + {2'b00, busy_q[1]} + {2'b00, busy_q[2]} +
      {2'b00, busy_q[3]};
  assign jobs_draining = |faulted;

endmodule
