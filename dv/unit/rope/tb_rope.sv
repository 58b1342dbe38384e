module tb;

  `include "hh_pipe.vh"

  localparam int DOT = 128;
  localparam int DEC_W = 18;
  localparam int KEY_W = 27;
  localparam int POS_W = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT PORTS
  logic cfg_we;
  logic cfg_bank;
  logic [1:0] cfg_mode;
  logic [1:0] cfg_dim;
  logic [1:0] cfg_hd;
  logic [POS_W-1:0] cfg_kfirst;
  logic cfg_tree;
  logic cfg_alibi;
  logic [POS_W-1:0] cfg_prefix;
  logic [6:0] cfg_tsize;
  logic f_we;
  logic f_bank;
  logic [4:0] f_beat;
  logic [255:0] f_data;
  logic map_we;
  logic map_bank;
  logic [3:0] map_beat;
  logic [255:0] map_data;
  logic k_valid;
  logic [1:0] k_kind;
  logic [1:0] k_tag;
  logic [POS_W-1:0] k_pos;
  logic k_chunk;
  logic k_last;
  logic [DOT*DEC_W-1:0] k_elem;
  logic [31:0] k_scale;
  logic k_nonfinite;
  logic out_valid;
  logic [1:0] out_kind;
  logic [1:0] out_tag;
  logic [POS_W-1:0] out_pos;
  logic [POS_W-1:0] out_position;
  logic out_chunk;
  logic out_last;
  logic [DOT*KEY_W-1:0] out_elem;
  logic [31:0] out_scale;
  logic out_nonfinite;

  hh_rope #(
      .DOT_WIDTH(DOT)
  ) dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .deq_rope_cfg_we    (cfg_we),
      .deq_rope_cfg_bank  (cfg_bank),
      .deq_rope_cfg_mode  (cfg_mode),
      .deq_rope_cfg_dim   (cfg_dim),
      .deq_rope_cfg_hd    (cfg_hd),
      .deq_rope_cfg_kfirst(cfg_kfirst),
      .deq_rope_cfg_tree  (cfg_tree),
      .deq_rope_cfg_alibi (cfg_alibi),
      .deq_rope_cfg_prefix(cfg_prefix),
      .deq_rope_cfg_tsize (cfg_tsize),
      .deq_rope_f_we      (f_we),
      .deq_rope_f_bank    (f_bank),
      .deq_rope_f_beat    (f_beat),
      .deq_rope_f_data    (f_data),
      .deq_rope_map_we    (map_we),
      .deq_rope_map_bank  (map_bank),
      .deq_rope_map_beat  (map_beat),
      .deq_rope_map_data  (map_data),
      .deq_k_valid        (k_valid),
      .deq_k_kind         (k_kind),
      .deq_k_tag          (k_tag),
      .deq_k_pos          (k_pos),
      .deq_k_chunk        (k_chunk),
      .deq_k_last         (k_last),
      .deq_k_elem         (k_elem),
      .deq_k_scale        (k_scale),
      .deq_k_nonfinite    (k_nonfinite),
      .rope_k_valid       (out_valid),
      .rope_k_kind        (out_kind),
      .rope_k_tag         (out_tag),
      .rope_k_pos         (out_pos),
      .rope_k_position    (out_position),
      .rope_k_chunk       (out_chunk),
      .rope_k_last        (out_last),
      .rope_k_elem        (out_elem),
      .rope_k_scale       (out_scale),
      .rope_k_nonfinite   (out_nonfinite)
  );

  // EXPECTED ITEMS
  typedef struct {
    longint due;
    logic [1:0] kind;
    logic [1:0] tag;
    logic [POS_W-1:0] pos;
    logic [POS_W-1:0] position;
    logic chunk;
    logic last;
    logic [31:0] scale;
    logic nonfinite;
    logic [DOT*KEY_W-1:0] elem;
    logic long_path;
  } item_t;

  item_t expect_q[$];
  longint cycle = 0;
  int errors = 0;
  int checked = 0;
  int checked_long = 0;
  int checked_data = 0;

  // VECTORS
  string line_q[$];
  longint line_cycle_q[$];

  initial begin
    string vec_dir;
    string line;
    int fd;
    if (!$value$plusargs("vec=%s", vec_dir)) vec_dir = "build/rope";
    fd = $fopen({vec_dir, "/rope.txt"}, "r");
    if (fd == 0) $fatal(1, "cannot open %s/rope.txt", vec_dir);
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
    f_we = 1'b0;
    map_we = 1'b0;
    k_valid = 1'b0;
    k_kind = 2'd0;
    k_tag = 2'd0;
    k_pos = '0;
    k_chunk = 1'b0;
    k_last = 1'b0;
    k_scale = '0;
    k_nonfinite = 1'b0;
  endtask

  task automatic apply(string line);
    string  tag;
    longint at;
    if ($sscanf(line, "%s %d", tag, at) != 2) $fatal(1, "unparsed line: %s", line);
    if (tag == "W") begin
      string op;
      int n;
      n = $sscanf(line, "W %d %s", at, op);
      if (op == "C") begin
        int bank, mode, dim, hd, kfirst, tree, alibi, prefix, tsize;
        if ($sscanf(
                line,
                "W %d C %d %d %d %d %d %d %d %d %d",
                at,
                bank,
                mode,
                dim,
                hd,
                kfirst,
                tree,
                alibi,
                prefix,
                tsize
            ) != 10)
          $fatal(1, "unparsed line: %s", line);
        cfg_we = 1'b1;
        cfg_bank = bank[0];
        cfg_mode = mode[1:0];
        cfg_dim = dim[1:0];
        cfg_hd = hd[1:0];
        cfg_kfirst = kfirst[POS_W-1:0];
        cfg_tree = tree[0];
        cfg_alibi = alibi[0];
        cfg_prefix = prefix[POS_W-1:0];
        cfg_tsize = tsize[6:0];
      end else if (op == "F") begin
        int bank, beat;
        logic [255:0] data;
        if ($sscanf(line, "W %d F %d %d %h", at, bank, beat, data) != 4)
          $fatal(1, "unparsed line: %s", line);
        f_we   = 1'b1;
        f_bank = bank[0];
        f_beat = beat[4:0];
        f_data = data;
      end else if (op == "M") begin
        int bank, beat;
        logic [255:0] data;
        if ($sscanf(line, "W %d M %d %d %h", at, bank, beat, data) != 4)
          $fatal(1, "unparsed line: %s", line);
        map_we   = 1'b1;
        map_bank = bank[0];
        map_beat = beat[3:0];
        map_data = data;
      end else begin
        $fatal(1, "unknown write: %s", line);
      end
    end else if (tag == "K") begin
      int long_path, kind, ktag, pos, position, chunk, last, nf;
      logic [31:0] scale;
      logic [DOT*DEC_W-1:0] elem_in;
      logic [DOT*KEY_W-1:0] elem_out;
      item_t item;
      if ($sscanf(
              line,
              "K %d %d %d %d %d %d %d %d %h %d %h %h",
              at,
              long_path,
              kind,
              ktag,
              pos,
              position,
              chunk,
              last,
              scale,
              nf,
              elem_in,
              elem_out
          ) != 12)
        $fatal(1, "unparsed line: %s", line);
      k_valid = 1'b1;
      k_kind = kind[1:0];
      k_tag = ktag[1:0];
      k_pos = pos[POS_W-1:0];
      k_chunk = chunk[0];
      k_last = last[0];
      k_scale = scale;
      k_nonfinite = nf[0];
      k_elem = elem_in;
      // An item driven just before a reset never leaves
      if (long_path >= 0) begin
        item.due = at + (long_path != 0 ? ROPE_LAT : 0);
        item.kind = kind[1:0];
        item.tag = ktag[1:0];
        item.pos = pos[POS_W-1:0];
        item.position = position[POS_W-1:0];
        item.chunk = chunk[0];
        item.last = last[0];
        item.scale = scale;
        item.nonfinite = nf[0];
        item.elem = elem_out;
        item.long_path = (long_path != 0);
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
  // Sampled before the edge that ends the cycle.
  always @(negedge clk) begin
    if (rst_n) begin
      if ($isunknown(out_valid)) begin
        $error("cycle %0d: output valid unknown", cycle);
        errors++;
      end
      if (out_valid) begin
        if (expect_q.size() == 0) begin
          $error("cycle %0d: unexpected item kind %0d", cycle, out_kind);
          errors++;
        end else begin
          item_t want;
          want = expect_q.pop_front();
          checked++;
          if (want.long_path) checked_long++;
          if (want.kind == 2'd0) checked_data++;
          if (want.due !== cycle || want.kind !== out_kind || want.tag !== out_tag ||
              want.pos !== out_pos || want.chunk !== out_chunk || want.last !== out_last ||
              want.scale !== out_scale || want.nonfinite !== out_nonfinite) begin
            $error("cycle %0d: item kind %0d due %0d: got kind %0d tag %0d pos %0d chunk %0d",
                   cycle, want.kind, want.due, out_kind, out_tag, out_pos, out_chunk);
            errors++;
          end else if (want.kind == 2'd0 && want.position !== out_position) begin
            $error("cycle %0d: pos %0d chunk %0d: position %0d, model %0d", cycle, out_pos,
                   out_chunk, out_position, want.position);
            errors++;
          end else if (want.kind == 2'd0 && want.elem !== out_elem) begin
            for (int e = 0; e < DOT; e++) begin
              if (want.elem[e*KEY_W+:KEY_W] !== out_elem[e*KEY_W+:KEY_W]) begin
                $error("cycle %0d: pos %0d chunk %0d element %0d: got %h, model %h", cycle,
                       out_pos, out_chunk, e, out_elem[e*KEY_W+:KEY_W], want.elem[e*KEY_W+:KEY_W]);
                errors++;
                break;
              end
            end
          end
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
    if (checked_long == 0 || checked_data == 0) begin
      $error("no rotated item was checked");
      errors++;
    end
    $display("checked %0d items, %0d on the long path, %0d key chunks", checked, checked_long,
             checked_data);
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS");
    $finish;
  end

endmodule
