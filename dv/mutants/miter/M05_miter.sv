module M05_miter (
    clk,
    rst_n,
    live,
    regs_enable,
    regs_quiesce,
    regs_dring_base,
    regs_dring_size,
    regs_dring_head,
    regs_cring_size,
    mp_cmd_arready,
    mp_cmd_rvalid,
    mp_cmd_rdata,
    mp_cmd_rresp,
    mp_cmd_rlast,
    parse_ready
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  localparam RING_SIZE_W = 4;
  localparam CREDIT_W = 3;
  localparam DEPTH = 4;
  localparam PTR_W = 2;
  localparam COUNT_W = 3;
  localparam ENTRY_W = DESC_W + 1 + RING_IDX_W;

  input clk;
  input rst_n;
  input live;
  input regs_enable;
  input regs_quiesce;
  input [ADDR_W-1:0] regs_dring_base;
  input [RING_SIZE_W-1:0] regs_dring_size;
  input [RING_IDX_W-1:0] regs_dring_head;
  input [RING_SIZE_W-1:0] regs_cring_size;
  input mp_cmd_arready;
  input mp_cmd_rvalid;
  input [M_DATA_W-1:0] mp_cmd_rdata;
  input [1:0] mp_cmd_rresp;
  input mp_cmd_rlast;
  input parse_ready;

  // OUTPUTS OF BOTH COPIES
  wire gold_arvalid, gate_arvalid;
  wire [ADDR_W-1:0] gold_araddr, gate_araddr;
  wire [AXI_LEN_W-1:0] gold_arlen, gate_arlen;
  wire gold_valid, gate_valid;
  wire [DESC_W-1:0] gold_desc, gate_desc;
  wire gold_rderr, gate_rderr;
  wire [RING_IDX_W-1:0] gold_index, gate_index;
  wire [RING_IDX_W-1:0] gold_tail, gate_tail;
  wire gold_busy, gate_busy;

  // EXPOSED STATE OF BOTH COPIES
  wire [RING_IDX_W-1:0] gold_next, gate_next;
  wire [CREDIT_W-1:0] gold_credits, gate_credits;
  wire gold_beat, gate_beat;
  wire gold_rderr_q, gate_rderr_q;
  wire [M_DATA_W-1:0] gold_low, gate_low;
  wire [PTR_W-1:0] gold_wr_ptr, gate_wr_ptr;
  wire [PTR_W-1:0] gold_rd_ptr, gate_rd_ptr;
  wire [COUNT_W-1:0] gold_count, gate_count;
  wire [ENTRY_W-1:0] gold_mem[0:DEPTH-1];
  wire [ENTRY_W-1:0] gate_mem[0:DEPTH-1];

  hh_cmd_fetch_gold u_gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .regs_enable    (regs_enable),
      .regs_quiesce   (regs_quiesce),
      .regs_dring_base(regs_dring_base),
      .regs_dring_size(regs_dring_size),
      .regs_dring_head(regs_dring_head),
      .regs_cring_size(regs_cring_size),
      .cmd_m_arvalid  (gold_arvalid),
      .mp_cmd_arready (mp_cmd_arready),
      .cmd_m_araddr   (gold_araddr),
      .cmd_m_arlen    (gold_arlen),
      .mp_cmd_rvalid  (mp_cmd_rvalid),
      .mp_cmd_rdata   (mp_cmd_rdata),
      .mp_cmd_rresp   (mp_cmd_rresp),
      .mp_cmd_rlast   (mp_cmd_rlast),
      .fetch_valid    (gold_valid),
      .parse_ready    (parse_ready),
      .fetch_desc     (gold_desc),
      .fetch_rderr    (gold_rderr),
      .fetch_index    (gold_index),
      .fetch_tail     (gold_tail),
      .fetch_busy     (gold_busy),
      .next_q         (gold_next),
      .credits_q      (gold_credits),
      .beat_q         (gold_beat),
      .rderr_q        (gold_rderr_q),
      .low_q          (gold_low),
      .fifo_wr_ptr    (gold_wr_ptr),
      .fifo_rd_ptr    (gold_rd_ptr),
      .fifo_count_q   (gold_count),
      .fifo_mem0      (gold_mem[0]),
      .fifo_mem1      (gold_mem[1]),
      .fifo_mem2      (gold_mem[2]),
      .fifo_mem3      (gold_mem[3])
  );

  hh_cmd_fetch_gate u_gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .live           (live),
      .regs_enable    (regs_enable),
      .regs_quiesce   (regs_quiesce),
      .regs_dring_base(regs_dring_base),
      .regs_dring_size(regs_dring_size),
      .regs_dring_head(regs_dring_head),
      .regs_cring_size(regs_cring_size),
      .cmd_m_arvalid  (gate_arvalid),
      .mp_cmd_arready (mp_cmd_arready),
      .cmd_m_araddr   (gate_araddr),
      .cmd_m_arlen    (gate_arlen),
      .mp_cmd_rvalid  (mp_cmd_rvalid),
      .mp_cmd_rdata   (mp_cmd_rdata),
      .mp_cmd_rresp   (mp_cmd_rresp),
      .mp_cmd_rlast   (mp_cmd_rlast),
      .fetch_valid    (gate_valid),
      .parse_ready    (parse_ready),
      .fetch_desc     (gate_desc),
      .fetch_rderr    (gate_rderr),
      .fetch_index    (gate_index),
      .fetch_tail     (gate_tail),
      .fetch_busy     (gate_busy),
      .next_q         (gate_next),
      .credits_q      (gate_credits),
      .beat_q         (gate_beat),
      .rderr_q        (gate_rderr_q),
      .low_q          (gate_low),
      .fifo_wr_ptr    (gate_wr_ptr),
      .fifo_rd_ptr    (gate_rd_ptr),
      .fifo_count_q   (gate_count),
      .fifo_mem0      (gate_mem[0]),
      .fifo_mem1      (gate_mem[1]),
      .fifo_mem2      (gate_mem[2]),
      .fifo_mem3      (gate_mem[3])
  );

  // RESET FIRST
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_n);

  // TWO-BEAT DESCRIPTOR BURSTS
  // Every burst on ID 0 is a descriptor read with ARLEN 1, so AXI returns
  // exactly two beats and RLAST on the second.
  reg second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) second_q <= 1'b0;
    else if (mp_cmd_rvalid) second_q <= !second_q;
  end

  always @(*) if (rst_n && mp_cmd_rvalid) assume (mp_cmd_rlast == second_q);

  // OUTPUTS
  // Descriptor fields are compared only with fetch_valid, because the FIFO's
  // data flops have no reset and hh_cmd_parse takes a descriptor only with it.
  always @(*) begin
    if (started_q) begin
      assert (gold_arvalid == gate_arvalid);
      assert (gold_araddr == gate_araddr);
      assert (gold_arlen == gate_arlen);
      assert (gold_valid == gate_valid);
      assert (gold_tail == gate_tail);
      assert (gold_busy == gate_busy);
      if (gold_valid) begin
        assert (gold_desc == gate_desc);
        assert (gold_rderr == gate_rderr);
        assert (gold_index == gate_index);
      end
    end
  end

  // INDUCTION STRENGTHENING
  // The low beat differs only between bursts, and only filled FIFO entries
  // must agree, so the state is compared with those two rules.
  always @(*) begin
    if (started_q) begin
      assert (gold_next == gate_next);
      assert (gold_credits == gate_credits);
      assert (gold_beat == gate_beat);
      assert (gold_rderr_q == gate_rderr_q);
      assert (gold_wr_ptr == gate_wr_ptr);
      assert (gold_rd_ptr == gate_rd_ptr);
      assert (gold_count == gate_count);
      assert (gold_count <= DEPTH);
      assert (gold_rd_ptr + gold_count[PTR_W-1:0] == gold_wr_ptr);
      if (rst_n) assert (gold_beat == second_q);
      if (gold_beat) assert (gold_low == gate_low);
    end
  end

  genvar k;

  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
      wire [PTR_W-1:0] offset = k - gold_rd_ptr;

      always @(*) begin
        if (started_q && {1'b0, offset} < gold_count) assert (gold_mem[k] == gate_mem[k]);
      end
    end
  endgenerate

endmodule
