module tb;

  localparam int NUM_ROWS = 8;
  localparam int DOT_WIDTH = 128;

  `include "hh_defs.vh"
  `include "hh_arith.vh"
  `include "hh_stream.vh"
  `include "hh_pipe.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic seq_wgt_rec_valid;
  logic wgt_rec_pop;
  logic [REC_W-1:0] seq_wgt_rec;
  logic score_valid;
  logic [KIND_W-1:0] score_kind;
  logic [TAG_W-1:0] score_tag;
  logic [NUM_ROWS*FP32_W-1:0] score_s;
  logic [NUM_ROWS-1:0] score_attend;
  logic [NUM_ROWS-1:0] score_qnonfinite;
  logic score_knonfinite;
  logic wgt_valid;
  logic [KIND_W-1:0] wgt_kind;
  logic [TAG_W-1:0] wgt_tag;
  logic [1:0] wgt_sub;
  logic [1:0] wgt_sub_b;
  logic [NUM_ROWS*OP_W-1:0] wgt_op;
  logic [NUM_ROWS-1:0] wgt_attend;
  logic [NUM_ROWS*FP32_W-1:0] wgt_w;
  logic [NUM_ROWS*FP32_W-1:0] wgt_omw;

  always #5 clk = ~clk;

  hh_wgt #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_wgt_rec_valid(seq_wgt_rec_valid),
      .wgt_rec_pop      (wgt_rec_pop),
      .seq_wgt_rec      (seq_wgt_rec),
      .score_valid      (score_valid),
      .score_kind       (score_kind),
      .score_tag        (score_tag),
      .score_s          (score_s),
      .score_attend     (score_attend),
      .score_qnonfinite (score_qnonfinite),
      .score_knonfinite (score_knonfinite),
      .wgt_valid        (wgt_valid),
      .wgt_kind         (wgt_kind),
      .wgt_tag          (wgt_tag),
      .wgt_sub          (wgt_sub),
      .wgt_sub_b        (wgt_sub_b),
      .wgt_op           (wgt_op),
      .wgt_attend       (wgt_attend),
      .wgt_w            (wgt_w),
      .wgt_omw          (wgt_omw)
  );

  // EXPECTED ITEMS
  typedef struct {
    int kind;
    int tag;
    int sub;
    int sub_b;
    bit merge;
    bit reset_mark;  // items up to here are dropped by a reset
    logic [NUM_ROWS-1:0] attend;
    logic [31:0] op[NUM_ROWS];
    logic [31:0] w[NUM_ROWS];
    logic [31:0] omw[NUM_ROWS];
  } item_t;

  item_t expected[$];
  longint unsigned in_cycle[$];
  longint unsigned cycle = 0;
  int errors = 0;
  int checked = 0;
  bit end_seen = 0;
  string pass_name = "";

  function automatic void load_expected(string path);
    int fd = $fopen(path, "r");
    string line;
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    )) begin
      item_t item;
      int merge;
      int count;
      logic [31:0] f[3*NUM_ROWS];
      count = $sscanf(
          line,
          "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h",
          item.kind,
          item.tag,
          item.sub,
          item.sub_b,
          merge,
          item.attend,
          f[0],
          f[1],
          f[2],
          f[3],
          f[4],
          f[5],
          f[6],
          f[7],
          f[8],
          f[9],
          f[10],
          f[11],
          f[12],
          f[13],
          f[14],
          f[15],
          f[16],
          f[17],
          f[18],
          f[19],
          f[20],
          f[21],
          f[22],
          f[23]
      );
      if (line.substr(0, 0) == "R") begin
        item.reset_mark = 1'b1;
        expected.push_back(item);
        continue;
      end
      item.reset_mark = 1'b0;
      if (count != 6 + 3 * NUM_ROWS) continue;
      item.merge = (merge != 0);
      for (int r = 0; r < NUM_ROWS; r++) begin
        item.op[r]  = f[r];
        item.w[r]   = f[NUM_ROWS+r];
        item.omw[r] = f[2*NUM_ROWS+r];
      end
      expected.push_back(item);
    end
    $fclose(fd);
  endfunction

  // MONITOR
  // The monitor reads the count of earlier rising edges, and the driver the
  // count before the edge that samples its item.
  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (rst_n && wgt_valid) begin
      if (expected.size() == 0) begin
        errors++;
        $error("unexpected item kind %0d at cycle %0d", wgt_kind, cycle);
      end else begin
        item_t want;
        bit bad;
        want = expected.pop_front();
        bad  = want.reset_mark;
        checked++;
        if (wgt_kind != want.kind || wgt_tag != want.tag) bad = 1;
        if (wgt_sub != want.sub || wgt_sub_b != want.sub_b || wgt_attend !== want.attend) bad = 1;
        for (int r = 0; r < NUM_ROWS; r++) begin
          if (wgt_op[r*OP_W+:OP_W] !== want.op[r][OP_W-1:0]) bad = 1;
          if (wgt_w[r*FP32_W+:FP32_W] !== want.w[r]) bad = 1;
          if (wgt_omw[r*FP32_W+:FP32_W] !== want.omw[r]) bad = 1;
        end
        if (!want.merge) begin
          longint unsigned start;
          start = in_cycle.pop_front();
          if (cycle - start != WGT_LAT) begin
            errors++;
            $error("%s: item %0d came %0d cycles after its score", pass_name, checked,
                   cycle - start);
          end
        end
        if (wgt_kind == KIND_END) end_seen = 1;
        if (bad) begin
          errors++;
          if (errors < 20) begin
            $error("%s: item %0d kind %0d sub %0d/%0d mismatch", pass_name, checked, wgt_kind,
                   wgt_sub, wgt_sub_b);
            for (int r = 0; r < NUM_ROWS; r++) begin
              $display("  row %0d: op %0d w %h omw %h att %b | want op %0d w %h omw %h att %b", r,
                       wgt_op[r*OP_W+:OP_W], wgt_w[r*FP32_W+:FP32_W], wgt_omw[r*FP32_W+:FP32_W],
                       wgt_attend[r], want.op[r], want.w[r], want.omw[r], want.attend[r]);
            end
          end
        end
      end
    end
  end

  // DRIVER
  // Inputs change at the falling edge, away from the rising edge that samples them.
  task automatic idle();
    @(negedge clk);
    score_valid = 1'b0;
    score_kind = KIND_DATA;
    score_knonfinite = 1'b0;
    score_attend = '0;
    score_s = {NUM_ROWS{$urandom()}};
  endtask

  bit skip_edge = 0;  // the next item goes out at the current falling edge

  task automatic drive(input logic [KIND_W-1:0] kind, input int tag);
    if (!skip_edge) @(negedge clk);
    skip_edge   = 0;
    score_valid = 1'b1;
    score_kind  = kind;
    score_tag   = tag[TAG_W-1:0];
    in_cycle.push_back(cycle);
  endtask

  // CYCLE WATCHDOG
  // A hung pass ends the run as a failure instead of running on.
  localparam int WATCHDOG_CYCLES = 500000;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $error("FAIL: watchdog after %0d cycles", WATCHDOG_CYCLES);
    $finish;
  end

  initial begin
    string vec_dir;
    string line;
    int fd;
    int seed_wait;
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/arith/wgt";
    load_expected({vec_dir, "/expect.txt"});
    fd = $fopen({vec_dir, "/stim.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open the stimulus in %s", vec_dir);

    seq_wgt_rec_valid = 1'b1;
    seq_wgt_rec = '0;
    score_valid = 1'b0;
    score_kind = KIND_DATA;
    score_tag = '0;
    score_s = '0;
    score_attend = '0;
    score_qnonfinite = '0;
    score_knonfinite = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) idle();

    while ($fgets(
        line, fd
    )) begin
      string code;
      void'($sscanf(line, "%s", code));
      if (code == "S") begin
        int tag;
        int hd;
        int qmask;
        string name;
        void'($sscanf(line, "S %h %h %h %s", tag, hd, qmask, name));
        pass_name = name;
        drive(KIND_START, tag);
        seq_wgt_rec = '0;
        seq_wgt_rec[R_HD_LSB+:HD_W] = hd[HD_W-1:0];
        score_qnonfinite = qmask[NUM_ROWS-1:0];
        score_s = '0;
      end else if (code == "K") begin
        int gap;
        int amask;
        int kflag;
        logic [31:0] s[NUM_ROWS];
        void'($sscanf(
            line,
            "K %h %h %h %h %h %h %h %h %h %h %h",
            gap,
            amask,
            kflag,
            s[0],
            s[1],
            s[2],
            s[3],
            s[4],
            s[5],
            s[6],
            s[7]
        ));
        repeat (gap) idle();
        drive(KIND_DATA, score_tag);
        score_attend = amask[NUM_ROWS-1:0];
        score_knonfinite = kflag[0];
        for (int r = 0; r < NUM_ROWS; r++) score_s[r*FP32_W+:FP32_W] = s[r];
      end else if (code == "E") begin
        int tag;
        void'($sscanf(line, "E %h", tag));
        end_seen = 0;
        @(negedge clk);
        score_valid = 1'b1;
        score_kind  = KIND_END;
        score_tag   = tag[TAG_W-1:0];
        idle();
        while (!end_seen) @(posedge clk);
        seed_wait = $urandom_range(0, 3);
        repeat (seed_wait) idle();
      end else if (code == "R") begin
        // Reset in the middle of a pass. Items already out were checked, the
        // rest of the pass is dropped, and a START follows in the first cycle.
        @(negedge clk);
        rst_n = 1'b0;
        score_valid = 1'b0;
        repeat (3) @(negedge clk);
        while (expected.size() != 0 && !expected[0].reset_mark) void'(expected.pop_front());
        if (expected.size() != 0) void'(expected.pop_front());
        in_cycle.delete();
        rst_n = 1'b1;
        skip_edge = 1;
      end else if (code == "J") begin
        int tag;
        void'($sscanf(line, "J %h", tag));
        drive(KIND_JOB_END, tag);
      end
    end
    $fclose(fd);
    repeat (40) idle();

    if (expected.size() != 0) begin
      errors++;
      $error("%0d expected items never came", expected.size());
    end
    $display("hh_wgt: %0d items checked, %0d errors", checked, errors);
    if (errors != 0 || checked == 0) $error("FAIL");
    else $display("PASS");
    $finish;
  end

endmodule
