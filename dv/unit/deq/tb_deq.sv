module tb;

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_pipe.vh"

  localparam int DOT = 128;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic [1:0] dtype;
  logic [1:0] bfmt;
  logic narrow;
  logic [DOT*16-1:0] data;
  logic [63:0] bscale;
  logic [DOT*DEC_W-1:0] elem;
  logic nonfinite;

  hh_deq_chunk #(
      .DOT_WIDTH(DOT)
  ) dut (
      .clk      (clk),
      .dtype    (dtype),
      .bfmt     (bfmt),
      .narrow   (narrow),
      .data     (data),
      .bscale   (bscale),
      .elem     (elem),
      .nonfinite(nonfinite)
  );

  // hh_deq hands K and V chunks to this unit with the same latency.
  initial begin
    if (DEQ_K_LAT != DEQ_V_LAT) $fatal(1, "K and V latencies differ");
  end

  // EXPECTED CHUNKS
  typedef struct {
    longint due;
    int line;
    logic [1:0] dtype;
    logic [DOT*DEC_W-1:0] elem;
    logic nonfinite;
  } chunk_t;

  chunk_t expect_q[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int checked_flagged = 0;
  int checked_fp4 = 0;
  bit done = 0;

  always @(posedge clk) cycle <= cycle + 1;

  // CHECK
  // Sampled before the edge that ends the cycle.
  always @(negedge clk) begin
    if (expect_q.size() != 0 && expect_q[0].due == cycle) begin
      chunk_t want;
      want = expect_q.pop_front();
      checked++;
      if (want.nonfinite) checked_flagged++;
      if (want.dtype == DTYPE_FP4) checked_fp4++;
      if (nonfinite !== want.nonfinite) begin
        $error("line %0d: flag %b, expected %b", want.line, nonfinite, want.nonfinite);
        errors++;
      end
      for (int e = 0; e < DOT; e++) begin
        if (elem[e*DEC_W+:DEC_W] !== want.elem[e*DEC_W+:DEC_W]) begin
          $error(
              "line %0d element %0d: got sign %b mag %0d exp %0d, expected sign %b mag %0d exp %0d",
              want.line, e, elem[e*DEC_W+DEC_SIGN_BIT], elem[e*DEC_W+DEC_MAG_LSB+:DEC_MAG_W],
              $signed(elem[e*DEC_W+DEC_EXP_LSB+:DEC_EXP_W]), want.elem[e*DEC_W+DEC_SIGN_BIT],
              want.elem[e*DEC_W+DEC_MAG_LSB+:DEC_MAG_W],
              $signed(want.elem[e*DEC_W+DEC_EXP_LSB+:DEC_EXP_W]));
          errors++;
          break;
        end
      end
    end else if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
      $error("line %0d: chunk never checked", expect_q[0].line);
      errors++;
      void'(expect_q.pop_front());
    end
  end

  // STIMULUS
  // Between chunks the inputs hold random values, which no output may show.
  task automatic idle_inputs();
    dtype  = 2'($urandom);
    bfmt   = 2'($urandom);
    narrow = 1'($urandom);
    for (int w = 0; w < DOT * 16 / 32; w++) data[w*32+:32] = $urandom;
    bscale = {$urandom, $urandom};
  endtask

  initial begin
    string vec_dir;
    string line;
    int fd;
    int line_number;
    line_number = 0;
    if (!$value$plusargs("vec=%s", vec_dir)) $fatal(1, "no +vec given");
    fd = $fopen({vec_dir, "/deq.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/deq.txt", vec_dir);

    idle_inputs();
    repeat (2) @(posedge clk);
    while ($fgets(
        line, fd
    )) begin
      int gap, type_code, format, half;
      logic [DOT*16-1:0] chunk_data;
      logic [63:0] chunk_scales;
      logic [DOT*DEC_W-1:0] chunk_elem;
      int flag;
      chunk_t item;
      line_number++;
      if ($sscanf(
              line,
              "C %d %d %d %d %h %h %h %d",
              gap,
              type_code,
              format,
              half,
              chunk_data,
              chunk_scales,
              chunk_elem,
              flag
          ) != 8)
        $fatal(1, "unparsed line %0d: %s", line_number, line);
      repeat (gap) begin
        #1 idle_inputs();
        @(posedge clk);
      end
      #1;
      dtype = type_code[1:0];
      bfmt = format[1:0];
      narrow = half[0];
      data = chunk_data;
      bscale = chunk_scales;
      item.due = cycle + DEQ_K_LAT;
      item.line = line_number;
      item.dtype = type_code[1:0];
      item.elem = chunk_elem;
      item.nonfinite = flag[0];
      expect_q.push_back(item);
      @(posedge clk);
    end
    $fclose(fd);
    #1 idle_inputs();
    repeat (DEQ_K_LAT + 4) @(posedge clk);

    if (line_number == 0) begin
      $display("TB FAIL: empty vector file");
    end else if (errors != 0 || expect_q.size() != 0 || checked != line_number) begin
      $display("TB FAIL: %0d errors, %0d of %0d chunks checked", errors, checked, line_number);
    end else begin
      $display("TB PASS: %0d chunks (%0d FP4, %0d flagged)", checked, checked_fp4, checked_flagged);
    end
    $finish;
  end

endmodule
