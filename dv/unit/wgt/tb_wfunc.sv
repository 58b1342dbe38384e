module tb;

  logic clk = 1'b0;
  logic [33:0] x_q;
  logic [23:0] sig_w;
  logic [31:0] lns_y;
  logic [22:0] tail_frac;
  logic [5:0] tail_n;
  logic [15:0] tail_r;
  logic [22:0] tail2_frac;
  logic [6:0] tail2_n;
  logic [5:0] tail_q;
  int errors = 0;
  int checked = 0;

  always #5 clk = ~clk;

  hh_wfunc dut (
      .clk       (clk),
      .x         (x_q),
      .sig_w     (sig_w),
      .lns_y     (lns_y),
      .tail_frac (tail_frac),
      .tail_n    (tail_n),
      .tail_r    (tail_r),
      .tail2_frac(tail2_frac),
      .tail2_n   (tail2_n),
      .tail_q    (tail_q)
  );

  // One argument every cycle, and its results two cycles later.
  initial begin
    string vec_dir;
    string line;
    int fd;
    string kind_q[$];
    logic [31:0] want_a_q[$];
    logic [31:0] want_b_q[$];
    logic [31:0] want_c_q[$];
    logic [31:0] want_d_q[$];
    logic [33:0] x_hist_q[$];
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/arith/wfunc";
    fd = $fopen({vec_dir, "/wfunc.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/wfunc.txt", vec_dir);
    while ($fgets(
        line, fd
    )) begin
      string kind;
      logic [33:0] x;
      logic [31:0] a;
      logic [31:0] b;
      logic [31:0] c;
      logic [31:0] d;
      if ($sscanf(line, "%s %h %h %h %h %h", kind, x, a, b, c, d) != 6) begin
        $fatal(1, "unparsed line: %s", line);
      end
      kind_q.push_back(kind);
      want_a_q.push_back(a);
      want_b_q.push_back(b);
      want_c_q.push_back(c);
      want_d_q.push_back(d);
      x_hist_q.push_back(x);
    end
    for (int n = 0; n < x_hist_q.size() + 2; n++) begin
      @(negedge clk);
      if (n >= 2) begin
        logic [31:0] got_a;
        logic [31:0] got_b;
        logic [31:0] got_c;
        logic [31:0] got_d;
        if (kind_q[n-2] == "S") begin
          got_a = {8'd0, sig_w};
          got_b = lns_y;
          got_c = want_c_q[n-2];
          got_d = want_d_q[n-2];
        end else begin
          got_a = {1'b0, 8'd127 + {{2{tail_n[5]}}, tail_n}, tail_frac};
          got_b = {16'd0, tail_r};
          got_c = {1'b0, 8'd127 + {tail2_n[6], tail2_n}, tail2_frac};
          got_d = {26'd0, tail_q};
        end
        checked++;
        if (got_a !== want_a_q[n-2] || got_b !== want_b_q[n-2] || got_c !== want_c_q[n-2] ||
            got_d !== want_d_q[n-2]) begin
          errors++;
          if (errors < 10) begin
            $error("%s x %h: got %h %h %h %h, want %h %h %h %h", kind_q[n-2], x_hist_q[n-2], got_a,
                   got_b, got_c, got_d, want_a_q[n-2], want_b_q[n-2], want_c_q[n-2], want_d_q[n-2]);
          end
        end
      end
      if (n < x_hist_q.size()) x_q = x_hist_q[n];
    end
    $fclose(fd);
    $display("hh_wfunc: %0d arguments checked, %0d mismatches", checked, errors);
    if (errors != 0 || checked == 0) $error("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
