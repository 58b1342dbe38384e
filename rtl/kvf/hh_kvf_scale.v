// Per-token and block scale reads with the K and V scale rings.
module hh_kvf_scale (
    clk,
    rst_n,
    abort_vec,
    kscale_base,
    vscale_base,
    sreq_valid,
    sreq_pop,
    sreq,
    kvf_m_arvalid,
    mp_kvf_arready,
    kvf_m_araddr,
    kvf_m_arlen,
    mp_kvf_rvalid,
    mp_kvf_rdata,
    mp_kvf_rresp,
    mp_kvf_rlast,
    scale_pop,
    skey_valid,
    skey_data,
    sval_valid,
    sval_data,
    sring_free_k,
    sring_free_v,
    err_valid,
    err_tag,
    err_v,
    outst_tag
);

  `include "hh_defs.vh"

  parameter ROUTE_DEPTH = 128;  // bursts in flight, reduced only in proofs

  localparam S_TAG_LSB = 0;
  localparam S_N_LSB = S_TAG_LSB + TAG_W;
  localparam S_RING_LSB = S_N_LSB + SRUN_N_W;
  localparam S_OFFSET_LSB = S_RING_LSB + SRING_ADDR_W;
  localparam SREQ_W = S_OFFSET_LSB + ADDR_W;
  localparam SBEAT_W = M_DATA_W;
  localparam SLEFT_W = SRUN_N_W + 1;
  localparam BURST_BEATS = 8;  // 256 bytes
  localparam BIDX_W = $clog2(BURST_BEATS);  // beat within a burst
  localparam ROUTE_W = 1 + TAG_W + SRING_ADDR_W;
  localparam OUTST_W = 8;
  localparam BANKS = 4;  // one fakeram7_64x256 each
  localparam BANK_W = 2;
  localparam BANK_BEATS = SRING_BEATS / BANKS;
  localparam BANK_ADDR_W = SRING_ADDR_W - BANK_W;

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] abort_vec;
  input [ADDR_W-1:0] kscale_base;
  input [ADDR_W-1:0] vscale_base;
  input sreq_valid;
  output sreq_pop;
  input [SREQ_W-1:0] sreq;

  output kvf_m_arvalid;
  input mp_kvf_arready;
  output [ADDR_W-1:0] kvf_m_araddr;
  output [AXI_LEN_W-1:0] kvf_m_arlen;
  input mp_kvf_rvalid;
  input [M_DATA_W-1:0] mp_kvf_rdata;
  input [1:0] mp_kvf_rresp;
  input mp_kvf_rlast;

  input scale_pop;
  output skey_valid;
  output [SBEAT_W-1:0] skey_data;
  output sval_valid;
  output [SBEAT_W-1:0] sval_data;
  output sring_free_k;
  output sring_free_v;
  output err_valid;
  output [TAG_W-1:0] err_tag;
  output err_v;
  output [NUM_TAGS*OUTST_W-1:0] outst_tag;

  integer i;
  genvar gi;
  genvar gb;

  // ISSUE STATES
  localparam ST_W = 2;
  localparam [ST_W-1:0] ST_IDLE = 2'd0;
  localparam [ST_W-1:0] ST_PREP = 2'd1;  // form the address of one ring's run
  localparam [ST_W-1:0] ST_ISSUE = 2'd2;  // bursts, cut at every 256 bytes
  localparam [ST_W-1:0] ST_SKIP = 2'd3;  // aborted run: mark its beats resident

  reg [ST_W-1:0] state_q;
  reg ring_v_q;  // 0 for the K run, 1 for the V run
  reg [TAG_W-1:0] tag_q;
  reg [SRUN_N_W-1:0] n_q;
  reg [SRING_ADDR_W-1:0] ring_base_q;
  reg [ADDR_W-1:0] offset_q;
  reg [ADDR_W-1:0] addr_q;
  reg [SLEFT_W-1:0] left_q;
  reg [SRING_ADDR_W-1:0] ring_q;

  wire route_room;
  // Cutting at every 256-byte boundary keeps bursts to eight beats and off 4 KB
  // boundaries. A per-token run is never cut, because its stride is a multiple
  // of 256 bytes and the run of a page is at most 256 bytes.
  wire [BIDX_W:0] to_boundary = BURST_BEATS[BIDX_W:0] - {1'b0, addr_q[M_BEAT_LOG2+:BIDX_W]};
  wire split = (left_q > {{(SLEFT_W - BIDX_W - 1) {1'b0}}, to_boundary});
  wire [SLEFT_W-1:0] burst_beats = split ? {{(SLEFT_W - BIDX_W - 1) {1'b0}}, to_boundary} : left_q;
  wire run_aborted = abort_vec[tag_q];

  assign sreq_pop = (state_q == ST_IDLE) && sreq_valid;
  reg  ar_hold_q;
  wire issue_abort = run_aborted && !ar_hold_q;
  assign kvf_m_arvalid = (state_q == ST_ISSUE) && !issue_abort && route_room;
  assign kvf_m_araddr  = addr_q;
  assign kvf_m_arlen   = {{(AXI_LEN_W - SLEFT_W) {1'b0}}, burst_beats - 1'b1};
  wire ar_done = kvf_m_arvalid && mp_kvf_arready;
  wire skip_beat = (state_q == ST_SKIP);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_hold_q <= 1'b0;
    end else begin
      ar_hold_q <= kvf_m_arvalid && !mp_kvf_arready;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= ST_IDLE;
      ring_v_q    <= 1'b0;
      tag_q       <= {TAG_W{1'b0}};
      n_q         <= {SRUN_N_W{1'b0}};
      ring_base_q <= {SRING_ADDR_W{1'b0}};
      left_q      <= {SLEFT_W{1'b0}};
      ring_q      <= {SRING_ADDR_W{1'b0}};
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (sreq_valid) begin
            state_q     <= ST_PREP;
            ring_v_q    <= 1'b0;
            tag_q       <= sreq[S_TAG_LSB+:TAG_W];
            n_q         <= sreq[S_N_LSB+:SRUN_N_W];
            ring_base_q <= sreq[S_RING_LSB+:SRING_ADDR_W];
          end
        end
        ST_PREP: begin
          state_q <= run_aborted ? ST_SKIP : ST_ISSUE;
          left_q  <= {1'b0, n_q} + 1'b1;
          ring_q  <= ring_base_q;
        end
        ST_ISSUE: begin
          if (issue_abort) begin
            state_q <= ST_SKIP;
          end else if (ar_done) begin
            left_q <= left_q - burst_beats;
            ring_q <= ring_q + {{(SRING_ADDR_W - SLEFT_W) {1'b0}}, burst_beats};
            if (!split) begin
              state_q  <= ring_v_q ? ST_IDLE : ST_PREP;
              ring_v_q <= !ring_v_q;
            end
          end
        end
        default: begin
          left_q <= left_q - 1'b1;
          ring_q <= ring_q + 1'b1;
          if (left_q == {{(SLEFT_W - 1) {1'b0}}, 1'b1}) begin
            state_q  <= ring_v_q ? ST_IDLE : ST_PREP;
            ring_v_q <= !ring_v_q;
          end
        end
      endcase
    end
  end

  // Qualified by the issue state
  always @(posedge clk) begin
    if (sreq_pop) begin
      offset_q <= sreq[S_OFFSET_LSB+:ADDR_W];
    end
    if (state_q == ST_PREP) begin
      addr_q <= (ring_v_q ? vscale_base : kscale_base) + offset_q;
    end else if (ar_done) begin
      addr_q <= addr_q
          + {{(ADDR_W - SLEFT_W - M_BEAT_LOG2) {1'b0}}, burst_beats, {M_BEAT_LOG2{1'b0}}};
    end
  end

  // ROUTE OF ISSUED BURSTS
  // The valid and count stay unused because the head is always valid when a beat returns.
  /* verilator lint_off UNUSEDSIGNAL */
  wire route_valid;
  wire [$clog2(ROUTE_DEPTH+1)-1:0] route_count;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROUTE_W-1:0] route_head;
  wire route_pop = mp_kvf_rvalid && mp_kvf_rlast;

  hh_fifo #(
      .WIDTH(ROUTE_W),
      .DEPTH(ROUTE_DEPTH)
  ) u_route (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_done),
      .in_ready (route_room),
      .in_data  ({ring_v_q, tag_q, ring_q}),
      .out_valid(route_valid),
      .out_ready(route_pop),
      .out_data (route_head),
      .count    (route_count)
  );

  wire r_ring_v = route_head[ROUTE_W-1];
  wire [TAG_W-1:0] r_tag = route_head[SRING_ADDR_W+:TAG_W];
  wire [SRING_ADDR_W-1:0] r_base = route_head[0+:SRING_ADDR_W];
  reg [BIDX_W-1:0] r_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_count_q <= {BIDX_W{1'b0}};
    end else if (mp_kvf_rvalid) begin
      r_count_q <= mp_kvf_rlast ? {BIDX_W{1'b0}} : r_count_q + 1'b1;
    end
  end

  wire r_error = (mp_kvf_rresp == AXI_RESP_SLVERR) || (mp_kvf_rresp == AXI_RESP_DECERR);
  wire r_discard = abort_vec[r_tag] || r_error;
  wire [SRING_ADDR_W-1:0] r_addr = r_base + {{(SRING_ADDR_W - BIDX_W) {1'b0}}, r_count_q};

  assign err_valid = mp_kvf_rvalid && r_error;
  assign err_tag   = r_tag;
  assign err_v     = r_ring_v;

  // OUTSTANDING PER TAG
  reg [OUTST_W-1:0] outst_q[0:NUM_TAGS-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        outst_q[i] <= {OUTST_W{1'b0}};
      end
    end else begin
      for (i = 0; i < NUM_TAGS; i = i + 1) begin
        case ({
          ar_done && (tag_q == i[TAG_W-1:0]), route_pop && (r_tag == i[TAG_W-1:0])
        })
          2'b10:   outst_q[i] <= outst_q[i] + 1'b1;
          2'b01:   outst_q[i] <= outst_q[i] - 1'b1;
          default: outst_q[i] <= outst_q[i];
        endcase
      end
    end
  end

  generate
    for (gi = 0; gi < NUM_TAGS; gi = gi + 1) begin : g_outst
      assign outst_tag[gi*OUTST_W+:OUTST_W] = outst_q[gi];
    end
  endgenerate

  // INCOMING BEAT REGISTER
  reg in_valid_q;
  reg in_write_q;
  reg in_ring_v_q;
  reg [SRING_ADDR_W-1:0] in_addr_q;
  reg [SBEAT_W-1:0] in_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_q  <= 1'b0;
      in_write_q  <= 1'b0;
      in_ring_v_q <= 1'b0;
      in_addr_q   <= {SRING_ADDR_W{1'b0}};
    end else begin
      in_valid_q  <= mp_kvf_rvalid;
      in_write_q  <= mp_kvf_rvalid && !r_discard;
      in_ring_v_q <= r_ring_v;
      in_addr_q   <= r_addr;
    end
  end

  always @(posedge clk) begin
    if (mp_kvf_rvalid) begin
      in_data_q <= mp_kvf_rdata;
    end
  end

  // RINGS
  wire [1:0] ring_free;
  wire [1:0] head_valid;
  wire [2*SBEAT_W-1:0] head_data;

  generate
    for (gi = 0; gi < 2; gi = gi + 1) begin : g_ring
      wire in_mine = in_valid_q && (in_ring_v_q == gi);
      wire write = in_mine && in_write_q;
      reg [SRING_BEATS-1:0] resident_q;
      reg [SRING_ADDR_W-1:0] read_ptr_q;
      reg reading_q;
      reg [1:0] pf_count_q;
      reg [SBEAT_W-1:0] pf_data_q[0:3];
      reg [1:0] pf_head_q;
      reg [1:0] pf_tail_q;
      wire [SBEAT_W-1:0] ram_rdata;

      // BANKS
      // The ring is banked by beat address, so a return, which owns its bank's one
      // port, holds a prefetch read back only when both fall in one bank. A run of
      // returns to one ring would otherwise starve the gate of scales.
      wire [BANK_W-1:0] write_bank = in_addr_q[BANK_W-1:0];
      wire [BANK_W-1:0] read_bank = read_ptr_q[BANK_W-1:0];
      wire [BANK_ADDR_W-1:0] write_row = in_addr_q[SRING_ADDR_W-1:BANK_W];
      wire [BANK_ADDR_W-1:0] read_row = read_ptr_q[SRING_ADDR_W-1:BANK_W];
      wire read = !(write && (write_bank == read_bank)) && resident_q[read_ptr_q]
          && ({1'b0, pf_count_q} + {2'b00, reading_q} < 3'd3);
      wire pop = scale_pop;
      reg [BANK_W-1:0] read_bank_q;
      wire [BANKS*SBEAT_W-1:0] bank_rdata;

      for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
        wire bank_write = write && (write_bank == gb);
        wire bank_read = read && (read_bank == gb);

        hh_ram_sp #(
            .DEPTH(BANK_BEATS),
            .WIDTH(SBEAT_W)
        ) u_ram (
            .clk(clk),
            .ce(bank_write || bank_read),
            .we(bank_write),
            .addr(bank_write ? write_row : read_row),
            .wdata(in_data_q),
            .rdata(bank_rdata[gb*SBEAT_W+:SBEAT_W])
        );
      end

      assign ram_rdata = bank_rdata[read_bank_q*SBEAT_W+:SBEAT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          resident_q  <= {SRING_BEATS{1'b0}};
          read_ptr_q  <= {SRING_ADDR_W{1'b0}};
          read_bank_q <= {BANK_W{1'b0}};
          reading_q   <= 1'b0;
          pf_count_q  <= 2'd0;
          pf_head_q   <= 2'd0;
          pf_tail_q   <= 2'd0;
        end else begin
          if (in_mine) begin
            resident_q[in_addr_q] <= 1'b1;
          end
          if (skip_beat && (ring_v_q == gi)) begin
            resident_q[ring_q] <= 1'b1;
          end
          if (read) begin
            resident_q[read_ptr_q] <= 1'b0;
            read_ptr_q <= read_ptr_q + 1'b1;
            read_bank_q <= read_bank;
          end
          reading_q <= read;
          if (reading_q) begin
            pf_tail_q <= pf_tail_q + 1'b1;
          end
          if (pop) begin
            pf_head_q <= pf_head_q + 1'b1;
          end
          case ({
            reading_q, pop
          })
            2'b10:   pf_count_q <= pf_count_q + 1'b1;
            2'b01:   pf_count_q <= pf_count_q - 1'b1;
            default: pf_count_q <= pf_count_q;
          endcase
        end
      end

      always @(posedge clk) begin
        if (reading_q) begin
          pf_data_q[pf_tail_q] <= ram_rdata;
        end
      end

      assign ring_free[gi] = read;
      assign head_valid[gi] = (pf_count_q != 2'd0);
      assign head_data[gi*SBEAT_W+:SBEAT_W] = pf_data_q[pf_head_q];
    end
  endgenerate

  assign sring_free_k = ring_free[0];
  assign sring_free_v = ring_free[1];
  assign skey_valid   = head_valid[0];
  assign skey_data    = head_data[0+:SBEAT_W];
  assign sval_valid   = head_valid[1];
  assign sval_data    = head_data[SBEAT_W+:SBEAT_W];

endmodule
