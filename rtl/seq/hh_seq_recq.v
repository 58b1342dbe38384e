// Pass-record queue with a read pointer per consumer.
module hh_seq_recq #(
    parameter WIDTH   = 8,
    parameter DEPTH   = 4,
    parameter READERS = 6
) (
    input                      clk,
    input                      rst_n,
    input                      in_valid,
    output                     in_ready,
    input  [        WIDTH-1:0] in_data,
    output [      READERS-1:0] out_valid,
    input  [      READERS-1:0] out_ready,
    output [READERS*WIDTH-1:0] out_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [PTR_W-1:0] LAST_PTR = DEPTH[PTR_W-1:0] - 1'b1;
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH[CNT_W-1:0];
  localparam [CNT_W-1:0] ZERO_COUNT = {CNT_W{1'b0}};

  // A slot is written only when no consumer still has it unread, which holds while
  // every consumer has fewer than DEPTH records waiting.
  reg [WIDTH-1:0] rq_mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] rq_wr_ptr_q;
  reg [READERS*PTR_W-1:0] rq_rd_ptr_q;
  reg [READERS*CNT_W-1:0] rq_count_q;
  reg [READERS-1:0] rq_room;

  wire rq_push = in_valid && in_ready;

  integer r;

  always @* begin
    for (r = 0; r < READERS; r = r + 1) begin
      rq_room[r] = (rq_count_q[r*CNT_W+:CNT_W] != FULL_COUNT);
    end
  end

  assign in_ready = &rq_room;

  // WRITE SIDE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_wr_ptr_q <= {PTR_W{1'b0}};
    end else if (rq_push) begin
      rq_wr_ptr_q <= (rq_wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : rq_wr_ptr_q + 1'b1;
    end
  end

  // Data flops are not reset because the counts guard every read.
  always @(posedge clk) begin
    if (rq_push) begin
      rq_mem_q[rq_wr_ptr_q] <= in_data;
    end
  end

  // READ SIDES
  genvar g;
  generate
    for (g = 0; g < READERS; g = g + 1) begin : g_reader
      wire [PTR_W-1:0] rq_rd_ptr = rq_rd_ptr_q[g*PTR_W+:PTR_W];
      wire [CNT_W-1:0] rq_count = rq_count_q[g*CNT_W+:CNT_W];
      wire rq_pop = out_valid[g] && out_ready[g];

      assign out_valid[g] = (rq_count != ZERO_COUNT);
      assign out_data[g*WIDTH+:WIDTH] = rq_mem_q[rq_rd_ptr];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rq_rd_ptr_q[g*PTR_W+:PTR_W] <= {PTR_W{1'b0}};
          rq_count_q[g*CNT_W+:CNT_W]  <= ZERO_COUNT;
        end else begin
          if (rq_pop) begin
            rq_rd_ptr_q[g*PTR_W+:PTR_W] <= (rq_rd_ptr == LAST_PTR) ? {PTR_W{1'b0}}
                                                                   : rq_rd_ptr + 1'b1;
          end
          if (rq_push && !rq_pop) begin
            rq_count_q[g*CNT_W+:CNT_W] <= rq_count + 1'b1;
          end else if (rq_pop && !rq_push) begin
            rq_count_q[g*CNT_W+:CNT_W] <= rq_count - 1'b1;
          end
        end
      end
    end
  endgenerate

endmodule
