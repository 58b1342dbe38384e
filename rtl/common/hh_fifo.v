// Synchronous FIFO in flops.
module hh_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input                        clk,
    input                        rst_n,
    input                        in_valid,
    output                       in_ready,
    input  [          WIDTH-1:0] in_data,
    output                       out_valid,
    input                        out_ready,
    output [          WIDTH-1:0] out_data,
    output [$clog2(DEPTH+1)-1:0] count
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam CNT_W = $clog2(DEPTH + 1);
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [PTR_W-1:0] LAST_PTR = LAST_INDEX[PTR_W-1:0];
  localparam [CNT_W-1:0] FULL_COUNT = DEPTH_WORD[CNT_W-1:0];

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [CNT_W-1:0] count_q;

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  assign in_ready  = (count_q != FULL_COUNT);
  assign out_valid = (count_q != {CNT_W{1'b0}});
  assign out_data  = mem_q[rd_ptr_q];
  assign count     = count_q;

  // POINTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {CNT_W{1'b0}};
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? {PTR_W{1'b0}} : rd_ptr_q + 1'b1;
      end
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: count_q <= count_q;
      endcase
    end
  end

  // STORAGE
  // Data flops are not reset because the count guards every read.
  always @(posedge clk) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data;
    end
  end

endmodule
