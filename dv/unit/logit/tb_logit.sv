module tb;

  localparam int NUM_ROWS = 8;

  `include "hh_defs.vh"
  `include "hh_pipe.vh"

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic cfg_we;
  logic cfg_bank;
  logic cfg_softcap;
  logic cfg_alibi;
  logic cap_we;
  logic cap_bank;
  logic [FP32_W-1:0] cap;
  logic [NUM_ROWS-1:0] slope_we;
  logic slope_bank;
  logic [NUM_ROWS*FP32_W-1:0] slope;
  logic [NUM_ROWS-1:0] qpos_we;
  logic qpos_bank;
  logic [NUM_ROWS*POS_W-1:0] qpos;
  logic bank_free;
  logic in_valid;
  logic [KIND_W-1:0] in_kind;
  logic [TAG_W-1:0] in_tag;
  logic [NUM_ROWS*FP32_W-1:0] in_s;
  logic [NUM_ROWS-1:0] in_attend;
  logic [NUM_ROWS-1:0] in_qnonfinite;
  logic in_knonfinite;
  logic [POS_W-1:0] in_position;
  logic out_valid;
  logic [KIND_W-1:0] out_kind;
  logic [TAG_W-1:0] out_tag;
  logic [NUM_ROWS*FP32_W-1:0] out_s;
  logic [NUM_ROWS-1:0] out_attend;
  logic [NUM_ROWS-1:0] out_qnonfinite;
  logic out_knonfinite;

  hh_logit #(
      .NUM_ROWS(NUM_ROWS)
  ) dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .deq_logit_cfg_we     (cfg_we),
      .deq_logit_cfg_bank   (cfg_bank),
      .deq_logit_cfg_softcap(cfg_softcap),
      .deq_logit_cfg_alibi  (cfg_alibi),
      .deq_logit_cap_we     (cap_we),
      .deq_logit_cap_bank   (cap_bank),
      .deq_logit_cap        (cap),
      .deq_logit_slope_we   (slope_we),
      .deq_logit_slope_bank (slope_bank),
      .deq_logit_slope      (slope),
      .deq_logit_qpos_we    (qpos_we),
      .deq_logit_qpos_bank  (qpos_bank),
      .deq_logit_qpos       (qpos),
      .logit_bank_free      (bank_free),
      .score_valid          (in_valid),
      .score_kind           (in_kind),
      .score_tag            (in_tag),
      .score_s              (in_s),
      .score_attend         (in_attend),
      .score_qnonfinite     (in_qnonfinite),
      .score_knonfinite     (in_knonfinite),
      .score_position       (in_position),
      .logit_valid          (out_valid),
      .logit_kind           (out_kind),
      .logit_tag            (out_tag),
      .logit_s              (out_s),
      .logit_attend         (out_attend),
      .logit_qnonfinite     (out_qnonfinite),
      .logit_knonfinite     (out_knonfinite)
  );

  // EXPECTED ITEMS
  typedef struct {
    longint due;
    logic long_path;
    logic [KIND_W-1:0] kind;
    logic [TAG_W-1:0] tag;
    logic [NUM_ROWS-1:0] attend;
    logic knonfinite;
    logic [POS_W-1:0] position;
    logic [NUM_ROWS*FP32_W-1:0] s_in;
    logic [NUM_ROWS*FP32_W-1:0] s;
    logic [NUM_ROWS-1:0] qnonfinite;
  } item_t;

  item_t expect_q[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int checked_long = 0;
  int checked_scores = 0;
  int pulses = 0;

  // VECTORS
  string line_q[$];
  longint line_cycle_q[$];

  initial begin
    string vec_dir;
    string line;
    int fd;
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/logit";
    fd = $fopen({vec_dir, "/logit.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/logit.txt", vec_dir);
    while ($fgets(
        line, fd
    )) begin
      string  tag;
      longint at;
      if ($sscanf(line, "%s %d", tag, at) != 2) $fatal(1, "unparsed line: %s", line);
      line_q.push_back(line);
      line_cycle_q.push_back(at);
    end
    $fclose(fd);
    if (line_q.size() == 0) $fatal(1, "empty vector file");
  end

  task automatic idle_inputs();
    cfg_we = 1'b0;
    cap_we = 1'b0;
    slope_we = '0;
    qpos_we = '0;
    cfg_bank = 1'b0;
    cfg_softcap = 1'b0;
    cfg_alibi = 1'b0;
    cap_bank = 1'b0;
    slope_bank = 1'b0;
    qpos_bank = 1'b0;
    in_valid = 1'b0;
    in_kind = KIND_DATA;
    in_tag = '0;
    in_attend = '0;
    in_qnonfinite = '0;
    in_knonfinite = 1'b0;
    in_position = '0;
  endtask

  task automatic apply(string line);
    string  tag;
    longint at;
    if ($sscanf(line, "%s %d", tag, at) != 2) $fatal(1, "unparsed line: %s", line);
    if (tag == "W") begin
      string port;
      int bank;
      void'($sscanf(line, "W %d %s", at, port));
      if (port == "C") begin
        int softcap, alibi;
        if ($sscanf(line, "W %d C %d %d %d", at, bank, softcap, alibi) != 4)
          $fatal(1, "unparsed line: %s", line);
        cfg_we = 1'b1;
        cfg_bank = bank[0];
        cfg_softcap = softcap[0];
        cfg_alibi = alibi[0];
      end else if (port == "A") begin
        logic [FP32_W-1:0] value;
        if ($sscanf(line, "W %d A %d %h", at, bank, value) != 3)
          $fatal(1, "unparsed line: %s", line);
        cap_we = 1'b1;
        cap_bank = bank[0];
        cap = value;
      end else if (port == "S") begin
        int mask;
        logic [NUM_ROWS*FP32_W-1:0] value;
        if ($sscanf(line, "W %d S %d %h %h", at, bank, mask, value) != 4)
          $fatal(1, "unparsed line: %s", line);
        slope_we = mask[NUM_ROWS-1:0];
        slope_bank = bank[0];
        slope = value;
      end else if (port == "Q") begin
        int mask;
        logic [NUM_ROWS*POS_W-1:0] value;
        if ($sscanf(line, "W %d Q %d %h %h", at, bank, mask, value) != 4)
          $fatal(1, "unparsed line: %s", line);
        qpos_we = mask[NUM_ROWS-1:0];
        qpos_bank = bank[0];
        qpos = value;
      end else begin
        $fatal(1, "unknown write: %s", line);
      end
    end else if (tag == "K") begin
      int long_path, kind, ktag, attend, qnf, knf, position, qnf_out;
      logic [NUM_ROWS*FP32_W-1:0] s_in;
      logic [NUM_ROWS*FP32_W-1:0] s_out;
      item_t item;
      if ($sscanf(
              line,
              "K %d %d %d %d %h %h %d %d %h %h %h",
              at,
              long_path,
              kind,
              ktag,
              attend,
              qnf,
              knf,
              position,
              s_in,
              s_out,
              qnf_out
          ) != 11)
        $fatal(1, "unparsed line: %s", line);
      in_valid = 1'b1;
      in_kind = kind[KIND_W-1:0];
      in_tag = ktag[TAG_W-1:0];
      in_attend = attend[NUM_ROWS-1:0];
      in_qnonfinite = qnf[NUM_ROWS-1:0];
      in_knonfinite = knf[0];
      in_position = position[POS_W-1:0];
      in_s = s_in;
      // An item driven just before a reset never leaves
      if (long_path >= 0) begin
        item.due = at + (long_path != 0 ? LOGIT_LAT : 0);
        item.long_path = (long_path != 0);
        item.kind = kind[KIND_W-1:0];
        item.tag = ktag[TAG_W-1:0];
        item.attend = attend[NUM_ROWS-1:0];
        item.knonfinite = knf[0];
        item.position = position[POS_W-1:0];
        item.s_in = s_in;
        item.s = s_out;
        item.qnonfinite = qnf_out[NUM_ROWS-1:0];
        expect_q.push_back(item);
      end
    end else if (tag == "R") begin
      int length;
      if ($sscanf(line, "R %d %d", at, length) != 2) $fatal(1, "unparsed line: %s", line);
      rst_n = 1'b0;
      repeat (length) @(posedge clk);
      #1;
      rst_n = 1'b1;
      cycle = cycle + length;
    end else begin
      $fatal(1, "unknown line: %s", line);
    end
  endtask

  // CHECK
  // Sampled before the edge that ends the cycle. Markers of a logit pass carry their kind,
  // tag and query flags; every field of a key, and of any item on the short path, is
  // compared.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(out_valid) || $isunknown(bank_free)) begin
        $error("cycle %0d: output valid or bank free unknown", cycle);
        errors++;
      end
      if (bank_free) pulses++;
      if (bank_free !== (out_valid && out_kind == KIND_END)) begin
        $error("cycle %0d: logit_bank_free %0b with item valid %0b kind %0d", cycle, bank_free,
               out_valid, out_kind);
        errors++;
      end
      if (out_valid) begin
        if (expect_q.size() == 0) begin
          $error("cycle %0d: unexpected item kind %0d", cycle, out_kind);
          errors++;
        end else begin
          item_t want;
          logic  full;
          want = expect_q.pop_front();
          checked++;
          if (want.long_path) checked_long++;
          full = !want.long_path || want.kind == KIND_DATA;
          if (want.due !== cycle || want.kind !== out_kind || want.tag !== out_tag ||
              want.qnonfinite !== out_qnonfinite ||
              (full && (want.attend !== out_attend || want.knonfinite !== out_knonfinite))) begin
            $error("cycle %0d: kind %0d due %0d: got kind %0d tag %0d flags %02h attend %02h",
                   cycle, want.kind, want.due, out_kind, out_tag, out_qnonfinite, out_attend);
            $error("cycle %0d: model tag %0d flags %02h attend %02h, key flag %0b against %0b",
                   cycle, want.tag, want.qnonfinite, want.attend, out_knonfinite, want.knonfinite);
            errors++;
          end else if (full && want.s !== out_s) begin
            for (int r = 0; r < NUM_ROWS; r++) begin
              if (want.s[r*FP32_W+:FP32_W] !== out_s[r*FP32_W+:FP32_W]) begin
                $error("cycle %0d: kind %0d position %0d row %0d: u %h gives %h, model %h", cycle,
                       want.kind, want.position, r, want.s_in[r*FP32_W+:FP32_W],
                       out_s[r*FP32_W+:FP32_W], want.s[r*FP32_W+:FP32_W]);
                errors++;
                break;
              end
            end
          end
          if (want.long_path && want.kind == KIND_DATA) checked_scores++;
        end
      end
      if (expect_q.size() != 0 && expect_q[0].due < cycle) begin
        $error("cycle %0d: item due at %0d did not leave", cycle, expect_q[0].due);
        errors++;
        void'(expect_q.pop_front());
      end
    end
    if (errors > 20) $fatal(1, "too many errors");
  end

  // DRIVE
  initial begin
    int next;
    idle_inputs();
    cap   = '0;
    slope = '0;
    qpos  = '0;
    in_s  = '0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    next  = 0;
    cycle = 0;
    while (next < line_q.size()) begin
      idle_inputs();
      while (next < line_q.size() && line_cycle_q[next] == cycle) begin
        apply(line_q[next]);
        next++;
      end
      if (next < line_q.size() && line_cycle_q[next] < cycle)
        $fatal(1, "vector line %0d is out of order", next);
      @(posedge clk);
      #1;
      cycle++;
    end
    idle_inputs();
    repeat (40) begin
      @(posedge clk);
      #1;
      cycle++;
    end
    if (expect_q.size() != 0) begin
      $error("%0d expected items never left", expect_q.size());
      errors++;
    end
    if (checked_long == 0 || checked_scores == 0 || pulses == 0) begin
      $error("no logit pass was checked");
      errors++;
    end
    $display("checked %0d items, %0d on the long path, %0d capped or biased keys, %0d bank pulses",
             checked, checked_long, checked_scores, pulses);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
