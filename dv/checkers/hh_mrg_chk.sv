// Bound checker of hh_mrg: M-port bursts and handshakes, row slots and buffer, job-done order.
module hh_mrg_chk #(
    parameter NUM_ROWS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic [3:0] cmd_abort,
    input logic out_rd_valid,
    input logic mrg_rd_ready,
    input logic [1:0] out_rd_kind,
    input logic seq_mrg_rec_valid,
    input logic mrg_rec_pop,
    input logic mrg_m_arvalid,
    input logic mp_mrg_arready,
    input logic [47:0] mrg_m_araddr,
    input logic [7:0] mrg_m_arlen,
    input logic mp_mrg_rvalid,
    input logic mp_mrg_rlast,
    input logic mrg_m_awvalid,
    input logic mp_mrg_awready,
    input logic [47:0] mrg_m_awaddr,
    input logic [7:0] mrg_m_awlen,
    input logic mrg_m_wvalid,
    input logic mp_mrg_wready,
    input logic mrg_m_wlast,
    input logic mp_mrg_bvalid,
    input logic mrg_done_valid,
    input logic cmd_done_ready,
    input logic [1:0] mrg_done_tag,
    input logic mrg_done_nonfinite,
    input logic mrg_fault_valid,
    input logic [1:0] mrg_fault_tag,
    input logic [NUM_ROWS-1:0] slot_full_q,
    input logic in_slot_set,
    input logic join_slot_set,
    input logic [$clog2(NUM_ROWS)-1:0] out_rd_row,
    input logic [$clog2(NUM_ROWS)-1:0] join_slot_row,
    input logic wq_push,
    input logic wq_ready,
    input logic [3:0] wr_rd_bank,
    input logic [3:0] join_banks,
    input logic in_write,
    input logic [3:0] in_banks,
    input logic [5:0] in_addr,
    input logic [1023:0] in_data,
    input logic [5:0] join_addr,
    input logic [1023:0] join_data,
    input logic [5:0] wr_rd_addr,
    input logic [1023:0] buf_rdata,
    input logic wr_slot_free,
    input logic [$clog2(NUM_ROWS)-1:0] wr_slot_row
);

  localparam logic [1:0] KIND_START = 2'd1;
  localparam int BEAT_BYTES = 32;

  // HANDSHAKES
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_m_arvalid && !mp_mrg_arready |=> mrg_m_arvalid && $stable(
      mrg_m_araddr
  ) && $stable(
      mrg_m_arlen
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_m_awvalid && !mp_mrg_awready |=> mrg_m_awvalid && $stable(
      mrg_m_awaddr
  ) && $stable(
      mrg_m_awlen
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_m_wvalid && !mp_mrg_wready |=> mrg_m_wvalid && $stable(
      mrg_m_wlast
  ));
  a_done_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_done_valid && !cmd_done_ready |=> mrg_done_valid && $stable(
      mrg_done_tag
  ) && $stable(
      mrg_done_nonfinite
  ));

  // BURST RULES
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_m_arvalid |-> {1'b0, mrg_m_araddr[11:0]} + (13'(mrg_m_arlen) + 13'd1) * BEAT_BYTES
                        <= 13'd4096);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_m_awvalid |-> {1'b0, mrg_m_awaddr[11:0]} + (13'(mrg_m_awlen) + 13'd1) * BEAT_BYTES
                        <= 13'd4096);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_m_awvalid |-> mrg_m_awaddr[4:0] == 5'd0);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_m_arvalid |-> mrg_m_araddr[4:0] == 5'd0);

  // W beats follow the AW lengths in order, WLAST on the last beat of each burst.
  int unsigned aw_len_q  [$];
  int unsigned w_count;
  int unsigned b_pending;
  int unsigned r_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_len_q.delete();
      w_count   <= 0;
      b_pending <= 0;
      r_pending <= 0;
    end else begin
      if (mrg_m_awvalid && mp_mrg_awready) aw_len_q.push_back(mrg_m_awlen + 1);
      if (mrg_m_wvalid && mp_mrg_wready) begin
        if (aw_len_q.size() != 0) begin
          assert (mrg_m_wlast == (w_count + 1 == aw_len_q[0]))
          else $error("WLAST at beat %0d of a %0d-beat burst", w_count + 1, aw_len_q[0]);
          if (w_count + 1 == aw_len_q[0]) begin
            void'(aw_len_q.pop_front());
            w_count <= 0;
          end else begin
            w_count <= w_count + 1;
          end
        end
      end
      b_pending <= b_pending + (mrg_m_awvalid && mp_mrg_awready) - mp_mrg_bvalid;
      r_pending <= r_pending + (mrg_m_arvalid && mp_mrg_arready) - (mp_mrg_rvalid && mp_mrg_rlast);
    end
  end

  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      mp_mrg_bvalid |-> b_pending != 0 || (mrg_m_awvalid && mp_mrg_awready));
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mp_mrg_rvalid |-> r_pending != 0);

  // READ-OUT INTAKE
  a_record_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_rd_valid && mrg_rd_ready && out_rd_kind == KIND_START |->
      seq_mrg_rec_valid && mrg_rec_pop);
  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_ready);

  // ROW SLOTS AND BUFFER BANKS
  a_slot_free_in :
  assert property (@(posedge clk) disable iff (!rst_n) in_slot_set |-> !slot_full_q[out_rd_row]);
  a_slot_free_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      join_slot_set |-> !slot_full_q[join_slot_row]);
  a_one_slot_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(in_slot_set && join_slot_set));
  // The intake and the writer's reads never meet on a bank, so neither is lost.
  a_bank_in :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_write |-> (in_banks & wr_rd_bank) == 4'd0);
  a_bank_join :
  assert property (@(posedge clk) disable iff (!rst_n)
      (join_banks & wr_rd_bank) == 4'd0 && !(in_write && join_banks != 4'd0));

  // ROW BUFFER CONTENTS
  // A beat is written once while its slot is free, read at most once, and read back
  // as written. Freeing a slot forgets the beats that a skipped row left unread.
  localparam int BANKS = 4;
  localparam int BUF_DEPTH = 64;
  localparam int BEAT_W = 256;

  logic [BUF_DEPTH-1:0] written_q[BANKS];
  logic [BEAT_W-1:0] shadow_q[BANKS][BUF_DEPTH];
  logic [BEAT_W-1:0] expect_q[BANKS];
  logic [BANKS-1:0] read_pend_q;
  logic [BANKS-1:0] write_banks;
  logic [5:0] write_addr;
  logic [BANKS*BEAT_W-1:0] write_data;
  logic [BANKS-1:0] write_twice;
  logic [BANKS-1:0] read_unwritten;
  logic [BANKS-1:0] read_wrong;

  assign write_banks = (in_write ? in_banks : 4'd0) | join_banks;
  assign write_addr  = in_write ? in_addr : join_addr;
  assign write_data  = in_write ? in_data : join_data;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      write_twice[b]    = write_banks[b] && written_q[b][write_addr];
      read_unwritten[b] = wr_rd_bank[b] && !written_q[b][wr_rd_addr];
      read_wrong[b]     = read_pend_q[b] && (buf_rdata[b*BEAT_W+:BEAT_W] != expect_q[b]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < BANKS; b++) written_q[b] <= '0;
      read_pend_q <= '0;
    end else begin
      read_pend_q <= wr_rd_bank;
      for (int b = 0; b < BANKS; b++) begin
        if (wr_rd_bank[b]) begin
          written_q[b][wr_rd_addr] <= 1'b0;
          expect_q[b] <= shadow_q[b][wr_rd_addr];
        end
        if (wr_slot_free) begin
          for (int a = 0; a < BUF_DEPTH / NUM_ROWS; a++) begin
            written_q[b][{wr_slot_row, 3'(a)}] <= 1'b0;
          end
        end
        if (write_banks[b]) begin
          written_q[b][write_addr] <= 1'b1;
          shadow_q[b][write_addr]  <= write_data[b*BEAT_W+:BEAT_W];
        end
      end
    end
  end

  a_beat_written_once :
  assert property (@(posedge clk) disable iff (!rst_n) write_twice == 4'd0);
  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_unwritten == 4'd0);
  a_read_as_written :
  assert property (@(posedge clk) disable iff (!rst_n) read_wrong == 4'd0);

  // JOB DONE
  // A done waits for every write of its job, and a job has at most one fault report.
  logic [3:0] faulted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faulted_q <= '0;
    end else begin
      if (mrg_fault_valid) faulted_q[mrg_fault_tag] <= 1'b1;
      if (mrg_done_valid && cmd_done_ready) faulted_q[mrg_done_tag] <= 1'b0;
    end
  end

  a_one_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_fault_valid |-> !faulted_q[mrg_fault_tag]);
  a_no_fault_at_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_done_valid |-> !(mrg_fault_valid && mrg_fault_tag == mrg_done_tag));

endmodule

bind hh_mrg hh_mrg_chk #(.NUM_ROWS(NUM_ROWS)) u_chk (.*);
