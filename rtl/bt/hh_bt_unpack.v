// Block-table unpacker and pool check.
module hh_bt_unpack #(
    // Only sizes the pass-record fields of the stream include file.
    parameter NUM_ROWS = 8
) (
    clk,
    rst_n,
    cmd_abort,
    cmd_pool_pages,
    bt_cmd_valid,
    bt_cmd_pop,
    bt_cmd_kind,
    bt_cmd_tag,
    bt_cmd_beats,
    bt_cmd_first_off,
    bt_cmd_last_off,
    bt_info_valid,
    bt_info_pop,
    bt_info_pfirst,
    bt_info_plast,
    bt_info_kfirst,
    bt_info_klast,
    bt_info_ps,
    bt_stage_valid,
    bt_stage_pop,
    bt_stage_data,
    bt_stage_err,
    bt_outst_zero,
    bt_slot_ok,
    bt_unpack_take,
    bt_entry_valid,
    bt_entry,
    bt_entry_drop,
    bt_dead,
    bt_fault_valid,
    bt_fault_tag,
    bt_fault_code
);

  `include "hh_defs.vh"
  `include "hh_stream.vh"

  input clk;
  input rst_n;
  input [NUM_TAGS-1:0] cmd_abort;
  input [PAGE_W-1:0] cmd_pool_pages;
  input bt_cmd_valid;
  output bt_cmd_pop;
  input [KIND_W-1:0] bt_cmd_kind;
  input [TAG_W-1:0] bt_cmd_tag;
  input [2:0] bt_cmd_beats;
  input [2:0] bt_cmd_first_off;
  input [2:0] bt_cmd_last_off;
  input bt_info_valid;
  output bt_info_pop;
  input [PIDX_W-1:0] bt_info_pfirst;
  input [PIDX_W-1:0] bt_info_plast;
  input [POS_W-1:0] bt_info_kfirst;
  input [TOFF_W-1:0] bt_info_klast;
  input [PS_W-1:0] bt_info_ps;
  input bt_stage_valid;
  output bt_stage_pop;
  input [M_DATA_W-1:0] bt_stage_data;
  input bt_stage_err;
  input [NUM_TAGS-1:0] bt_outst_zero;
  input bt_slot_ok;  // a prefetch-buffer slot is free for the next item
  output bt_unpack_take;
  output bt_entry_valid;
  output [PAGE_ENTRY_W-1:0] bt_entry;
  output bt_entry_drop;
  output [NUM_TAGS-1:0] bt_dead;
  output bt_fault_valid;
  output [TAG_W-1:0] bt_fault_tag;
  output [CODE_W-1:0] bt_fault_code;

  localparam [2:0] OFF_LAST = 3'd7;

  // WALK IN PROGRESS
  reg [PIDX_W-1:0] bt_pfirst_q;
  reg [PIDX_W-1:0] bt_plast_q;
  reg [POS_W-1:0] bt_kfirst_q;
  reg [TOFF_W-1:0] bt_klast_q;
  reg [PS_W-1:0] bt_ps_q;
  reg [PIDX_W-1:0] bt_idx_q;  // page index of the next entry

  // BURST IN PROGRESS
  reg bt_fresh_q;  // next entry is the first of the command at the head
  reg [2:0] bt_beat_q;
  reg [2:0] bt_off_q;

  // SELECT STAGE
  // An item takes a buffer slot here and returns it at the check stage if dropped.
  // A dead or aborted job skips the rest of its beat in one cycle without a slot to
  // avoid holding up the next job.
  reg [NUM_TAGS-1:0] bt_dead_q;  // tag has met a bad entry or read error in this job
  wire bt_is_data = (bt_cmd_kind == KIND_DATA);
  wire bt_marker_go = bt_cmd_valid && !bt_is_data && bt_slot_ok
      && ((bt_cmd_kind != KIND_START) || bt_info_valid)
      && ((bt_cmd_kind != KIND_JOB_END) || bt_outst_zero[bt_cmd_tag]);
  wire bt_beat_here = bt_cmd_valid && bt_is_data && bt_stage_valid;
  wire bt_skip = bt_beat_here && (bt_dead_q[bt_cmd_tag] || cmd_abort[bt_cmd_tag]);
  wire bt_entry_go = bt_beat_here && !bt_skip && bt_slot_ok;
  wire [2:0] bt_cur_off = bt_fresh_q ? bt_cmd_first_off : bt_off_q;
  wire bt_last_beat = (bt_beat_q == bt_cmd_beats);
  wire [2:0] bt_end_off = bt_last_beat ? bt_cmd_last_off : OFF_LAST;
  wire bt_beat_done = bt_skip || (bt_entry_go && (bt_cur_off == bt_end_off));
  wire bt_burst_done = bt_beat_done && bt_last_beat;
  wire [PAGE_W-1:0] bt_sel_page = bt_stage_data[bt_cur_off*PAGE_W+:PAGE_W];

  assign bt_cmd_pop = bt_marker_go || bt_burst_done;
  assign bt_info_pop = bt_marker_go && (bt_cmd_kind == KIND_START);
  assign bt_stage_pop = bt_beat_done;
  assign bt_unpack_take = bt_marker_go || bt_entry_go;

  // Page key and token range
  reg [POS_W-1:0] bt_page_key;
  reg [5:0] bt_page_mask;

  always @* begin
    case (bt_ps_q)
      PS_16: begin
        bt_page_key  = {bt_idx_q, 4'd0};
        bt_page_mask = 6'd15;
      end
      PS_32: begin
        bt_page_key  = {bt_idx_q[PIDX_W-2:0], 5'd0};
        bt_page_mask = 6'd31;
      end
      default: begin
        bt_page_key  = {bt_idx_q[PIDX_W-3:0], 6'd0};
        bt_page_mask = 6'd63;
      end
    endcase
  end

  wire bt_at_first = (bt_idx_q == bt_pfirst_q);
  wire bt_at_last = (bt_idx_q == bt_plast_q);
  wire [POS_W-1:0] bt_sel_kpos = bt_at_first ? bt_kfirst_q : bt_page_key;
  wire [5:0] bt_sel_tfirst = bt_sel_kpos[5:0] & bt_page_mask;
  wire [5:0] bt_sel_tlast = bt_at_last ? (bt_klast_q & bt_page_mask) : bt_page_mask;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_fresh_q <= 1'b1;
      bt_beat_q  <= 3'd0;
      bt_off_q   <= 3'd0;
    end else if (bt_marker_go || bt_burst_done) begin
      bt_fresh_q <= 1'b1;
      bt_beat_q  <= 3'd0;
      bt_off_q   <= 3'd0;
    end else if (bt_beat_done) begin
      bt_fresh_q <= 1'b0;
      bt_beat_q  <= bt_beat_q + 1'b1;
      bt_off_q   <= 3'd0;
    end else if (bt_entry_go) begin
      bt_fresh_q <= 1'b0;
      bt_off_q   <= bt_cur_off + 1'b1;
    end
  end

  // Walk fields are loaded at every START before any entry reads them.
  always @(posedge clk) begin
    if (bt_info_pop) begin
      bt_pfirst_q <= bt_info_pfirst;
      bt_plast_q  <= bt_info_plast;
      bt_kfirst_q <= bt_info_kfirst;
      bt_klast_q  <= bt_info_klast;
      bt_ps_q     <= bt_info_ps;
      bt_idx_q    <= bt_info_pfirst;
    end else if (bt_skip) begin
      bt_idx_q <= bt_idx_q + {{(PIDX_W - 3) {1'b0}}, bt_end_off - bt_cur_off} + 1'b1;
    end else if (bt_entry_go) begin
      bt_idx_q <= bt_idx_q + 1'b1;
    end
  end

  // CHECK STAGE
  reg bt_valid_s1;
  reg [KIND_W-1:0] bt_kind_s1;
  reg [TAG_W-1:0] bt_tag_s1;
  reg [PAGE_W-1:0] bt_page_s1;
  reg [5:0] bt_tfirst_s1;
  reg [5:0] bt_tlast_s1;
  reg [POS_W-1:0] bt_kpos_s1;
  reg bt_err_s1;
  reg bt_fault_valid_q;
  reg [TAG_W-1:0] bt_fault_tag_q;
  reg [CODE_W-1:0] bt_fault_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_valid_s1 <= 1'b0;
    end else begin
      bt_valid_s1 <= bt_marker_go || bt_entry_go;
    end
  end

  always @(posedge clk) begin
    bt_kind_s1 <= bt_cmd_kind;
    bt_tag_s1 <= bt_cmd_tag;
    bt_page_s1 <= bt_is_data ? bt_sel_page : {PAGE_W{1'b0}};
    bt_tfirst_s1 <= bt_is_data ? bt_sel_tfirst : 6'd0;
    bt_tlast_s1 <= bt_is_data ? bt_sel_tlast : 6'd0;
    bt_kpos_s1 <= bt_is_data ? bt_sel_kpos : {POS_W{1'b0}};
    bt_err_s1 <= bt_stage_err;
  end

  wire bt_data_s1 = bt_valid_s1 && (bt_kind_s1 == KIND_DATA);
  wire bt_out_of_pool = (bt_page_s1 >= cmd_pool_pages);
  wire bt_bad = bt_data_s1 && (bt_out_of_pool || bt_err_s1);
  wire bt_fault = bt_bad && !bt_dead_q[bt_tag_s1];
  wire bt_drop = bt_data_s1 && (bt_bad || bt_dead_q[bt_tag_s1] || cmd_abort[bt_tag_s1]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bt_dead_q <= {NUM_TAGS{1'b0}};
      bt_fault_valid_q <= 1'b0;
      bt_fault_tag_q <= {TAG_W{1'b0}};
      bt_fault_code_q <= ERR_NONE;
    end else begin
      if (bt_fault) begin
        bt_dead_q[bt_tag_s1] <= 1'b1;
      end else if (bt_valid_s1 && (bt_kind_s1 == KIND_JOB_END)) begin
        bt_dead_q[bt_tag_s1] <= 1'b0;
      end
      bt_fault_valid_q <= bt_fault;
      if (bt_fault) begin
        bt_fault_tag_q  <= bt_tag_s1;
        bt_fault_code_q <= bt_err_s1 ? ERR_BT_READ : ERR_BT_OUT_OF_POOL;
      end
    end
  end

  assign bt_entry_valid = bt_valid_s1 && !bt_drop;
  assign bt_entry_drop = bt_drop;
  assign bt_entry[PG_KIND_LSB+:KIND_W] = bt_kind_s1;
  assign bt_entry[PG_TAG_LSB+:TAG_W] = bt_tag_s1;
  assign bt_entry[PG_PAGE_LSB+:PAGE_W] = bt_page_s1;
  assign bt_entry[PG_TFIRST_LSB+:TOFF_W] = bt_tfirst_s1;
  assign bt_entry[PG_TLAST_LSB+:TOFF_W] = bt_tlast_s1;
  assign bt_entry[PG_KPOS_LSB+:POS_W] = bt_kpos_s1;
  assign bt_dead = bt_dead_q;
  assign bt_fault_valid = bt_fault_valid_q;
  assign bt_fault_tag = bt_fault_tag_q;
  assign bt_fault_code = bt_fault_code_q;

endmodule
