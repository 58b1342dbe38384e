module tb;

  import "DPI-C" function int unsigned ref_fp32_mul(
    input int unsigned a,
    input int unsigned b
  );
  import "DPI-C" function int unsigned ref_fp32_add(
    input int unsigned a,
    input int unsigned b
  );

  localparam int LAT = 2;
  localparam int SPLIT_LAT = 3;  // PRODUCT_STAGES = 2 and STAGES = 3
  localparam int COUNT = 200000;

  logic clk = 1'b0;
  logic [31:0] a;
  logic [31:0] b;
  logic [31:0] mul_y;
  logic [31:0] mul_split_y;
  logic [31:0] add_y;
  logic [31:0] add_split_y;
  logic [31:0] mul_exp[$];
  logic [31:0] mul_split_exp[$];
  logic [31:0] add_exp[$];
  logic [31:0] add_split_exp[$];
  logic [31:0] a_hist[$];
  logic [31:0] b_hist[$];
  int errors = 0;
  int checked = 0;

  localparam int DIRECTED = 4;
  localparam logic [31:0] directed_a[DIRECTED] = '{
      32'h3CF0_0000,
      32'hBCF0_0000,
      32'h3C91_8E00,
      32'h3C91_8E00
  };
  localparam logic [31:0] directed_b[DIRECTED] = '{
      32'h0308_8888,
      32'h0308_8888,
      32'h0361_2000,
      32'h8361_2000
  };

  always #5 clk = ~clk;

  hh_fp32_mul u_mul (
      .clk(clk),
      .a  (a),
      .b  (b),
      .p  (mul_y)
  );

  hh_fp32_mul #(
      .PRODUCT_STAGES(2)
  ) u_mul_split (
      .clk(clk),
      .a  (a),
      .b  (b),
      .p  (mul_split_y)
  );

  hh_fp32_add u_add (
      .clk(clk),
      .a  (a),
      .b  (b),
      .s  (add_y)
  );

  hh_fp32_add #(
      .STAGES(3)
  ) u_add_split (
      .clk(clk),
      .a  (a),
      .b  (b),
      .s  (add_split_y)
  );

  // OPERANDS
  function automatic logic [31:0] pick(input logic [31:0] other);
    logic [31:0] value;
    int kind = $urandom_range(0, 15);
    value = $urandom();
    case (kind)
      0: value[30:23] = 8'd0;  // subnormal or zero
      1: value[30:23] = 8'hFF;  // infinity or NaN
      2: value[30:23] = $urandom_range(1, 3);
      3: value[30:23] = $urandom_range(250, 254);
      4: value = other ^ (32'h1 << $urandom_range(0, 3));  // near cancellation
      5: value = {~other[31], other[30:0]} ^ $urandom_range(0, 7);
      6: value = {$urandom_range(0, 1), other[30:23] - 8'($urandom_range(0, 30)), 23'($urandom())};
      7: value = {$urandom_range(0, 1), other[30:23] + 8'($urandom_range(0, 30)), 23'($urandom())};
      8: value = {other[31], other[30:23], 23'h7FFFFF};
      9: value = 32'h0000_0000;
      default: value[30:23] = $urandom_range(100, 154);
    endcase
    return value;
  endfunction

  // STIMULUS AND CHECK
  initial begin
    a = '0;
    b = '0;
    for (int n = 0; n < COUNT + SPLIT_LAT; n++) begin
      @(negedge clk);
      if (n >= SPLIT_LAT) begin
        automatic logic [31:0] want_split = mul_split_exp.pop_front();
        if (mul_split_y !== want_split) begin
          errors++;
          if (errors < 10) $error("split mul: got %h, want %h", mul_split_y, want_split);
        end
        want_split = add_split_exp.pop_front();
        if (add_split_y !== want_split) begin
          errors++;
          if (errors < 10) $error("split add: got %h, want %h", add_split_y, want_split);
        end
      end
      if (n >= LAT && n < COUNT + LAT) begin
        automatic logic [31:0] want_mul = mul_exp.pop_front();
        automatic logic [31:0] want_add = add_exp.pop_front();
        automatic logic [31:0] op_a = a_hist.pop_front();
        automatic logic [31:0] op_b = b_hist.pop_front();
        checked++;
        if (mul_y !== want_mul) begin
          errors++;
          if (errors < 10) $error("mul %h * %h: got %h, want %h", op_a, op_b, mul_y, want_mul);
        end
        if (add_y !== want_add) begin
          errors++;
          if (errors < 10) $error("add %h + %h: got %h, want %h", op_a, op_b, add_y, want_add);
        end
      end
      a = $urandom();
      a[30:23] = $urandom_range(60, 194);
      if ($urandom_range(0, 3) == 0) a = pick(32'h3F80_0000);
      b = pick(a);

      // Products just below 2^-126: (2^24 - 1) 2^-150 flushes to +0, while
      // (2^25 - 1) 2^-151 rounds up to 2^-126 and stays.
      if (n < DIRECTED) begin
        a = directed_a[n];
        b = directed_b[n];
      end
      mul_exp.push_back(ref_fp32_mul(a, b));
      mul_split_exp.push_back(mul_exp[$]);
      add_exp.push_back(ref_fp32_add(a, b));
      add_split_exp.push_back(add_exp[$]);
      a_hist.push_back(a);
      b_hist.push_back(b);
    end
    $display("fp32 mul/add: %0d operand pairs checked, %0d mismatches", checked, errors);
    if (errors != 0) $error("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
