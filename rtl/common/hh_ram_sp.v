// One-port RAM in flops up to 4,096 bits and in fakeram7_64x256 tiles above.
module hh_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 256
) (
    input                      clk,
    input                      ce,
    input                      we,
    input  [$clog2(DEPTH)-1:0] addr,
    input  [        WIDTH-1:0] wdata,
    output [        WIDTH-1:0] rdata
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_MAX_BITS = 4096;
  localparam USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // TILE GEOMETRY
  localparam TILE_WORDS = 64;
  localparam TILE_BITS = 256;
  localparam TILE_ADDR_W = 6;
  localparam TILE_COLS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam TILE_ROWS = (DEPTH + TILE_WORDS - 1) / TILE_WORDS;
  localparam ROW_SEL_W = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
  localparam PAD_W = TILE_COLS * TILE_BITS;

  generate
    if (!USE_MACRO) begin : g_flops
      reg [WIDTH-1:0] mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_q;

      always @(posedge clk) begin
        if (ce) begin
          if (we) begin
            mem_q[addr] <= wdata;
          end else begin
            rdata_q <= mem_q[addr];
          end
        end
      end

      assign rdata = rdata_q;
    end else begin : g_macro
      wire [PAD_W-1:0] wdata_pad;
      wire [TILE_ROWS*PAD_W-1:0] rdata_rows;
      wire [TILE_ADDR_W-1:0] tile_addr;
      wire [ROW_SEL_W-1:0] row_sel;

      if (PAD_W > WIDTH) begin : g_pad
        assign wdata_pad = {{(PAD_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_nopad
        assign wdata_pad = wdata;
      end

      if (ADDR_W > TILE_ADDR_W) begin : g_deep
        assign tile_addr = addr[TILE_ADDR_W-1:0];
        assign row_sel   = addr[ADDR_W-1:TILE_ADDR_W];
      end else begin : g_shallow
        assign tile_addr = {{(TILE_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row_sel   = {ROW_SEL_W{1'b0}};
      end

      genvar row;
      genvar col;
      for (row = 0; row < TILE_ROWS; row = row + 1) begin : g_row
        wire row_ce = ce && (row_sel == row);
        for (col = 0; col < TILE_COLS; col = col + 1) begin : g_col
          fakeram7_64x256 u_tile (
              .clk    (clk),
              .ce_in  (row_ce),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (wdata_pad[col*TILE_BITS+:TILE_BITS]),
              .rd_out (rdata_rows[row*PAD_W+col*TILE_BITS+:TILE_BITS])
          );
        end
      end

      if (TILE_ROWS == 1) begin : g_one_row
        assign rdata = rdata_rows[WIDTH-1:0];
      end else begin : g_rows
        reg [ROW_SEL_W-1:0] row_sel_q;
        reg [WIDTH-1:0] rdata_sel;
        integer i;

        // Register the row select so that read data lags the address like the macro.
        always @(posedge clk) begin
          if (ce && !we) begin
            row_sel_q <= row_sel;
          end
        end

        always @(*) begin
          rdata_sel = {WIDTH{1'b0}};
          for (i = 0; i < TILE_ROWS; i = i + 1) begin
            if (row_sel_q == i[ROW_SEL_W-1:0]) begin
              rdata_sel = rdata_rows[i*PAD_W+:WIDTH];
            end
          end
        end
        assign rdata = rdata_sel;
      end
    end
  endgenerate

endmodule
