module tb;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic step_start = 1'b0;
  logic [31:0] a_s;
  logic [31:0] a_lnw;
  logic [31:0] b_s;
  logic [31:0] b_lnw;
  logic step_done;
  logic res_copy;
  logic res_hold;
  logic [31:0] res_lnw;
  logic [31:0] res_w;
  logic [31:0] res_omw;
  int errors = 0;
  int checked = 0;

  always #5 clk = ~clk;

  hh_mrg_step dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .step_start(step_start),
      .a_s       (a_s),
      .a_lnw     (a_lnw),
      .b_s       (b_s),
      .b_lnw     (b_lnw),
      .step_done (step_done),
      .res_copy  (res_copy),
      .res_hold  (res_hold),
      .res_lnw   (res_lnw),
      .res_w     (res_w),
      .res_omw   (res_omw)
  );

  // ONE STEP AT A TIME, AS THE JOIN ISSUES THEM
  // A step line holds a_s, a_lnw, b_s, b_lnw, then the case (0 merge, 1 copy,
  // 2 hold) and, for a merge, ln w, w and 1 - w.
  initial begin
    string vec_dir;
    string line;
    int fd;
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/arith/mrg_step";
    fd = $fopen({vec_dir, "/mrg_step.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/mrg_step.txt", vec_dir);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    while ($fgets(
        line, fd
    )) begin
      logic [31:0] want_case;
      logic [31:0] want_lnw;
      logic [31:0] want_w;
      logic [31:0] want_omw;
      int cycles;
      if ($sscanf(
              line,
              "%h %h %h %h %h %h %h %h",
              a_s,
              a_lnw,
              b_s,
              b_lnw,
              want_case,
              want_lnw,
              want_w,
              want_omw
          ) != 8) begin
        $fatal(1, "unparsed line: %s", line);
      end
      @(negedge clk);
      step_start = 1'b1;
      @(negedge clk);
      step_start = 1'b0;
      a_s = 'x;
      a_lnw = 'x;
      b_s = 'x;
      b_lnw = 'x;
      cycles = 1;
      while (!step_done) begin
        @(negedge clk);
        cycles++;
        if (cycles > 20) $fatal(1, "no step_done for %s", line);
      end
      checked++;
      if (res_copy !== (want_case == 1) || res_hold !== (want_case == 2) ||
          (want_case == 0 && (res_lnw !== want_lnw || res_w !== want_w || res_omw !== want_omw)))
          begin
        errors++;
        if (errors < 10) begin
          $error("step %s: got copy %b hold %b lnw %h w %h omw %h", line, res_copy, res_hold,
                 res_lnw, res_w, res_omw);
        end
      end
    end
    $fclose(fd);
    $display("hh_mrg_step: %0d steps checked, %0d mismatches", checked, errors);
    if (errors != 0 || checked == 0) $error("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
