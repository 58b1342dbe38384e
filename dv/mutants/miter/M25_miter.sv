module M25_miter (
    clk,
    rst_n,
    seq_out_rec_valid,
    seq_out_rec,
    deq_v_valid,
    deq_v_chunk,
    deq_v_elem,
    deq_v_scale,
    deq_v_nonfinite,
    wgt_valid,
    wgt_kind,
    wgt_tag,
    wgt_sub,
    wgt_sub_b,
    wgt_op,
    wgt_attend,
    wgt_w,
    wgt_omw,
    mrg_rd_ready
);

  localparam NUM_ROWS = 8;
  localparam DOT_WIDTH = 128;

  `include "hh_defs.vh"
  `include "hh_stream.vh"
  `include "hh_arith.vh"

  input clk;
  input rst_n;
  input seq_out_rec_valid;
  input [REC_W-1:0] seq_out_rec;
  input deq_v_valid;
  input deq_v_chunk;
  input [DOT_WIDTH*DEC_W-1:0] deq_v_elem;
  input [FP32_W-1:0] deq_v_scale;
  input deq_v_nonfinite;
  input wgt_valid;
  input [KIND_W-1:0] wgt_kind;
  input [TAG_W-1:0] wgt_tag;
  input [1:0] wgt_sub;
  input [1:0] wgt_sub_b;
  input [NUM_ROWS*OP_W-1:0] wgt_op;
  input [NUM_ROWS-1:0] wgt_attend;
  input [NUM_ROWS*FP32_W-1:0] wgt_w;
  input [NUM_ROWS*FP32_W-1:0] wgt_omw;
  input mrg_rd_ready;

  wire gold_valid;
  wire gate_valid;
  wire [SLICE_W-1:0] gold_slice;
  wire [SLICE_W-1:0] gate_slice;

  hh_out_gold u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_out_rec_valid(seq_out_rec_valid),
      .out_rec_pop      (),
      .seq_out_rec      (seq_out_rec),
      .deq_v_valid      (deq_v_valid),
      .deq_v_chunk      (deq_v_chunk),
      .deq_v_elem       (deq_v_elem),
      .deq_v_scale      (deq_v_scale),
      .deq_v_nonfinite  (deq_v_nonfinite),
      .wgt_valid        (wgt_valid),
      .wgt_kind         (wgt_kind),
      .wgt_tag          (wgt_tag),
      .wgt_sub          (wgt_sub),
      .wgt_sub_b        (wgt_sub_b),
      .wgt_op           (wgt_op),
      .wgt_attend       (wgt_attend),
      .wgt_w            (wgt_w),
      .wgt_omw          (wgt_omw),
      .out_rd_valid     (gold_valid),
      .mrg_rd_ready     (mrg_rd_ready),
      .out_rd_kind      (),
      .out_rd_tag       (),
      .out_rd_row       (),
      .out_rd_slice     (gold_slice),
      .out_rd_last      (),
      .out_rd_data      (),
      .out_rd_s         (),
      .out_rd_lnw       (),
      .out_rd_empty     (),
      .out_rd_poison    (),
      .out_release      ()
  );

  hh_out_gate u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_out_rec_valid(seq_out_rec_valid),
      .out_rec_pop      (),
      .seq_out_rec      (seq_out_rec),
      .deq_v_valid      (deq_v_valid),
      .deq_v_chunk      (deq_v_chunk),
      .deq_v_elem       (deq_v_elem),
      .deq_v_scale      (deq_v_scale),
      .deq_v_nonfinite  (deq_v_nonfinite),
      .wgt_valid        (wgt_valid),
      .wgt_kind         (wgt_kind),
      .wgt_tag          (wgt_tag),
      .wgt_sub          (wgt_sub),
      .wgt_sub_b        (wgt_sub_b),
      .wgt_op           (wgt_op),
      .wgt_attend       (wgt_attend),
      .wgt_w            (wgt_w),
      .wgt_omw          (wgt_omw),
      .out_rd_valid     (gate_valid),
      .mrg_rd_ready     (mrg_rd_ready),
      .out_rd_kind      (),
      .out_rd_tag       (),
      .out_rd_row       (),
      .out_rd_slice     (gate_slice),
      .out_rd_last      (),
      .out_rd_data      (),
      .out_rd_s         (),
      .out_rd_lnw       (),
      .out_rd_empty     (),
      .out_rd_poison    (),
      .out_release      ()
  );

  // RESET FIRST
  reg started_q = 1'b0;

  always @(posedge clk) started_q <= 1'b1;

  always @(*) if (!started_q) assume (!rst_n);

  // READ-OUT SLICE
  // hh_mrg reads the slice only with out_rd_valid, as every read-out field.
  always @(*) begin
    if (started_q) begin
      assert (gold_valid == gate_valid);
      if (gold_valid) assert (gold_slice == gate_slice);
    end
  end

endmodule
