// One K or V read port with its reorder buffer.
module hh_kvf_port (
    clk,
    rst_n,
    pool_base,
    abort_vec,
    burst_valid,
    burst_pop,
    burst,
    arvalid,
    arready,
    araddr,
    arid,
    arlen,
    rvalid,
    rready,
    rid,
    rdata,
    rresp,
    rlast,
    ar_taken,
    ar_taken_id,
    r_taken,
    r_taken_id,
    rd_en,
    rd_addr,
    rd_clear,
    rd_data,
    resident,
    err_valid,
    err_tag,
    outst_tag,
    outst
);

  `include "hh_defs.vh"

  parameter BUFFER_BEATS = ROB_BEATS;  // reduced only in proofs

  // LOCAL LAYOUTS
  localparam ROB_ADDR_W = $clog2(BUFFER_BEATS);
  localparam NUM_BANKS = 8;
  localparam BANK_W = 3;
  localparam BANK_ROWS = BUFFER_BEATS / NUM_BANKS;
  localparam ROW_ADDR_W = ROB_ADDR_W - BANK_W;
  localparam BLEN_W = KV_BURST_LOG2;
  localparam OUTST_W = 6;
  localparam B_TAG_LSB = 0;
  localparam B_LEN_LSB = B_TAG_LSB + TAG_W;
  localparam B_ROB_LSB = B_LEN_LSB + BLEN_W;
  localparam B_OFFSET_LSB = B_ROB_LSB + ROB_ADDR_W;
  localparam BURST_W = B_OFFSET_LSB + ADDR_W;
  localparam AR_W = ADDR_W + AXI_LEN_W + KV_ID_W;

  input clk;
  input rst_n;
  input [ADDR_W-1:0] pool_base;
  input [NUM_TAGS-1:0] abort_vec;

  // BURSTS FROM THE PLANNER
  input burst_valid;
  output burst_pop;
  input [BURST_W-1:0] burst;

  // AXI READ
  output arvalid;
  input arready;
  output [ADDR_W-1:0] araddr;
  output [KV_ID_W-1:0] arid;
  output [AXI_LEN_W-1:0] arlen;
  input rvalid;
  output rready;
  input [KV_ID_W-1:0] rid;
  input [KV_DATA_W-1:0] rdata;
  input [1:0] rresp;
  input rlast;

  // HANDSHAKES FOR THE LATENCY SAMPLES, ONE CYCLE LATE
  output ar_taken;
  output [KV_ID_W-1:0] ar_taken_id;
  output r_taken;
  output [KV_ID_W-1:0] r_taken_id;

  // CONSUMER READ
  input rd_en;
  input [ROB_ADDR_W-1:0] rd_addr;
  input rd_clear;
  output [KV_DATA_W-1:0] rd_data;
  output [BUFFER_BEATS-1:0] resident;

  // STATUS
  output err_valid;
  output [TAG_W-1:0] err_tag;
  output [NUM_TAGS*OUTST_W-1:0] outst_tag;
  output [OUTST_W-1:0] outst;

  localparam WQ_DEPTH = 6;
  localparam WQ_IDX_W = $clog2(WQ_DEPTH);
  localparam WQ_CNT_W = $clog2(WQ_DEPTH + 1);
  localparam [WQ_IDX_W-1:0] WQ_LAST = WQ_DEPTH - 1;

  genvar gi;
  integer i;

  // BURST FIELDS
  wire [TAG_W-1:0] burst_tag = burst[B_TAG_LSB+:TAG_W];
  wire [ADDR_W-1:0] burst_offset = burst[B_OFFSET_LSB+:ADDR_W];
  wire [BLEN_W-1:0] burst_len = burst[B_LEN_LSB+:BLEN_W];
  wire [ROB_ADDR_W-1:0] burst_rob = burst[B_ROB_LSB+:ROB_ADDR_W];

  reg [BUFFER_BEATS-1:0] resident_q;

  // ID FREE LIST
  reg [KV_IDS-1:0] id_free_q;
  reg [KV_ID_W-1:0] id_pick;
  reg id_any;

  always @(*) begin
    id_pick = {KV_ID_W{1'b0}};
    id_any  = 1'b0;
    for (i = KV_IDS - 1; i >= 0; i = i - 1) begin
      if (id_free_q[i]) begin
        id_pick = i[KV_ID_W-1:0];
        id_any  = 1'b1;
      end
    end
  end

  // ID TABLE
  reg [TAG_W-1:0] id_tag_q[0:KV_IDS-1];
  reg [ROB_ADDR_W-1:0] id_base_q[0:KV_IDS-1];
  reg [BLEN_W-1:0] id_count_q[0:KV_IDS-1];

  // SKIP WALK
  // Bursts of an aborted job are not issued, but their beats are marked resident one
  // per cycle so that the consumer passes them in order.
  reg skip_active_q;
  reg [ROB_ADDR_W-1:0] skip_addr_q;
  reg [BLEN_W-1:0] skip_left_q;

  wire skip_step = skip_active_q && !resident_q[skip_addr_q];
  wire head_aborted = abort_vec[burst_tag];
  wire ar_room;
  wire ar_request = burst_valid && !skip_active_q && id_any && !head_aborted;
  wire issue = ar_request && ar_room;
  wire skip_start = burst_valid && !skip_active_q && head_aborted;
  wire [ADDR_W-1:0] issue_addr = pool_base + burst_offset;
  wire [AXI_LEN_W-1:0] issue_len = {{(AXI_LEN_W - BLEN_W) {1'b0}}, burst_len};

  assign burst_pop = issue || skip_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skip_active_q <= 1'b0;
      skip_addr_q   <= {ROB_ADDR_W{1'b0}};
      skip_left_q   <= {BLEN_W{1'b0}};
    end else if (skip_start) begin
      skip_active_q <= 1'b1;
      skip_addr_q   <= burst_rob;
      skip_left_q   <= burst_len;
    end else if (skip_step) begin
      skip_addr_q <= skip_addr_q + 1'b1;
      skip_left_q <= skip_left_q - 1'b1;
      if (skip_left_q == {BLEN_W{1'b0}}) begin
        skip_active_q <= 1'b0;
      end
    end
  end

  // AR SLICE
  wire [AR_W-1:0] ar_head;
  reg [KV_ID_W-1:0] ar_taken_id_q;

  hh_skid #(
      .WIDTH(AR_W)
  ) u_ar_slice (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_request),
      .in_ready (ar_room),
      .in_data  ({id_pick, issue_len, issue_addr}),
      .out_valid(arvalid),
      .out_ready(arready),
      .out_data (ar_head),
      .out_taken(ar_taken)
  );

  assign araddr      = ar_head[ADDR_W-1:0];
  assign arlen       = ar_head[ADDR_W+:AXI_LEN_W];
  assign arid        = ar_head[ADDR_W+AXI_LEN_W+:KV_ID_W];
  assign ar_taken_id = ar_taken_id_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_taken_id_q <= {KV_ID_W{1'b0}};
    end else begin
      ar_taken_id_q <= arid;
    end
  end

  // R CAPTURE
  // The R channel goes straight into registers. The data fields load on every cycle
  // so that no enable logic sits behind the data pins.
  reg rready_q;
  reg cap_valid_q;
  reg [KV_ID_W-1:0] cap_id_q;
  reg [KV_DATA_W-1:0] cap_data_q;
  reg [1:0] cap_resp_q;
  reg cap_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_valid_q <= 1'b0;
    end else begin
      cap_valid_q <= rvalid && rready_q;
    end
  end

  // Qualified by cap_valid_q
  always @(posedge clk) begin
    cap_id_q   <= rid;
    cap_data_q <= rdata;
    cap_resp_q <= rresp;
    cap_last_q <= rlast;
  end

  assign rready     = rready_q;
  assign r_taken    = cap_valid_q;
  assign r_taken_id = cap_id_q;

  // RETURNS
  // Error beats and beats of aborted jobs are written like any other, and the gate
  // drops their keys.
  wire [TAG_W-1:0] r_tag = id_tag_q[cap_id_q];
  wire [ROB_ADDR_W-1:0] r_addr = id_base_q[cap_id_q]
      + {{(ROB_ADDR_W - BLEN_W) {1'b0}}, id_count_q[cap_id_q]};
  wire r_error = (cap_resp_q == AXI_RESP_SLVERR) || (cap_resp_q == AXI_RESP_DECERR);
  wire r_done = cap_valid_q && cap_last_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_free_q <= {KV_IDS{1'b1}};
      for (i = 0; i < KV_IDS; i = i + 1) begin
        id_tag_q[i]   <= {TAG_W{1'b0}};
        id_base_q[i]  <= {ROB_ADDR_W{1'b0}};
        id_count_q[i] <= {BLEN_W{1'b0}};
      end
    end else begin
      if (issue) begin
        id_free_q[id_pick]  <= 1'b0;
        id_tag_q[id_pick]   <= burst_tag;
        id_base_q[id_pick]  <= burst_rob;
        id_count_q[id_pick] <= {BLEN_W{1'b0}};
      end
      if (cap_valid_q) begin
        id_count_q[cap_id_q] <= id_count_q[cap_id_q] + 1'b1;
        if (cap_last_q) begin
          id_free_q[cap_id_q] <= 1'b1;
        end
      end
    end
  end

  // Errors are reported per beat, and the top keeps only the first of a job.
  assign err_valid = cap_valid_q && r_error;
  assign err_tag   = r_tag;

  // OUTSTANDING BURSTS
  // Per-tag counts start at issue rather than at the AR handshake, so that a job end
  // also waits for a request still being presented. The total follows the bus one
  // cycle late.
  reg [OUTST_W-1:0] outst_tag_q[0:NUM_TAGS-1];
  reg [OUTST_W-1:0] outst_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outst_q <= {OUTST_W{1'b0}};
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        outst_tag_q[i] <= {OUTST_W{1'b0}};
      end
    end else begin
      case ({
        ar_taken, r_done
      })
        2'b10:   outst_q <= outst_q + 1'b1;
        2'b01:   outst_q <= outst_q - 1'b1;
        default: outst_q <= outst_q;
      endcase
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        case ({
          issue && (burst_tag == i[TAG_W-1:0]), r_done && (r_tag == i[TAG_W-1:0])
        })
          2'b10:   outst_tag_q[i] <= outst_tag_q[i] + 1'b1;
          2'b01:   outst_tag_q[i] <= outst_tag_q[i] - 1'b1;
          default: outst_tag_q[i] <= outst_tag_q[i];
        endcase
      end
    end
  end

  assign outst = outst_q;
  generate
    for (gi = 0; gi < NUM_TAGS; gi = gi + 1) begin : g_outst
      assign outst_tag[gi*OUTST_W+:OUTST_W] = outst_tag_q[gi];
    end
  endgenerate

  // INCOMING BEAT REGISTER
  // The slot that the ID table names is registered before the bank.
  reg in_valid_q;
  reg [ROB_ADDR_W-1:0] in_addr_q;
  reg [KV_DATA_W-1:0] in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q <= 1'b0;
      in_addr_q  <= {ROB_ADDR_W{1'b0}};
    end else begin
      in_valid_q <= cap_valid_q;
      in_addr_q  <= r_addr;
    end
  end

  // Qualified by in_valid_q
  always @(posedge clk) begin
    in_data_q <= cap_data_q;
  end

  // WRITE QUEUE
  // A write waits here when the consumer read owns its bank, or when its slot still
  // holds a beat, because the planner hands a slot out again once K has read it.
  // Slots are served from a rotating start to avoid starvation.
  reg [WQ_DEPTH-1:0] wq_valid_q;
  reg [ROB_ADDR_W-1:0] wq_addr_q[0:WQ_DEPTH-1];
  reg [WQ_DEPTH*KV_DATA_W-1:0] wq_data_q;  // a vector, so that it is kept in flops
  reg [WQ_IDX_W-1:0] wq_start_q;
  reg [WQ_CNT_W-1:0] wq_free;

  wire [BANK_W-1:0] rd_bank = rd_addr[BANK_W-1:0];

  reg wr_from_queue;
  reg [WQ_IDX_W-1:0] wr_slot;
  reg [WQ_DEPTH-1:0] wq_ready;
  reg wr_valid;
  reg [ROB_ADDR_W-1:0] wr_addr;
  reg [KV_DATA_W-1:0] wr_data;
  reg park;
  reg [WQ_IDX_W-1:0] park_slot;
  reg [ROB_ADDR_W-1:0] wq_slot_addr;
  reg [KV_DATA_W-1:0] wq_slot_data;

  always @(*) begin
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      wq_ready[i] = wq_valid_q[i] && !(rd_en && (wq_addr_q[i][BANK_W-1:0] == rd_bank))
          && !resident_q[wq_addr_q[i]];
    end
  end

  // The entries from the start on take precedence over those below it.
  always @(*) begin
    wr_from_queue = 1'b0;
    wr_slot = {WQ_IDX_W{1'b0}};
    for (i = WQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (wq_ready[i] && (i[WQ_IDX_W-1:0] < wq_start_q)) begin
        wr_from_queue = 1'b1;
        wr_slot = i[WQ_IDX_W-1:0];
      end
    end
    for (i = WQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (wq_ready[i] && (i[WQ_IDX_W-1:0] >= wq_start_q)) begin
        wr_from_queue = 1'b1;
        wr_slot = i[WQ_IDX_W-1:0];
      end
    end
  end

  always @(*) begin
    wq_slot_addr = {ROB_ADDR_W{1'b0}};
    wq_slot_data = {KV_DATA_W{1'b0}};
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if (wr_slot == i[WQ_IDX_W-1:0]) begin
        wq_slot_addr = wq_addr_q[i];
        wq_slot_data = wq_data_q[i*KV_DATA_W+:KV_DATA_W];
      end
    end
  end

  wire in_blocked = (rd_en && (in_addr_q[BANK_W-1:0] == rd_bank)) || resident_q[in_addr_q];

  always @(*) begin
    wr_valid = 1'b0;
    wr_addr  = in_addr_q;
    wr_data  = in_data_q;
    park     = 1'b0;
    if (wr_from_queue) begin
      wr_valid = 1'b1;
      wr_addr  = wq_slot_addr;
      wr_data  = wq_slot_data;
      park     = in_valid_q;
    end else if (in_valid_q && !in_blocked) begin
      wr_valid = 1'b1;
    end else begin
      park = in_valid_q;
    end
  end

  // The slot written this cycle counts as free for a parked beat.
  reg park_found;
  always @(*) begin
    park_slot  = {WQ_IDX_W{1'b0}};
    park_found = 1'b0;
    for (i = WQ_DEPTH - 1; i >= 0; i = i - 1) begin
      if (!wq_valid_q[i] || (wr_from_queue && (wr_slot == i[WQ_IDX_W-1:0]))) begin
        park_slot  = i[WQ_IDX_W-1:0];
        park_found = 1'b1;
      end
    end
  end

  always @(*) begin
    wq_free = {WQ_CNT_W{1'b0}};
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      wq_free = wq_free + {{(WQ_CNT_W - 1) {1'b0}}, !wq_valid_q[i]};
    end
  end

  // RREADY
  // RREADY is decided a cycle ahead, and a beat is counted as taken whenever RREADY
  // is high. It stays high only while the free entries cover the beats in the
  // input and capture registers, the one that may be taken now and one more.
  wire [WQ_CNT_W-1:0] wq_claims = {{(WQ_CNT_W - 1) {1'b0}}, in_valid_q}
      + {{(WQ_CNT_W - 1) {1'b0}}, cap_valid_q} + {{(WQ_CNT_W - 1) {1'b0}}, rready_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rready_q <= 1'b0;
    end else begin
      rready_q <= (wq_free > wq_claims);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wq_valid_q <= {WQ_DEPTH{1'b0}};
      wq_start_q <= {WQ_IDX_W{1'b0}};
      for (i = 0; i < WQ_DEPTH; i = i + 1) begin
        wq_addr_q[i] <= {ROB_ADDR_W{1'b0}};
      end
    end else begin
      wq_start_q <= (wq_start_q == WQ_LAST) ? {WQ_IDX_W{1'b0}} : wq_start_q + 1'b1;
      if (wr_from_queue) begin
        wq_valid_q[wr_slot] <= 1'b0;
      end
      if (park && park_found) begin
        wq_valid_q[park_slot] <= 1'b1;
        wq_addr_q[park_slot]  <= in_addr_q;
      end
    end
  end

  // Qualified by wq_valid_q
  always @(posedge clk) begin
    for (i = 0; i < WQ_DEPTH; i = i + 1) begin
      if (park && park_found && (park_slot == i[WQ_IDX_W-1:0])) begin
        wq_data_q[i*KV_DATA_W+:KV_DATA_W] <= in_data_q;
      end
    end
  end

  // BANKS
  wire [BANK_W-1:0] wr_bank = wr_addr[BANK_W-1:0];
  wire [ROW_ADDR_W-1:0] wr_row = wr_addr[ROB_ADDR_W-1:BANK_W];
  wire [ROW_ADDR_W-1:0] rd_row = rd_addr[ROB_ADDR_W-1:BANK_W];
  wire [NUM_BANKS*KV_DATA_W-1:0] bank_rdata;
  reg [BANK_W-1:0] rd_bank_s1;
  reg [KV_DATA_W-1:0] rd_data_s2;

  generate
    for (gi = 0; gi < NUM_BANKS; gi = gi + 1) begin : g_bank
      wire bank_rd = rd_en && (rd_bank == gi);
      wire bank_wr = wr_valid && (wr_bank == gi);

      hh_ram_sp #(
          .DEPTH(BANK_ROWS),
          .WIDTH(KV_DATA_W)
      ) u_ram (
          .clk  (clk),
          .ce   (bank_rd || bank_wr),
          .we   (!bank_rd),
          .addr (bank_rd ? rd_row : wr_row),
          .wdata(wr_data),
          .rdata(bank_rdata[gi*KV_DATA_W+:KV_DATA_W])
      );
    end
  endgenerate

  always @(posedge clk) begin
    rd_bank_s1 <= rd_bank;
    rd_data_s2 <= bank_rdata[rd_bank_s1*KV_DATA_W+:KV_DATA_W];
  end

  assign rd_data = rd_data_s2;

  // RESIDENCY
  reg [BUFFER_BEATS-1:0] resident_set;
  reg [BUFFER_BEATS-1:0] resident_clr;

  always @(*) begin
    resident_set = {BUFFER_BEATS{1'b0}};
    resident_clr = {BUFFER_BEATS{1'b0}};
    if (wr_valid) begin
      resident_set[wr_addr] = 1'b1;
    end
    if (skip_step) begin
      resident_set[skip_addr_q] = 1'b1;
    end
    if (rd_clear) begin
      resident_clr[rd_addr] = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resident_q <= {BUFFER_BEATS{1'b0}};
    end else begin
      resident_q <= (resident_q | resident_set) & ~resident_clr;
    end
  end

  assign resident = resident_q;

endmodule
