// Carry-save tree of 3:2 compressors with one register cut.
module hh_score_csa #(
    parameter TERMS     = 129,
    parameter WIDTH     = 48,
    parameter REG_AFTER = 4
) (
    input                    clk,
    input  [TERMS*WIDTH-1:0] terms,
    output [      WIDTH-1:0] sum,
    output [      WIDTH-1:0] carry
);

  // TREE SHAPE
  function integer count_at;
    input integer n;
    input integer level;
    integer l;
    begin
      count_at = n;
      for (l = 0; l < level; l = l + 1) begin
        count_at = (count_at / 3) * 2 + (count_at % 3);
      end
    end
  endfunction

  function integer depth_of;
    input integer n;
    integer c;
    begin
      depth_of = 0;
      c = n;
      while (c > 2) begin
        c = (c / 3) * 2 + (c % 3);
        depth_of = depth_of + 1;
      end
    end
  endfunction

  localparam DEPTH = depth_of(TERMS);

  // LEVELS
  genvar l;
  genvar j;
  generate
    for (l = 0; l <= DEPTH; l = l + 1) begin : g_level
      localparam N = count_at(TERMS, l);
      wire [N*WIDTH-1:0] vec;

      if (l == 0) begin : g_in
        assign vec = terms;
      end else begin : g_reduce
        localparam NP = count_at(TERMS, l - 1);
        localparam GROUPS = NP / 3;
        wire [N*WIDTH-1:0] next;
        for (j = 0; j < GROUPS; j = j + 1) begin : g_fa
          wire [WIDTH-1:0] a = g_level[l-1].vec[(3*j)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] b = g_level[l-1].vec[(3*j+1)*WIDTH+:WIDTH];
          wire [WIDTH-1:0] c = g_level[l-1].vec[(3*j+2)*WIDTH+:WIDTH];
          // Drop the carry out of the top bit, because the sum is modulo 2^WIDTH.
          wire [WIDTH-2:0] majority = (a[WIDTH-2:0] & b[WIDTH-2:0]) |
              (a[WIDTH-2:0] & c[WIDTH-2:0]) | (b[WIDTH-2:0] & c[WIDTH-2:0]);
          assign next[(2*j)*WIDTH+:WIDTH]   = a ^ b ^ c;
          assign next[(2*j+1)*WIDTH+:WIDTH] = {majority, 1'b0};
        end
        if (NP % 3 != 0) begin : g_pass
          assign next[N*WIDTH-1:(2*GROUPS)*WIDTH] = g_level[l-1].vec[NP*WIDTH-1:(3*GROUPS)*WIDTH];
        end

        if (l == REG_AFTER) begin : g_cut
          reg [N*WIDTH-1:0] vec_q;
          always @(posedge clk) begin
            vec_q <= next;
          end
          assign vec = vec_q;
        end else begin : g_wire
          assign vec = next;
        end
      end
    end
  endgenerate

  assign sum   = g_level[DEPTH].vec[0+:WIDTH];
  assign carry = g_level[DEPTH].vec[WIDTH+:WIDTH];

endmodule
