// Completion-ring writer.
module hh_cmd_cmpl (
    clk,
    rst_n,

    regs_cring_base,
    regs_cring_size,
    regs_cring_cons,

    jobs_busy,
    jobs_done,
    jobs_nonfinite,
    jobs_code,
    jobs_subcode,
    jobs_user_tag,
    jobs_index,
    jobs_oldest,

    cmd_m_awvalid,
    mp_cmd_awready,
    cmd_m_awaddr,
    cmd_m_awlen,
    cmd_m_wvalid,
    mp_cmd_wready,
    cmd_m_wdata,
    cmd_m_wstrb,
    cmd_m_wlast,
    mp_cmd_bvalid,
    mp_cmd_bresp,

    cmpl_room,
    cmpl_retire,
    cmpl_prod,
    cmpl_irq_set,
    cmpl_cwerr_index,
    cmpl_cwerr_word0,
    cmpl_cwerr_word1,
    cmpl_jobs_done,
    cmpl_jobs_failed
);

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  localparam RING_SIZE_W = 4;
  localparam INFLIGHT_W = 3;
  localparam ENTRY_W = 64;  // words 0 and 1, the rest is zero
  localparam SLOT_SHIFT = 5;  // 32 bytes a slot
  localparam [INFLIGHT_W-1:0] MAX_INFLIGHT = NUM_TAGS;

  input clk;
  input rst_n;

  input [ADDR_W-1:0] regs_cring_base;
  input [RING_SIZE_W-1:0] regs_cring_size;
  input [RING_IDX_W-1:0] regs_cring_cons;

  // TAG TABLE
  input [NUM_TAGS-1:0] jobs_busy;
  input [NUM_TAGS-1:0] jobs_done;
  input [NUM_TAGS-1:0] jobs_nonfinite;
  input [NUM_TAGS*CODE_W-1:0] jobs_code;
  input [NUM_TAGS*SUBCODE_W-1:0] jobs_subcode;
  input [NUM_TAGS*D_USER_TAG_W-1:0] jobs_user_tag;
  input [NUM_TAGS*RING_IDX_W-1:0] jobs_index;
  input [TAG_W-1:0] jobs_oldest;

  // M PORT WRITES
  output cmd_m_awvalid;
  input mp_cmd_awready;
  output [ADDR_W-1:0] cmd_m_awaddr;
  output [AXI_LEN_W-1:0] cmd_m_awlen;
  output cmd_m_wvalid;
  input mp_cmd_wready;
  output [M_DATA_W-1:0] cmd_m_wdata;
  output [M_STRB_W-1:0] cmd_m_wstrb;
  output cmd_m_wlast;
  input mp_cmd_bvalid;
  input [1:0] mp_cmd_bresp;

  output cmpl_room;
  output cmpl_retire;
  output [RING_IDX_W-1:0] cmpl_prod;
  output [IRQ_BITS-1:0] cmpl_irq_set;
  output [RING_IDX_W-1:0] cmpl_cwerr_index;
  output [31:0] cmpl_cwerr_word0;
  output [31:0] cmpl_cwerr_word1;
  output [31:0] cmpl_jobs_done;
  output [31:0] cmpl_jobs_failed;

  // ENTRY OF A TAG
  function [ENTRY_W-1:0] entry_of;
    input [TAG_W-1:0] tag;
    input [NUM_TAGS-1:0] nonfinite;
    input [NUM_TAGS*CODE_W-1:0] codes;
    input [NUM_TAGS*SUBCODE_W-1:0] subcodes;
    input [NUM_TAGS*D_USER_TAG_W-1:0] user_tags;
    input [NUM_TAGS*RING_IDX_W-1:0] indices;
    reg [CODE_W-1:0] code;
    begin
      code = codes[tag*CODE_W+:CODE_W];
      entry_of = {ENTRY_W{1'b0}};
      entry_of[C_USER_TAG_LSB+:D_USER_TAG_W] = user_tags[tag*D_USER_TAG_W+:D_USER_TAG_W];
      entry_of[C_ERROR_BIT] = (code != ERR_NONE);
      entry_of[C_NONFINITE_BIT] = nonfinite[tag];
      entry_of[C_CODE_LSB+:CODE_W] = code;
      entry_of[C_SUBCODE_LSB+:SUBCODE_W] = subcodes[tag*SUBCODE_W+:SUBCODE_W];
      entry_of[C_DINDEX_LSB+:C_DINDEX_W] = indices[tag*RING_IDX_W+:RING_IDX_W];
    end
  endfunction

  // RING SPACE
  // Entries in flight count against the ring to avoid writing a slot that software
  // has not released.
  reg [RING_IDX_W-1:0] prod_q;
  reg [RING_IDX_W-1:0] issue_idx_q;
  reg [INFLIGHT_W-1:0] inflight_q;
  reg [TAG_W-1:0] issue_tag_q;

  wire ring_on = (regs_cring_size != {RING_SIZE_W{1'b0}});
  wire [RING_IDX_W-1:0] slot_mask = ~({RING_IDX_W{1'b1}} << regs_cring_size);
  wire [RING_IDX_W-1:0] used = prod_q - regs_cring_cons;
  wire [RING_IDX_W-1:0] claimed = issue_idx_q - regs_cring_cons;

  // The watchdog reads room a cycle late to keep the ring compare off its counter's path.
  reg room_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      room_q <= 1'b0;
    end else begin
      room_q <= ring_on && ((used & ~slot_mask) == {RING_IDX_W{1'b0}});
    end
  end

  assign cmpl_room = room_q;
  wire issue_room = ring_on && ((claimed & ~slot_mask) == {RING_IDX_W{1'b0}});

  // ISSUE
  reg aw_valid_q;
  reg w_valid_q;
  reg [ADDR_W-1:0] aw_addr_q;
  reg [ENTRY_W-1:0] w_entry_q;

  wire issue_ready = jobs_busy[issue_tag_q] && jobs_done[issue_tag_q];
  wire issue = !aw_valid_q && !w_valid_q && (inflight_q != MAX_INFLIGHT) && issue_ready &&
      issue_room;
  wire [ENTRY_W-1:0] issue_entry = entry_of(
      issue_tag_q, jobs_nonfinite, jobs_code, jobs_subcode, jobs_user_tag, jobs_index
  );
  wire [ADDR_W-1:0] slot_offset = {{(ADDR_W - RING_IDX_W) {1'b0}}, issue_idx_q & slot_mask} <<
      SLOT_SHIFT;

  wire retire = mp_cmd_bvalid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q  <= 1'b0;
      w_valid_q   <= 1'b0;
      aw_addr_q   <= {ADDR_W{1'b0}};
      w_entry_q   <= {ENTRY_W{1'b0}};
      issue_idx_q <= {RING_IDX_W{1'b0}};
      issue_tag_q <= {TAG_W{1'b0}};
    end else begin
      if (issue) begin
        aw_valid_q  <= 1'b1;
        w_valid_q   <= 1'b1;
        aw_addr_q   <= regs_cring_base + slot_offset;
        w_entry_q   <= issue_entry;
        issue_idx_q <= issue_idx_q + 1'b1;
        issue_tag_q <= issue_tag_q + 1'b1;
      end else begin
        if (mp_cmd_awready) begin
          aw_valid_q <= 1'b0;
        end
        if (mp_cmd_wready) begin
          w_valid_q <= 1'b0;
        end
      end
    end
  end

  assign cmd_m_awvalid = aw_valid_q;
  assign cmd_m_awaddr  = aw_addr_q;
  assign cmd_m_awlen   = {AXI_LEN_W{1'b0}};
  assign cmd_m_wvalid  = w_valid_q;
  assign cmd_m_wdata   = {{(M_DATA_W - ENTRY_W) {1'b0}}, w_entry_q};
  assign cmd_m_wstrb   = {M_STRB_W{1'b1}};
  assign cmd_m_wlast   = 1'b1;

  // RETIRE
  reg [31:0] jobs_done_q;
  reg [31:0] jobs_failed_q;

  wire [ENTRY_W-1:0] retire_entry = entry_of(
      jobs_oldest, jobs_nonfinite, jobs_code, jobs_subcode, jobs_user_tag, jobs_index
  );
  wire retire_error = retire_entry[C_ERROR_BIT];
  wire write_error = (mp_cmd_bresp == AXI_RESP_SLVERR) || (mp_cmd_bresp == AXI_RESP_DECERR);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_q        <= {RING_IDX_W{1'b0}};
      inflight_q    <= {INFLIGHT_W{1'b0}};
      jobs_done_q   <= 32'd0;
      jobs_failed_q <= 32'd0;
    end else begin
      case ({
        issue, retire
      })
        2'b10:   inflight_q <= inflight_q + 1'b1;
        2'b01:   inflight_q <= inflight_q - 1'b1;
        default: inflight_q <= inflight_q;
      endcase
      if (retire) begin
        prod_q      <= prod_q + 1'b1;
        jobs_done_q <= jobs_done_q + 1'b1;
        if (retire_error) begin
          jobs_failed_q <= jobs_failed_q + 1'b1;
        end
      end
    end
  end

  assign cmpl_retire = retire;
  assign cmpl_prod = prod_q;
  // Latched by the register block
  assign cmpl_cwerr_index = prod_q;
  assign cmpl_cwerr_word0 = retire_entry[31:0];
  assign cmpl_cwerr_word1 = retire_entry[63:32];
  assign cmpl_jobs_done = jobs_done_q;
  assign cmpl_jobs_failed = jobs_failed_q;

  assign cmpl_irq_set[IRQ_CMPL_BIT] = retire;
  assign cmpl_irq_set[IRQ_JOB_ERR_BIT] = retire && retire_error;
  assign cmpl_irq_set[IRQ_CWERR_BIT] = retire && write_error;
  assign cmpl_irq_set[IRQ_IDLE_BIT] = 1'b0;

endmodule
