// Block-table walk planner.
module hh_bt_plan #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS = 8,
    parameter STAGE_BEATS = 16
) (
    clk,
    rst_n,
    cmd_abort,
    bt_dead,
    seq_walk_valid,
    bt_walk_ready,
    seq_walk,
    bt_m_arvalid,
    mp_bt_arready,
    bt_m_araddr,
    bt_m_arlen,
    bt_ar_tag,
    bt_plan_cmd_valid,
    bt_cmd_room,
    bt_plan_kind,
    bt_plan_tag,
    bt_plan_beats,
    bt_plan_first_off,
    bt_plan_last_off,
    bt_plan_info_valid,
    bt_info_room,
    bt_plan_pfirst,
    bt_plan_plast,
    bt_plan_kfirst,
    bt_plan_klast,
    bt_plan_ps,
    bt_stage_avail,
    bt_plan_stage_take
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  localparam STAGE_W = $clog2(STAGE_BEATS + 1);

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input [NUM_TAGS-1:0] bt_dead;
  input seq_walk_valid;
  output bt_walk_ready;
  input [WALK_W-1:0] seq_walk;
  output bt_m_arvalid;
  input mp_bt_arready;
  output [ADDR_W-1:0] bt_m_araddr;
  output [AXI_LEN_W-1:0] bt_m_arlen;
  output [TAG_W-1:0] bt_ar_tag;
  output bt_plan_cmd_valid;
  input bt_cmd_room;
  output reg [KIND_W-1:0] bt_plan_kind;
  output [TAG_W-1:0] bt_plan_tag;
  output [2:0] bt_plan_beats;  // beats of a burst less one
  output [2:0] bt_plan_first_off;  // first entry in the first beat
  output [2:0] bt_plan_last_off;  // last entry in the last beat
  output bt_plan_info_valid;
  input bt_info_room;
  output [PIDX_W-1:0] bt_plan_pfirst;
  output [PIDX_W-1:0] bt_plan_plast;
  output [POS_W-1:0] bt_plan_kfirst;
  output [TOFF_W-1:0] bt_plan_klast;
  output [PS_W-1:0] bt_plan_ps;
  input [STAGE_W-1:0] bt_stage_avail;
  output [STAGE_W-1:0] bt_plan_stage_take;

  // STATES
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_IDLE = 3'd0;
  localparam [ST_W-1:0] ST_START = 3'd1;
  localparam [ST_W-1:0] ST_CALC = 3'd2;
  localparam [ST_W-1:0] ST_ISSUE = 3'd3;
  localparam [ST_W-1:0] ST_AR = 3'd4;
  localparam [ST_W-1:0] ST_END = 3'd5;
  localparam [ST_W-1:0] ST_JOB_END = 3'd6;

  localparam BEAT_W = PIDX_W - 3;  // block-table beat index, eight entries a beat
  localparam LEN_W = 4;  // 1 to 8 beats
  localparam [LEN_W-1:0] MAX_BURST = 4'd8;
  localparam [STAGE_W-1:0] STAGE_ONE = 1;
  localparam [2:0] OFF_LAST = 3'd7;

  reg [ST_W-1:0] bt_state_q;
  reg bt_live_q;  // out of reset, so no walk is taken while reset is asserted
  reg [WALK_W-1:0] bt_walk_q;
  reg [BEAT_W-1:0] bt_beat_q;  // next beat to read
  reg [ADDR_W-1:0] bt_addr_q;  // its address
  reg [LEN_W-1:0] bt_len_q;  // longest burst from bt_beat_q
  reg [2:0] bt_first_off_q;
  reg [LEN_W-1:0] bt_issued_q;  // beats of the burst on AR
  reg bt_walk_done_q;
  reg bt_arvalid_q;
  reg [ADDR_W-1:0] bt_araddr_q;
  reg [AXI_LEN_W-1:0] bt_arlen_q;

  // WALK FIELDS
  wire [TAG_W-1:0] bt_walk_tag = bt_walk_q[W_TAG_LSB+:TAG_W];
  wire bt_walk_empty = bt_walk_q[W_EMPTY_BIT];
  wire [ADDR_W-1:0] bt_walk_base = bt_walk_q[W_BT_ADDR_LSB+:ADDR_W];
  wire [PIDX_W-1:0] bt_walk_pfirst = bt_walk_q[W_PFIRST_LSB+:PIDX_W];
  wire [PIDX_W-1:0] bt_walk_plast = bt_walk_q[W_PLAST_LSB+:PIDX_W];
  wire [BEAT_W-1:0] bt_first_beat = bt_walk_pfirst[PIDX_W-1:3];
  wire [BEAT_W-1:0] bt_last_beat = bt_walk_plast[PIDX_W-1:3];

  // Stop on abort or error
  wire bt_stop = cmd_abort[bt_walk_tag] || bt_dead[bt_walk_tag];

  // BURST LENGTH
  wire [BEAT_W:0] bt_beats_left = {1'b0, bt_last_beat} - {1'b0, bt_beat_q} + 1'b1;
  wire [7:0] bt_beats_to_4k = 8'd128 - {1'b0, bt_addr_q[11:5]};
  reg [LEN_W-1:0] bt_calc_len;

  always @* begin
    bt_calc_len = MAX_BURST;
    if (bt_beats_left < {{(BEAT_W + 1 - LEN_W) {1'b0}}, bt_calc_len}) begin
      bt_calc_len = bt_beats_left[LEN_W-1:0];
    end
    if (bt_beats_to_4k < {4'd0, bt_calc_len}) begin
      bt_calc_len = bt_beats_to_4k[LEN_W-1:0];
    end
  end

  // RESERVATION
  // Every beat gets a staging slot before its AR so that R never waits.
  reg [LEN_W-1:0] bt_issue_len;

  always @* begin
    bt_issue_len = bt_len_q;
    if ({{(STAGE_W - LEN_W) {1'b0}}, bt_issue_len} > bt_stage_avail) begin
      bt_issue_len = bt_stage_avail[LEN_W-1:0];
    end
  end

  wire [BEAT_W-1:0] bt_issue_end = bt_beat_q + {{(BEAT_W - LEN_W) {1'b0}}, bt_issue_len} - 1'b1;
  wire bt_issue_walk_last = (bt_issue_end == bt_last_beat);
  wire [2:0] bt_issue_last_off = bt_issue_walk_last ? bt_walk_plast[2:0] : OFF_LAST;
  wire bt_issue_room = bt_cmd_room && (bt_stage_avail >= STAGE_ONE);

  wire bt_walk_take = seq_walk_valid && bt_walk_ready;
  wire bt_start_push = (bt_state_q == ST_START) && bt_cmd_room && bt_info_room;
  wire bt_issue_go = (bt_state_q == ST_ISSUE) && !bt_stop && bt_issue_room;
  wire bt_end_push = ((bt_state_q == ST_END) || (bt_state_q == ST_JOB_END)) && bt_cmd_room;
  wire bt_ar_done = bt_arvalid_q && mp_bt_arready;

  assign bt_walk_ready = bt_live_q && (bt_state_q == ST_IDLE);
  assign bt_m_arvalid = bt_arvalid_q;
  assign bt_m_araddr = bt_araddr_q;
  assign bt_m_arlen = bt_arlen_q;
  assign bt_ar_tag = bt_walk_tag;

  // WALKER STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_state_q   <= ST_IDLE;
      bt_arvalid_q <= 1'b0;
      bt_live_q    <= 1'b0;
    end else begin
      bt_live_q <= 1'b1;
      case (bt_state_q)
        ST_IDLE: begin
          if (bt_walk_take) begin
            bt_state_q <= (seq_walk[W_KIND_LSB+:KIND_W] == KIND_JOB_END) ? ST_JOB_END : ST_START;
          end
        end
        ST_START: begin
          if (bt_start_push) begin
            bt_state_q <= (bt_walk_empty || bt_stop) ? ST_END : ST_CALC;
          end
        end
        ST_CALC: begin
          bt_state_q <= ST_ISSUE;
        end
        ST_ISSUE: begin
          if (bt_stop) begin
            bt_state_q <= ST_END;
          end else if (bt_issue_go) begin
            bt_state_q   <= ST_AR;
            bt_arvalid_q <= 1'b1;
          end
        end
        ST_AR: begin
          if (bt_ar_done) begin
            bt_arvalid_q <= 1'b0;
            bt_state_q   <= bt_walk_done_q ? ST_END : ST_CALC;
          end
        end
        ST_END, ST_JOB_END: begin
          if (bt_end_push) begin
            bt_state_q <= ST_IDLE;
          end
        end
        default: bt_state_q <= ST_IDLE;
      endcase
    end
  end

  // WALK AND BURST REGISTERS
  // These are qualified by the state and need no reset.
  always @(posedge clk) begin
    if (bt_walk_take) begin
      bt_walk_q <= seq_walk;
    end
    if (bt_start_push) begin
      bt_beat_q <= bt_first_beat;
      bt_addr_q <= bt_walk_base + {{(ADDR_W - BEAT_W - 5) {1'b0}}, bt_first_beat, 5'b00000};
    end
    if (bt_state_q == ST_CALC) begin
      bt_len_q <= bt_calc_len;
      bt_first_off_q <= (bt_beat_q == bt_first_beat) ? bt_walk_pfirst[2:0] : 3'd0;
    end
    if (bt_issue_go) begin
      bt_issued_q <= bt_issue_len;
      bt_walk_done_q <= bt_issue_walk_last;
      bt_araddr_q <= bt_addr_q;
      bt_arlen_q <= {{(AXI_LEN_W - LEN_W) {1'b0}}, bt_issue_len - 1'b1};
    end
    if (bt_ar_done) begin
      bt_beat_q <= bt_beat_q + {{(BEAT_W - LEN_W) {1'b0}}, bt_issued_q};
      bt_addr_q <= bt_addr_q + {{(ADDR_W - LEN_W - 5) {1'b0}}, bt_issued_q, 5'b00000};
    end
  end

  // STREAM COMMANDS
  always @* begin
    case (bt_state_q)
      ST_START: bt_plan_kind = KIND_START;
      ST_END: bt_plan_kind = KIND_END;
      ST_JOB_END: bt_plan_kind = KIND_JOB_END;
      default: bt_plan_kind = KIND_DATA;
    endcase
  end

  assign bt_plan_cmd_valid = bt_start_push || bt_issue_go || bt_end_push;
  assign bt_plan_tag = bt_walk_tag;
  assign bt_plan_beats = bt_issue_len[2:0] - 1'b1;
  assign bt_plan_first_off = bt_first_off_q;
  assign bt_plan_last_off = bt_issue_last_off;
  assign bt_plan_info_valid = bt_start_push;
  assign bt_plan_pfirst = bt_walk_pfirst;
  assign bt_plan_plast = bt_walk_plast;
  assign bt_plan_kfirst = bt_walk_q[W_KFIRST_LSB+:POS_W];
  assign bt_plan_klast = bt_walk_q[W_KLAST_LSB+:TOFF_W];
  assign bt_plan_ps = bt_walk_q[W_PS_LSB+:PS_W];
  assign bt_plan_stage_take = bt_issue_go ? {{(STAGE_W - LEN_W) {1'b0}}, bt_issue_len}
                                          : {STAGE_W{1'b0}};

endmodule
