// Proof harness of hh_cmd_cmpl: one completion per job, in order, into a released slot.
module hh_cmd_cmpl_prove (
    input        clk,
    input        rst_n,
    input [47:0] base_in,
    input [ 3:0] size_in,
    input        cons_write_in,
    input [15:0] cons_in,
    input        alloc_in,
    input [ 3:0] done_in,
    input [ 3:0] nonfinite_in,
    input [31:0] code_in,
    input [31:0] subcode_in,
    input [63:0] user_tag_in,
    input        awready,
    input        wready,
    input        bvalid,
    input [ 1:0] bresp
);

  localparam NUM_TAGS = 4;
  localparam DINDEX_LSB = 48;
  localparam SLOT_SHIFT = 5;

  // JOB TABLE
  // Jobs take tags in turn and finish in any order, and the oldest job leaves
  // the table when its completion is answered, as in the command unit.
  reg [NUM_TAGS-1:0] busy_q;
  reg [NUM_TAGS-1:0] done_q;
  reg [15:0] index_q[0:NUM_TAGS-1];
  reg [1:0] alloc_q;
  reg [1:0] oldest_q;
  reg [15:0] next_index_q;
  reg [15:0] cons_q;
  reg [47:0] base_q;
  reg [3:0] size_q;

  wire cmd_m_awvalid;
  wire [47:0] cmd_m_awaddr;
  wire [7:0] cmd_m_awlen;
  wire cmd_m_wvalid;
  wire [255:0] cmd_m_wdata;
  wire [31:0] cmd_m_wstrb;
  wire cmd_m_wlast;
  wire cmpl_room;
  wire cmpl_retire;
  wire [15:0] cmpl_prod;
  wire [3:0] cmpl_irq_set;
  wire [15:0] cmpl_cwerr_index;
  wire [31:0] cmpl_cwerr_word0;
  wire [31:0] cmpl_cwerr_word1;
  wire [31:0] cmpl_jobs_done;
  wire [31:0] cmpl_jobs_failed;

  hh_cmd_cmpl dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .regs_cring_base (base_q),
      .regs_cring_size (size_q),
      .regs_cring_cons (cons_q),
      .jobs_busy       (busy_q),
      .jobs_done       (done_q),
      .jobs_nonfinite  (nonfinite_in),
      .jobs_code       (code_in),
      .jobs_subcode    (subcode_in),
      .jobs_user_tag   (user_tag_in),
      .jobs_index      ({index_q[3], index_q[2], index_q[1], index_q[0]}),
      .jobs_oldest     (oldest_q),
      .cmd_m_awvalid   (cmd_m_awvalid),
      .mp_cmd_awready  (awready),
      .cmd_m_awaddr    (cmd_m_awaddr),
      .cmd_m_awlen     (cmd_m_awlen),
      .cmd_m_wvalid    (cmd_m_wvalid),
      .mp_cmd_wready   (wready),
      .cmd_m_wdata     (cmd_m_wdata),
      .cmd_m_wstrb     (cmd_m_wstrb),
      .cmd_m_wlast     (cmd_m_wlast),
      .mp_cmd_bvalid   (bvalid),
      .mp_cmd_bresp    (bresp),
      .cmpl_room       (cmpl_room),
      .cmpl_retire     (cmpl_retire),
      .cmpl_prod       (cmpl_prod),
      .cmpl_irq_set    (cmpl_irq_set),
      .cmpl_cwerr_index(cmpl_cwerr_index),
      .cmpl_cwerr_word0(cmpl_cwerr_word0),
      .cmpl_cwerr_word1(cmpl_cwerr_word1),
      .cmpl_jobs_done  (cmpl_jobs_done),
      .cmpl_jobs_failed(cmpl_jobs_failed)
  );

  // SHADOW STATE
  reg started_q;
  reg [15:0] aw_count_q;  // completion addresses on the bus
  reg [15:0] w_count_q;  // completion entries on the bus
  reg [15:0] b_count_q;  // write responses
  reg [15:0] cons_last_q;  // CRING_CONS one cycle earlier
  reg aw_held_q;  // an AW left untaken in the previous cycle
  wire aw_take = cmd_m_awvalid && awready;
  wire aw_issue = cmd_m_awvalid && !aw_held_q;  // first cycle of an entry's AW
  wire w_take = cmd_m_wvalid && wready;
  wire [15:0] slot_mask = ~(16'hFFFF << size_q);
  wire [15:0] entries = 16'd1 << size_q;
  wire [1:0] w_tag = w_count_q[1:0];

  initial started_q = 1'b0;

  integer t;

  always @(posedge clk) begin
    started_q <= 1'b1;
    if (!started_q) begin
      base_q <= {base_in[47:5], 5'd0};
      size_q <= size_in;
    end
    if (!rst_n) begin
      busy_q       <= 4'd0;
      done_q       <= 4'd0;
      alloc_q      <= 2'd0;
      oldest_q     <= 2'd0;
      next_index_q <= 16'd0;
      cons_q       <= 16'd0;
      aw_count_q   <= 16'd0;
      w_count_q    <= 16'd0;
      b_count_q    <= 16'd0;
      cons_last_q  <= 16'd0;
      aw_held_q    <= 1'b0;
      for (t = 0; t < NUM_TAGS; t = t + 1) index_q[t] <= 16'd0;
    end else begin
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        if (busy_q[t] && done_in[t]) done_q[t] <= 1'b1;
      end
      if (cmpl_retire) begin
        busy_q[oldest_q] <= 1'b0;
        done_q[oldest_q] <= 1'b0;
        oldest_q <= oldest_q + 2'd1;
      end
      if (alloc_in && !busy_q[alloc_q] && !(cmpl_retire && oldest_q == alloc_q)) begin
        busy_q[alloc_q]  <= 1'b1;
        done_q[alloc_q]  <= 1'b0;
        index_q[alloc_q] <= next_index_q;
        alloc_q          <= alloc_q + 2'd1;
        next_index_q     <= next_index_q + 16'd1;
      end
      if (cons_write_in) cons_q <= cons_in;
      cons_last_q <= cons_q;
      aw_held_q   <= cmd_m_awvalid && !awready;
      if (aw_take) aw_count_q <= aw_count_q + 16'd1;
      if (w_take) w_count_q <= w_count_q + 16'd1;
      if (bvalid) b_count_q <= b_count_q + 16'd1;
    end
  end

  // TABLE WINDOW
  // Tags from the oldest on hold consecutive descriptors, and those the unit
  // has issued have finished.
  wire [15:0] allocated = next_index_q - b_count_q;  // jobs in the table
  wire [15:0] issued = dut.issue_idx_q - b_count_q;  // entries issued, not answered
  reg  [ 1:0] tag_offset;

  // PROPERTIES
  always @(posedge clk) begin
    assume (rst_n == started_q);
    assume (size_q <= 4'd3);
    if (started_q && rst_n) begin
      // the interconnect answers only writes whose address and data it has taken
      if (bvalid) assume (aw_count_q != b_count_q && w_count_q != b_count_q);
      // the n-th entry names the n-th job, which has finished, and no other
      if (w_take) begin
        assert (cmd_m_wdata[DINDEX_LSB+:16] == w_count_q);
        assert (busy_q[w_tag] && done_q[w_tag]);
        assert (index_q[w_tag] == w_count_q);
        assert (cmd_m_wlast);
      end
      // into its own slot, which was free when the entry was issued
      if (aw_take) begin
        assert (cmd_m_awaddr == base_q + ({32'd0, aw_count_q & slot_mask} << SLOT_SHIFT));
        assert (cmd_m_awlen == 8'd0);
      end
      if (aw_issue) assert (aw_count_q - cons_last_q < entries);
      // the producer index counts answered entries
      assert (cmpl_prod == b_count_q);
      assert (cmpl_retire == bvalid);
      assert (w_count_q - b_count_q <= 16'd4);
      assert (aw_count_q - b_count_q <= 16'd4);

      // induction invariants
      assert (dut.issue_idx_q == aw_count_q + {15'd0, cmd_m_awvalid});
      assert (dut.issue_idx_q == w_count_q + {15'd0, cmd_m_wvalid});
      assert ({13'd0, dut.inflight_q} == issued);
      assert (dut.issue_tag_q == dut.issue_idx_q[1:0]);
      assert (oldest_q == b_count_q[1:0]);
      assert (alloc_q == next_index_q[1:0]);
      assert (allocated <= NUM_TAGS);
      assert (issued <= allocated);
      if (cmd_m_wvalid) assert (cmd_m_wdata[DINDEX_LSB+:16] == w_count_q);
      if (cmd_m_awvalid)
        assert (cmd_m_awaddr == base_q + ({32'd0, aw_count_q & slot_mask} << SLOT_SHIFT));
      for (t = 0; t < NUM_TAGS; t = t + 1) begin
        tag_offset = t[1:0] - oldest_q;
        assert (busy_q[t] == ({14'd0, tag_offset} < allocated));
        if (busy_q[t]) assert (index_q[t] == b_count_q + {14'd0, tag_offset});
        if ({14'd0, tag_offset} < issued) assert (done_q[t]);
      end
    end
  end

endmodule
