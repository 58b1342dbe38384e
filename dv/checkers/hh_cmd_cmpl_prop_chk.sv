// Simulation form of the hh_cmd_cmpl proof: one completion per job, in order, into a released slot.
module hh_cmd_cmpl_prop_chk (
    clk,
    rst_n,
    regs_cring_base,
    regs_cring_size,
    regs_cring_cons,
    jobs_busy,
    jobs_done,
    jobs_index,
    jobs_oldest,
    cmd_m_awvalid,
    mp_cmd_awready,
    cmd_m_awaddr,
    cmd_m_awlen,
    cmd_m_wvalid,
    mp_cmd_wready,
    cmd_m_wdata,
    cmd_m_wlast,
    mp_cmd_bvalid,
    cmpl_prod,
    cmpl_retire
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  localparam SLOT_SHIFT = 5;

  input logic clk;
  input logic rst_n;
  input logic [ADDR_W-1:0] regs_cring_base;
  input logic [3:0] regs_cring_size;
  input logic [RING_IDX_W-1:0] regs_cring_cons;
  input logic [NUM_TAGS-1:0] jobs_busy;
  input logic [NUM_TAGS-1:0] jobs_done;
  input logic [NUM_TAGS*RING_IDX_W-1:0] jobs_index;
  input logic [TAG_W-1:0] jobs_oldest;
  input logic cmd_m_awvalid;
  input logic mp_cmd_awready;
  input logic [ADDR_W-1:0] cmd_m_awaddr;
  input logic [AXI_LEN_W-1:0] cmd_m_awlen;
  input logic cmd_m_wvalid;
  input logic mp_cmd_wready;
  input logic [M_DATA_W-1:0] cmd_m_wdata;
  input logic cmd_m_wlast;
  input logic mp_cmd_bvalid;
  input logic [RING_IDX_W-1:0] cmpl_prod;
  input logic cmpl_retire;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // COUNTS SINCE RESET
  logic [RING_IDX_W-1:0] aw_count_q;
  logic [RING_IDX_W-1:0] w_count_q;
  logic [RING_IDX_W-1:0] b_count_q;
  logic [RING_IDX_W-1:0] cons_last_q;  // CRING_CONS one cycle earlier
  logic aw_held_q;  // an AW left untaken in the previous cycle

  wire aw_take = cmd_m_awvalid && mp_cmd_awready;
  wire aw_issue = cmd_m_awvalid && !aw_held_q;  // first cycle of an entry's AW
  wire w_take = cmd_m_wvalid && mp_cmd_wready;
  wire [TAG_W-1:0] w_tag = w_count_q[TAG_W-1:0];
  wire [RING_IDX_W-1:0] slot_mask = ~({RING_IDX_W{1'b1}} << regs_cring_size);
  wire [RING_IDX_W-1:0] entries = RING_IDX_W'(1) << regs_cring_size;
  wire [ADDR_W-1:0] slot_addr = regs_cring_base + (ADDR_W'(aw_count_q & slot_mask) << SLOT_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q  <= '0;
      w_count_q   <= '0;
      b_count_q   <= '0;
      cons_last_q <= '0;
      aw_held_q   <= 1'b0;
    end else begin
      if (aw_take) aw_count_q <= aw_count_q + 1'b1;
      if (w_take) w_count_q <= w_count_q + 1'b1;
      if (mp_cmd_bvalid) b_count_q <= b_count_q + 1'b1;
      cons_last_q <= regs_cring_cons;
      aw_held_q   <= cmd_m_awvalid && !mp_cmd_awready;
    end
  end

  // TABLE WINDOW
  // Busy tags run on from the oldest with consecutive descriptors, and the
  // jobs whose entries are issued and not answered have finished.
  wire [RING_IDX_W-1:0] issue_idx = hh_cmd_cmpl.issue_idx_q;
  wire [RING_IDX_W-1:0] issued = issue_idx - b_count_q;
  logic [TAG_W:0] busy_count;
  logic table_ok;

  always_comb begin
    logic [TAG_W-1:0] tag;
    busy_count = (TAG_W + 1)'($countones(jobs_busy));
    table_ok   = 1'b1;
    for (int k = 0; k < NUM_TAGS; k++) begin
      tag = jobs_oldest + TAG_W'(k);
      if (jobs_busy[tag] != (k < int'(busy_count))) table_ok = 1'b0;
      if (jobs_busy[tag] && jobs_index[tag*RING_IDX_W+:RING_IDX_W] != b_count_q + RING_IDX_W'(k))
        table_ok = 1'b0;
      if (k < int'(issued) && !(jobs_busy[tag] && jobs_done[tag])) table_ok = 1'b0;
    end
  end

  // ORDER AND UNIQUENESS
  a_entry_names_next_job :
  assert property (w_take |-> cmd_m_wdata[C_DINDEX_LSB+:C_DINDEX_W] == w_count_q && cmd_m_wlast);
  a_entry_job_finished :
  assert property (w_take |-> jobs_busy[w_tag] && jobs_done[w_tag] &&
                   jobs_index[w_tag*RING_IDX_W+:RING_IDX_W] == w_count_q);

  // SLOTS
  a_entry_slot :
  assert property (aw_take |-> cmd_m_awaddr == slot_addr && cmd_m_awlen == '0);
  // An entry is issued on CRING_CONS as it stands in the cycle before its AW first
  // shows. Software may move CONS anywhere after that.
  a_slot_released :
  assert property (aw_issue |-> RING_IDX_W'(aw_count_q - cons_last_q) < entries);

  // PRODUCER INDEX
  a_prod_counts_answers :
  assert property (cmpl_prod == b_count_q && cmpl_retire == mp_cmd_bvalid);
  a_in_flight :
  assert property (RING_IDX_W'(w_count_q - b_count_q) <= NUM_TAGS &&
                   RING_IDX_W'(aw_count_q - b_count_q) <= NUM_TAGS);

  // INDUCTION INVARIANTS
  // Each issued entry is held on AW and W until taken.
  a_issue_count :
  assert property (issue_idx == aw_count_q + RING_IDX_W'(cmd_m_awvalid) &&
                   issue_idx == w_count_q + RING_IDX_W'(cmd_m_wvalid));
  a_issue_tag :
  assert property (hh_cmd_cmpl.issue_tag_q == issue_idx[TAG_W-1:0] &&
                   RING_IDX_W'(hh_cmd_cmpl.inflight_q) == issued);
  a_oldest_answered :
  assert property (jobs_oldest == b_count_q[TAG_W-1:0]);
  a_alloc_after_busy :
  assert property (hh_cmd.u_jobs.alloc_q == TAG_W'(jobs_oldest + busy_count));
  a_issued_in_table :
  assert property (issued <= RING_IDX_W'(busy_count) && table_ok);
  a_entry_held :
  assert property (cmd_m_wvalid |-> cmd_m_wdata[C_DINDEX_LSB+:C_DINDEX_W] == w_count_q);
  a_slot_held :
  assert property (cmd_m_awvalid |-> cmd_m_awaddr == slot_addr);

endmodule

bind hh_cmd_cmpl hh_cmd_cmpl_prop_chk u_prop_chk (.*);
