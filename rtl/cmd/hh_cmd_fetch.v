// Descriptor prefetch from the ring.
module hh_cmd_fetch (
    clk,
    rst_n,

    live,
    regs_enable,
    regs_quiesce,
    regs_dring_base,
    regs_dring_size,
    regs_dring_head,
    regs_cring_size,

    cmd_m_arvalid,
    mp_cmd_arready,
    cmd_m_araddr,
    cmd_m_arlen,
    mp_cmd_rvalid,
    mp_cmd_rdata,
    mp_cmd_rresp,
    mp_cmd_rlast,

    fetch_valid,
    parse_ready,
    fetch_desc,
    fetch_rderr,
    fetch_index,

    fetch_tail,
    fetch_busy
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  localparam RING_SIZE_W = 4;
  localparam DESC_DEPTH = 4;  // descriptors fetched ahead of parse
  localparam CREDIT_W = 3;
  localparam ENTRY_W = DESC_W + 1 + RING_IDX_W;
  localparam [CREDIT_W-1:0] ALL_CREDITS = DESC_DEPTH;
  localparam [AXI_LEN_W-1:0] DESC_ARLEN = DESC_BYTES / M_BEAT_BYTES - 1;
  localparam DESC_SHIFT = 6;  // 64 bytes a slot

  input clk;
  input rst_n;

  input live;
  input regs_enable;
  input regs_quiesce;
  input [ADDR_W-1:0] regs_dring_base;
  input [RING_SIZE_W-1:0] regs_dring_size;
  input [RING_IDX_W-1:0] regs_dring_head;
  input [RING_SIZE_W-1:0] regs_cring_size;

  // M PORT
  output cmd_m_arvalid;
  input mp_cmd_arready;
  output [ADDR_W-1:0] cmd_m_araddr;
  output [AXI_LEN_W-1:0] cmd_m_arlen;
  input mp_cmd_rvalid;
  input [M_DATA_W-1:0] mp_cmd_rdata;
  input [1:0] mp_cmd_rresp;
  input mp_cmd_rlast;

  // DESCRIPTORS TO PARSE
  output fetch_valid;
  input parse_ready;
  output [DESC_W-1:0] fetch_desc;
  output fetch_rderr;
  output [RING_IDX_W-1:0] fetch_index;

  output [RING_IDX_W-1:0] fetch_tail;
  output fetch_busy;

  // RING WINDOW
  reg [RING_IDX_W-1:0] next_q;  // next index to request
  reg [RING_IDX_W-1:0] tail_q;  // next index to arrive
  reg [CREDIT_W-1:0] credits_q;
  reg ar_valid_q;
  reg [ADDR_W-1:0] ar_addr_q;

  wire [RING_IDX_W-1:0] slot_mask = ~({RING_IDX_W{1'b1}} << regs_dring_size);
  wire [RING_IDX_W-1:0] ahead = next_q - tail_q;
  wire window_open = ((ahead & ~slot_mask) == {RING_IDX_W{1'b0}});
  wire pending = (next_q != regs_dring_head);
  // Both rings must be sized, because a fetched job could not complete without
  // an entry and would keep the idle-only CRING_SIZE from being written again.
  wire ring_on = (regs_dring_size != {RING_SIZE_W{1'b0}}) && (regs_cring_size != {RING_SIZE_W{1'b0}});

  wire may_fetch = live && regs_enable && !regs_quiesce && ring_on && pending && window_open &&
      (credits_q != {CREDIT_W{1'b0}});

  wire ar_load = may_fetch && !ar_valid_q;
  wire [ADDR_W-1:0] slot_offset = {{(ADDR_W - RING_IDX_W) {1'b0}}, next_q & slot_mask} << DESC_SHIFT;

  // Raise a request only from an idle AR register so that the window check never
  // sees an index twice.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_addr_q  <= {ADDR_W{1'b0}};
      next_q     <= {RING_IDX_W{1'b0}};
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_addr_q  <= regs_dring_base + slot_offset;
        next_q     <= next_q + 1'b1;
      end else if (mp_cmd_arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  assign cmd_m_arvalid = ar_valid_q;
  assign cmd_m_araddr  = ar_addr_q;
  assign cmd_m_arlen   = DESC_ARLEN;

  // BEAT ASSEMBLY
  reg beat_q;
  reg rderr_q;
  reg [M_DATA_W-1:0] low_q;

  wire r_error = (mp_cmd_rresp == AXI_RESP_SLVERR) || (mp_cmd_rresp == AXI_RESP_DECERR);
  wire r_done = mp_cmd_rvalid && mp_cmd_rlast;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q  <= 1'b0;
      rderr_q <= 1'b0;
      tail_q  <= {RING_IDX_W{1'b0}};
    end else if (mp_cmd_rvalid) begin
      if (mp_cmd_rlast) begin
        beat_q  <= 1'b0;
        rderr_q <= 1'b0;
        tail_q  <= tail_q + 1'b1;
      end else begin
        beat_q  <= 1'b1;
        rderr_q <= rderr_q || r_error;
      end
    end
  end

  always @(posedge clk) begin
    if (mp_cmd_rvalid && !beat_q) begin
      low_q <= mp_cmd_rdata;
    end
  end

  // DESCRIPTOR FIFO
  wire [ENTRY_W-1:0] push_entry = {tail_q, rderr_q || r_error, mp_cmd_rdata, low_q};
  wire [ENTRY_W-1:0] pop_entry;
  wire pop = fetch_valid && parse_ready;
  wire issue = cmd_m_arvalid && mp_cmd_arready;
  // The FIFO ready and count stay unused because credits cover every request in flight.
  /* verilator lint_off UNUSEDSIGNAL */
  wire fifo_in_ready;
  wire [2:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  hh_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_done),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
      .out_valid(fetch_valid),
      .out_ready(parse_ready),
      .out_data (pop_entry),
      .count    (fifo_count)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credits_q <= ALL_CREDITS;
    end else begin
      case ({
        issue, pop
      })
        2'b10:   credits_q <= credits_q - 1'b1;
        2'b01:   credits_q <= credits_q + 1'b1;
        default: credits_q <= credits_q;
      endcase
    end
  end

  assign fetch_desc  = pop_entry[DESC_W-1:0];
  assign fetch_rderr = pop_entry[DESC_W];
  assign fetch_index = pop_entry[ENTRY_W-1:DESC_W+1];
  assign fetch_tail  = tail_q;
  assign fetch_busy  = ar_valid_q || (credits_q != ALL_CREDITS);

endmodule
