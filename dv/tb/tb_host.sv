// Host model: AXI4-Lite manager that runs the case script and checks the results.

module tb_host (
    clk,
    eng_rst_n,
    axl_awvalid,
    axl_awready,
    axl_awaddr,
    axl_wvalid,
    axl_wready,
    axl_wdata,
    axl_wstrb,
    axl_bvalid,
    axl_bready,
    axl_bresp,
    axl_arvalid,
    axl_arready,
    axl_araddr,
    axl_rvalid,
    axl_rready,
    axl_rdata,
    axl_rresp,
    irq
);

  import tb_pkg::*;

  `include "hh_defs.vh"
  `include "hh_desc.vh"
  `include "hh_regs.vh"

  input clk;
  output logic eng_rst_n;
  output logic axl_awvalid;
  input axl_awready;
  output logic [AXL_ADDR_W-1:0] axl_awaddr;
  output logic axl_wvalid;
  input axl_wready;
  output logic [AXL_DATA_W-1:0] axl_wdata;
  output logic [AXL_DATA_W/8-1:0] axl_wstrb;
  input axl_bvalid;
  output logic axl_bready;
  input [1:0] axl_bresp;
  output logic axl_arvalid;
  input axl_arready;
  output logic [AXL_ADDR_W-1:0] axl_araddr;
  input axl_rvalid;
  output logic axl_rready;
  input [AXL_DATA_W-1:0] axl_rdata;
  input [1:0] axl_rresp;
  input irq;

  localparam realtime CLOCK_PERIOD = 3.0ns;
  localparam int RESET_CYCLES = 8;
  localparam int POLL_GAP = 16;  // cycles between CRING_PROD polls
  localparam int HOST_STREAM = 8;
  localparam string PORT_NAMES[NUM_PORTS] = '{"k", "v", "m_read", "m_write"};

  // CASE FILES
  string case_dir;
  string script[$];
  logic [255:0] expect_cmpl_data[$];
  logic [31:0] expect_cmpl_mask[$];

  // HOST STATE
  logic [15:0] dring_head;
  logic [15:0] prod_seen;  // last CRING_PROD read
  logic [15:0] cmpl_index;  // ring index of the next entry to check
  int unsigned cmpl_total;  // entries seen since the start, over resets
  int unsigned cmpl_checked;
  longint unsigned dring_base;
  int unsigned dring_log2;
  int unsigned key_bytes;  // of the submitted jobs that read keys
  bit mixed_keys;  // those jobs differ in key size
  bit verbose;
  int unsigned pinned_outcomes[int unsigned];  // memory group to the alternative it must match
  bit overlap_reads;
  bit overlap_lag;  // the read of an overlapped write starts 0 to 3 cycles after it
  int unsigned overlap_same;  // overlapped reads taken in the cycle of their write
  int unsigned overlap_next;  // and in the cycle after it
  bit no_skew;  // AW and W of the next writes go out together
  logic [1:0] last_write_resp;  // response of the last register write
  longint unsigned release_cycle;  // cycle in which the last engine reset was released

  initial begin
    verbose = $test$plusargs("verbose");
    overlap_reads = $test$plusargs("overlap_reads");
    overlap_lag = $test$plusargs("overlap_lag");
    no_skew = 1'b0;
    last_write_resp = '0;
    release_cycle = 0;
    overlap_same = 0;
    overlap_next = 0;
    dring_head = '0;
    prod_seen = '0;
    cmpl_index = '0;
    cmpl_total = 0;
    cmpl_checked = 0;
    dring_base = 0;
    dring_log2 = 0;
    key_bytes = 0;
    mixed_keys = 1'b0;
    eng_rst_n = 1'b1;
    axl_awvalid = 1'b0;
    axl_awaddr = '0;
    axl_wvalid = 1'b0;
    axl_wdata = '0;
    axl_wstrb = '0;
    axl_bready = 1'b0;
    axl_arvalid = 1'b0;
    axl_araddr = '0;
    axl_rready = 1'b0;
  end

  // FAILURE AND RESULTS
  task automatic print_results();
    longint span;
    real keys;
    $display("RESULT total_cycles=%0d", cycle);
    $display("RESULT k_bursts=%0d", k_bursts);
    $display("RESULT v_bursts=%0d", v_bursts);
    $display("RESULT k_beats=%0d", k_beats);
    $display("RESULT v_beats=%0d", v_beats);
    $display("RESULT k_rready_low=%0d", k_rready_low);
    $display("RESULT v_rready_low=%0d", v_rready_low);
    $display("RESULT stale_responses=%0d", stale_responses);
    if ($test$plusargs("max_recovery=")) $display("RESULT recovery_cycles=%0d", recovery_cycles);
    $display("RESULT abort_jobs=%0d", abort_jobs);
    $display("RESULT abort_read_lag=%0d", abort_read_lag);
    $display("RESULT table_error_jobs=%0d", table_error_jobs);
    $display("RESULT table_barred_entries=%0d", table_barred_entries);
    $display("RESULT table_checked_beats=%0d", table_checked_beats);
    if (hold_cycles != 0) $display("RESULT held_stale=%0d", held_stale);
    if (mix_lo.size() > 0) $display("RESULT mixed_reads=%0d", mixed_reads);
    if (overlap_reads) begin
      $display("RESULT overlap_same_cycle=%0d", overlap_same);
      $display("RESULT overlap_next_cycle=%0d", overlap_next);
    end
    foreach (PORT_NAMES[p]) begin
      $display("RESULT %s_stale=%0d", PORT_NAMES[p], port_stale[p]);
      $display("RESULT %s_first_cycle=%0d", PORT_NAMES[p], first_cycle_responses[p]);
      if (p < NUM_PORTS - 1) begin
        $display("RESULT %s_first_beat_errors=%0d", PORT_NAMES[p], first_beat_errors[p]);
        $display("RESULT %s_last_beat_errors=%0d", PORT_NAMES[p], last_beat_errors[p]);
        $display("RESULT %s_stall_open=%0d", PORT_NAMES[p], stall_open[p]);
        $display("RESULT %s_id_switches=%0d", PORT_NAMES[p], id_switches[p]);
      end
    end
    if (first_kv_cycle >= 0 && last_cmpl_cycle > first_kv_cycle) begin
      span = last_cmpl_cycle - first_kv_cycle;
      $display("RESULT first_kv_cycle=%0d", first_kv_cycle);
      $display("RESULT kv_cycles=%0d", span);
      if (key_bytes > 0 && !mixed_keys) begin
        keys = real'(k_beats) * KV_BEAT_BYTES / key_bytes;
        $display("RESULT keys=%0d", longint'(keys));
        $display("RESULT keys_per_cycle=%0.4f", keys / span);
      end
    end
  endtask

  // Some simulators run on to the next wait after $finish, so the caller waits there.
  task automatic stop();
    $finish;
    @(negedge clk);
  endtask

  task automatic fail(string message);
    errors++;
    $error("%s", message);
    print_results();
    $display("TB FAIL: %s", message);
    stop();
  endtask

  // AXI4-LITE ACCESSES
  // The host drives and samples at falling edges, where every signal holds the value
  // the next rising edge will see, so the result does not depend on process order.
  task automatic axl_write(input logic [11:0] offset, input logic [31:0] value,
                           output logic [1:0] resp, output longint unsigned accepted);
    int aw_delay;
    int w_delay;
    bit aw_done = 1'b0;
    bit w_done = 1'b0;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    int count = 0;

    aw_delay = draw_pct(HOST_STREAM, 25) ? draw_range(HOST_STREAM, 1, 3) : 0;
    w_delay  = draw_pct(HOST_STREAM, 25) ? draw_range(HOST_STREAM, 1, 3) : 0;
    if (no_skew) begin
      aw_delay = 0;
      w_delay  = 0;
    end
    @(negedge clk);
    axl_awaddr  = offset;
    axl_wdata   = value;
    axl_wstrb   = '1;
    axl_awvalid = (aw_delay == 0);
    axl_wvalid  = (w_delay == 0);
    axl_bready  = !draw_pct(HOST_STREAM, bp_pct);
    while (!(aw_done && w_done)) begin
      aw_fire  = axl_awvalid && axl_awready;
      w_fire   = axl_wvalid && axl_wready;
      accepted = cycle;
      if (axl_bvalid) fail($sformatf("AXI-Lite B before AW and W at %h", offset));
      @(negedge clk);
      count++;
      aw_done |= aw_fire;
      w_done |= w_fire;
      axl_awvalid = !aw_done && count >= aw_delay;
      axl_wvalid  = !w_done && count >= w_delay;
    end
    forever begin
      b_fire = axl_bvalid && axl_bready;
      resp   = axl_bresp;
      @(negedge clk);
      if (b_fire) break;
      axl_bready = !draw_pct(HOST_STREAM, bp_pct);
    end
    axl_bready = 1'b0;
  endtask

  task automatic axl_read(input logic [11:0] offset, output logic [31:0] value,
                          output logic [1:0] resp, output longint unsigned accepted);
    bit ar_fire;
    bit r_fire;
    @(negedge clk);
    axl_araddr  = offset;
    axl_arvalid = 1'b1;
    axl_rready  = !draw_pct(HOST_STREAM, bp_pct);
    forever begin
      ar_fire = axl_arvalid && axl_arready;
      r_fire  = axl_rvalid && axl_rready;
      if (ar_fire) accepted = cycle;
      value = axl_rdata;
      resp  = axl_rresp;
      @(negedge clk);
      if (ar_fire) axl_arvalid = 1'b0;
      if (r_fire) break;
      axl_rready = !draw_pct(HOST_STREAM, bp_pct);
    end
    axl_arvalid = 1'b0;
    axl_rready  = 1'b0;
  endtask

  // Register write that also keeps the host's view of the rings.
  // Registers that only the host changes, so a read is known to return the old value.
  function automatic bit host_owned(logic [11:0] offset);
    return offset inside {REG_CTRL, REG_IRQ_ENABLE, REG_DRING_BASE_LO, REG_DRING_BASE_HI,
        REG_DRING_SIZE, REG_DRING_HEAD, REG_CRING_BASE_LO, REG_CRING_BASE_HI, REG_CRING_SIZE,
        REG_CRING_CONS, REG_KPOOL_BASE_LO, REG_KPOOL_BASE_HI, REG_VPOOL_BASE_LO,
        REG_VPOOL_BASE_HI, REG_POOL_PAGES, REG_PAGE_STRIDE, REG_KSCALE_BASE_LO,
        REG_KSCALE_BASE_HI, REG_VSCALE_BASE_LO, REG_VSCALE_BASE_HI, REG_SCALE_STRIDE,
        REG_WDOG_LIMIT, REG_MASK_BASE_LO, REG_MASK_BASE_HI, REG_ROPE_BASE_LO, REG_ROPE_BASE_HI,
        REG_LOGIT_BASE_LO, REG_LOGIT_BASE_HI};
  endfunction

  // With +overlap_reads a write to such a register goes out together with a read of
  // it. A read taken no later than the write must return the value before the write.
  // With +overlap_lag as well, a read taken after the write may return the old value or
  // the new one, which a read after the write's response gives, but nothing else.
  task automatic reg_write(logic [11:0] offset, logic [31:0] value);
    logic [1:0] resp;
    logic [1:0] read_resp;
    logic [31:0] old_value;
    logic [31:0] read_value;
    logic [31:0] new_value;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    longint unsigned slot_addr;
    int unsigned lag;

    // The jobs are listed before the write, because the engine may read their pages
    // before its response is back.
    if (offset == REG_DRING_HEAD && dring_log2 > 0) begin
      for (logic [15:0] index = dring_head; index != value[15:0]; index++) begin
        slot_addr = dring_base + 64 * (longint'(index) & ((64'd1 << dring_log2) - 1));
        job_submit(index, {mem_read(slot_addr + 32), mem_read(slot_addr)});
      end
    end

    if (overlap_reads && host_owned(offset)) begin
      axl_read(offset, old_value, read_resp, read_cycle);
      lag = overlap_lag ? draw_range(HOST_STREAM, 0, 3) : 0;
      fork
        axl_write(offset, value, resp, write_cycle);
        begin
          repeat (lag) @(negedge clk);
          axl_read(offset, read_value, read_resp, read_cycle);
        end
      join
      if (verbose) begin
        $display("host: cycle %0d: read of %h taken in cycle %0d, write in %0d", cycle, offset,
                 read_cycle, write_cycle);
      end
      if (read_cycle <= write_cycle && read_value !== old_value) begin
        fail($sformatf(
             "register %h read with its write returned %h, value before %h",
             offset,
             read_value,
             old_value
             ));
      end
      if (read_cycle == write_cycle) overlap_same++;
      if (read_cycle == write_cycle + 1) overlap_next++;
      if (overlap_lag && read_cycle > write_cycle) begin
        axl_read(offset, new_value, read_resp, read_cycle);
        if (read_value !== old_value && read_value !== new_value) begin
          fail($sformatf(
               "register %h read after its write returned %h, neither %h before nor %h after",
               offset,
               read_value,
               old_value,
               new_value
               ));
        end
      end
    end else begin
      axl_write(offset, value, resp, write_cycle);
    end
    last_write_resp = resp;
    if (verbose)
      $display("host: cycle %0d: write %h = %h answered %0d", cycle, offset, value, resp);
    if (resp != AXI_RESP_OKAY) begin
      $display("host: write %h = %h answered %0d", offset, value, resp);
      return;
    end
    case (offset)
      REG_DRING_BASE_LO: dring_base[31:0] = value;
      REG_DRING_BASE_HI: dring_base[47:32] = value[15:0];
      REG_DRING_SIZE: dring_log2 = value;
      REG_DRING_HEAD: dring_head = value[15:0];
      REG_CRING_BASE_LO: cring_base[31:0] = value;
      REG_CRING_BASE_HI: cring_base[47:32] = value[15:0];
      REG_CRING_SIZE: cring_log2 = value;
      REG_KPOOL_BASE_LO: kpool_base[31:0] = value & 32'hFFFF_F000;
      REG_KPOOL_BASE_HI: kpool_base[47:32] = value[15:0];
      REG_VPOOL_BASE_LO: vpool_base[31:0] = value & 32'hFFFF_F000;
      REG_VPOOL_BASE_HI: vpool_base[47:32] = value[15:0];
      REG_POOL_PAGES: pool_pages = value;
      REG_PAGE_STRIDE: page_stride = value & 32'hFFFF_F000;
      REG_SCALE_STRIDE: scale_stride = value & 32'hFFFF_FF00;
      REG_KSCALE_BASE_LO: kscale_base[31:0] = value & 32'hFFFF_F000;
      REG_KSCALE_BASE_HI: kscale_base[47:32] = value[15:0];
      REG_VSCALE_BASE_LO: vscale_base[31:0] = value & 32'hFFFF_F000;
      REG_VSCALE_BASE_HI: vscale_base[47:32] = value[15:0];
      REG_MASK_BASE_LO: mask_base[31:0] = value & 32'hFFFF_F000;
      REG_MASK_BASE_HI: mask_base[47:32] = value[15:0];
      REG_ROPE_BASE_LO: rope_base[31:0] = value & 32'hFFFF_F000;
      REG_ROPE_BASE_HI: rope_base[47:32] = value[15:0];
      REG_LOGIT_BASE_LO: logit_base[31:0] = value & 32'hFFFF_F000;
      REG_LOGIT_BASE_HI: logit_base[47:32] = value[15:0];
      default: ;
    endcase
  endtask

  // RESET
  // Reset is asserted and released between clock edges, as an asynchronous source would.
  // The call returns one edge after release, so an access that follows is already on
  // the bus at the edge where the engine leaves reset and must wait for the next one.
  task automatic engine_reset();
    #(CLOCK_PERIOD / 4);
    eng_rst_n = 1'b0;
    reset_epoch++;
    repeat (reset_cycles) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    eng_rst_n = 1'b1;
    release_cycle = cycle;
    @(posedge clk);

    dring_head = '0;
    prod_seen = '0;
    cmpl_index = '0;
    dring_base = 0;
    dring_log2 = 0;
    cring_base = 0;
    cring_log2 = 0;
    kpool_base = 0;
    vpool_base = 0;
    pool_pages = 0;
    page_stride = 0;
    scale_stride = 0;
    kscale_base = 0;
    vscale_base = 0;
    mask_base = '0;
    rope_base = '0;
    logit_base = '0;
    jobs_reset();
  endtask

  // ACCESSES ACROSS A RESET
  // A write and a read of one register are put on the bus while the engine is in
  // reset and held there. Neither may be taken before the engine leaves reset, the write
  // must be answered OKAY, and the read returns the reset value unless it was taken
  // after the write. The value written must then read back.
  task automatic reset_access(logic [11:0] offset, logic [31:0] reset_value, logic [31:0] value);
    logic [1:0] write_resp;
    logic [1:0] read_resp;
    logic [31:0] read_value;
    logic [31:0] final_value;
    longint unsigned write_cycle;
    longint unsigned read_cycle;
    longint unsigned first_cycle;

    no_skew = 1'b1;
    fork
      engine_reset();
      begin
        @(negedge eng_rst_n);
        @(posedge clk);
        fork
          axl_write(offset, value, write_resp, write_cycle);
          axl_read(offset, read_value, read_resp, read_cycle);
        join
      end
    join
    no_skew = 1'b0;

    first_cycle = release_cycle + 2;
    $display("host: reset_access %h: write taken %0d and read %0d cycles into the engine's run",
             offset, longint'(write_cycle) - longint'(first_cycle),
             longint'(read_cycle) - longint'(first_cycle));
    if (write_cycle < first_cycle || read_cycle < first_cycle) begin
      fail($sformatf(
           "register %h: access taken in reset (write %0d, read %0d, release %0d)",
           offset,
           write_cycle,
           read_cycle,
           release_cycle
           ));
    end
    if (write_resp != AXI_RESP_OKAY) begin
      fail($sformatf("register %h: write after reset answered %0d", offset, write_resp));
    end
    if (read_value !== reset_value && (read_cycle <= write_cycle || read_value !== value)) begin
      fail($sformatf(
           "register %h: read across reset returned %h, reset value %h, written %h",
           offset,
           read_value,
           reset_value,
           value
           ));
    end
    axl_read(offset, final_value, read_resp, read_cycle);
    if (final_value !== value) begin
      fail($sformatf(
           "register %h: %h written across reset, %h read back", offset, value, final_value));
    end
    case (offset)
      REG_DRING_BASE_LO: dring_base[31:0] = value;
      REG_CRING_BASE_LO: cring_base[31:0] = value;
      default: ;
    endcase
  endtask

  // FILE READING
  function automatic bit strip_line(inout string line);
    int first;
    int last;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == 8'h23) begin
        line = line.substr(0, i - 1);
        break;
      end
    end
    first = 0;
    last  = line.len() - 1;
    while (first <= last && (line[first] inside {8'h20, 8'h09, 8'h0A, 8'h0D})) first++;
    while (last >= first && (line[last] inside {8'h20, 8'h09, 8'h0A, 8'h0D})) last--;
    line = (first <= last) ? line.substr(first, last) : "";
    return line.len() > 0;
  endfunction

  task automatic read_lines(string path, output string lines[$]);
    int fd;
    string line;
    lines.delete();
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    while ($fgets(
        line, fd
    ) > 0) begin
      if (strip_line(line)) lines.push_back(line);
    end
    $fclose(fd);
  endtask

  function automatic int split(string line, output string words[$]);
    int start = -1;
    words.delete();
    for (int i = 0; i <= line.len(); i++) begin
      if (i == line.len() || line[i] inside {8'h20, 8'h09}) begin
        if (start >= 0) words.push_back(line.substr(start, i - 1));
        start = -1;
      end else if (start < 0) begin
        start = i;
      end
    end
    return words.size();
  endfunction

  function automatic logic [255:0] byte_mask(logic [31:0] mask);
    logic [255:0] bits;
    for (int i = 0; i < 32; i++) bits[8*i+:8] = {8{mask[i]}};
    return bits;
  endfunction

  task automatic load_case();
    string lines[$];
    string word;
    longint unsigned addr;
    longint unsigned low;
    longint unsigned high;
    logic [255:0] data;
    logic [31:0] mask;
    int unsigned number;
    int unsigned latency[4];
    int unsigned alternative;
    int fields;

    if (!$value$plusargs("case=%s", case_dir)) fail("no +case=DIR given");
    read_lines({case_dir, "/case.txt"}, lines);

    // settings, taken before the run whatever their place
    foreach (lines[i]) begin
      void'($sscanf(lines[i], "%s", word));
      if (word == "seed") begin
        void'($sscanf(lines[i], "%s %d", word, number));
        seed = number;
      end else if (word == "lat") begin
        if ($sscanf(
                lines[i], "%s %d %d %d %d", word, latency[0], latency[1], latency[2], latency[3]
            ) != 5) begin
          fail({"bad line: ", lines[i]});
        end
        read_lat_min  = latency[0];
        read_lat_max  = latency[1];
        write_lat_min = latency[2];
        write_lat_max = latency[3];
      end else if (word == "latphase") begin
        if ($sscanf(
                lines[i], "%s %d %d %d", word, addr, latency[0], latency[1]
            ) != 4 || (phase_cycle.size() > 0 && addr <= phase_cycle[$])) begin
          fail({"bad line: ", lines[i]});
        end
        phase_cycle.push_back(addr);
        phase_min.push_back(latency[0]);
        phase_max.push_back(latency[1]);
      end else if (word == "latrange") begin
        if ($sscanf(
                lines[i], "%s %h %h %d %d", word, low, high, latency[0], latency[1]
            ) != 5 || latency[0] > latency[1]) begin
          fail({"bad line: ", lines[i]});
        end
        lat_lo.push_back(low);
        lat_hi.push_back(high);
        lat_min.push_back(latency[0]);
        lat_max.push_back(latency[1]);
      end else if (word == "reorder") begin
        void'($sscanf(lines[i], "%s %d", word, number));
        reorder = (number != 0);
      end else if (word == "bp") begin
        void'($sscanf(lines[i], "%s %d", word, number));
        bp_pct = number;
      end else if (word == "timeout") begin
        void'($sscanf(lines[i], "%s %d", word, number));
        timeout_cycles = number;
      end else if (word == "mix") begin
        if ($sscanf(
                lines[i], "%s %h %h %d", word, low, high, number
            ) != 4 || number == 0 || low > high) begin
          fail({"bad line: ", lines[i]});
        end
        add_mix_range(low, high, number);
      end else if (word == "outcome") begin
        if ($sscanf(lines[i], "%s %d %d", word, number, alternative) != 3) begin
          fail({"bad line: ", lines[i]});
        end
        pinned_outcomes[number] = alternative;
      end else if (word == "err") begin
        string words[$];
        string kind;
        string dir;
        int fields;
        // Each word is read alone, because the coverage simulator's $sscanf
        // returns -1 rather than a count when a line ends before its format.
        number = 0;
        fields = split(lines[i], words);
        if (fields < 5 || fields > 6) fail({"bad line: ", lines[i]});
        void'($sscanf(words[1], "%h", low));
        void'($sscanf(words[2], "%h", high));
        kind = words[3];
        dir  = words[4];
        if (fields == 6) void'($sscanf(words[5], "%d", number));
        if (fields == 6 && (number == 0 || dir != "R")) fail({"bad line: ", lines[i]});
        add_error_range(low, high, kind == "DECERR" ? AXI_RESP_DECERR : AXI_RESP_SLVERR, dir == "W",
                        fields == 6 ? number : 0);
        if (!(kind inside {"SLVERR", "DECERR"}) || !(dir inside {"R", "W"})) begin
          fail({"bad line: ", lines[i]});
        end
      end else begin
        script.push_back(lines[i]);
      end
    end

    // a run seed or backpressure on the command line overrides the case's own
    if ($value$plusargs("seed=%d", number)) seed = number;
    if ($value$plusargs("bp=%d", number)) bp_pct = number;
    if ($value$plusargs("hold_lo=%h", addr)) hold_lo = addr;
    if ($value$plusargs("hold_hi=%h", addr)) hold_hi = addr;
    if ($value$plusargs("hold_cycles=%d", number)) hold_cycles = number;
    if ($value$plusargs("reset_cycles=%d", number)) reset_cycles = number;
    if ($value$plusargs("rd_gap=%d", number)) rd_gap = number;
    reset_beats = $test$plusargs("reset_beats");
    rd_switch   = $test$plusargs("rd_switch");

    read_lines({case_dir, "/mem.hex"}, lines);
    foreach (lines[i]) begin
      if ($sscanf(lines[i], "%h %h", addr, data) != 2) fail({"bad mem.hex line: ", lines[i]});
      mem_write(addr, data, '1);
    end

    read_lines({case_dir, "/expect_cmpl.hex"}, lines);
    foreach (lines[i]) begin
      string words[$];
      mask   = '1;
      fields = split(lines[i], words);
      if (fields < 1 || fields > 3) fail({"bad expect_cmpl.hex line: ", lines[i]});
      void'($sscanf(words[0], "%h", data));
      if (fields >= 2) void'($sscanf(words[1], "%h", mask));
      number = 1;
      if (fields == 3) void'($sscanf(words[2], "%d", number));
      repeat (number) begin
        expect_cmpl_data.push_back(data);
        expect_cmpl_mask.push_back(mask);
        data[CMPL_DINDEX_LSB+:16] = data[CMPL_DINDEX_LSB+:16] + 16'd1;
      end
    end

    stream_init(HOST_STREAM);
    settings_done = 1'b1;
  endtask

  // COMMANDS
  // The key size of every job that reads keys sets the key count of the run.
  task automatic submit(int unsigned count);
    logic [DESC_W-1:0] desc;
    longint unsigned slot_addr;
    int unsigned bytes;
    for (int i = 0; i < count && dring_log2 > 0; i++) begin
      slot_addr = dring_base + 64 * ((longint'(dring_head) + i) & ((64'd1 << dring_log2) - 1));
      desc = {mem_read(slot_addr + 32), mem_read(slot_addr)};
      if (desc[D_OPCODE_LSB+:D_OPCODE_W] inside {JOB_DECODE, JOB_PREFILL, JOB_PARTITION} &&
          desc[D_HD_LSB+:HD_W] <= HD_256) begin
        bytes = (64 << desc[D_HD_LSB+:HD_W]) * (desc[D_DTYPE_LSB+:DTYPE_W] == DTYPE_BF16 ? 2 : 1);
        if (desc[D_DTYPE_LSB+:DTYPE_W] == DTYPE_FP4) bytes = bytes / 2;
        if (key_bytes == 0) key_bytes = bytes;
        else if (bytes != key_bytes) mixed_keys = 1'b1;
      end
    end
    reg_write(REG_DRING_HEAD, 32'(dring_head + 16'(count)));
  endtask

  task automatic poll_completions();
    logic [31:0] value;
    logic [1:0] resp;
    longint unsigned accepted;
    axl_read(REG_CRING_PROD, value, resp, accepted);
    cmpl_total += 16'(value[15:0] - prod_seen);
    prod_seen = value[15:0];
  endtask

  task automatic wait_completions(int unsigned total);
    longint unsigned addr;
    logic [255:0] actual;
    logic [255:0] mask;
    poll_completions();
    while (cmpl_total < total) begin
      repeat (POLL_GAP) @(posedge clk);
      poll_completions();
    end
    while (cmpl_checked < total) begin
      if (cmpl_checked >= expect_cmpl_data.size()) begin
        fail($sformatf("completion %0d has no expected entry", cmpl_checked));
      end
      addr   = cring_base + 32 * (longint'(cmpl_index) & ((64'd1 << cring_log2) - 1));
      actual = mem_read(addr);
      mask   = byte_mask(expect_cmpl_mask[cmpl_checked]);
      if (((actual ^ expect_cmpl_data[cmpl_checked]) & mask) !== '0) begin
        fail($sformatf(
             "completion %0d at %h: expected %h actual %h mask %h",
             cmpl_checked,
             addr,
             expect_cmpl_data[cmpl_checked],
             actual,
             expect_cmpl_mask[cmpl_checked]
             ));
      end
      cmpl_checked++;
      cmpl_index++;
    end
    reg_write(REG_CRING_CONS, 32'(cmpl_index));
  endtask

  // A line with a group and an alternative number holds one allowed outcome of reads
  // that meet writes in a free order. Each group must match every line of one of its
  // alternatives.
  task automatic check_memory();
    string lines[$];
    string words[$];
    longint unsigned addr;
    logic [255:0] expected;
    logic [255:0] actual;
    logic [31:0] mask;
    int unsigned group;
    int unsigned choice;
    int unsigned key;
    int unsigned choices[int unsigned];  // alternatives of each group
    int unsigned beats[int unsigned];  // lines of each group and alternative
    int unsigned misses[int unsigned];  // of those, lines that do not match
    string first_miss[int unsigned];
    int fields;
    int parsed;
    int matched;
    int wrong = 0;
    string first;
    string reasons;

    read_lines({case_dir, "/expect_mem.hex"}, lines);
    foreach (lines[i]) begin
      fields = split(lines[i], words);
      parsed = 0;
      if (fields inside {3, 5}) begin
        parsed += $sscanf(words[0], "%h", addr);
        parsed += $sscanf(words[1], "%h", expected);
        parsed += $sscanf(words[2], "%h", mask);
      end
      if (fields == 5) begin
        parsed += $sscanf(words[3], "%d", group);
        parsed += $sscanf(words[4], "%d", choice);
      end
      if (!(fields inside {3, 5}) || parsed != fields ||
          (fields == 5 && (group > 16'hFFFF || choice > 16'hFFFF))) begin
        fail({"bad expect_mem.hex line: ", lines[i]});
      end
      actual = mem_read(addr);
      if (fields == 5) begin
        key = group << 16 | choice;
        if (!choices.exists(group) || choices[group] <= choice) choices[group] = choice + 1;
        beats[key] = beats.exists(key) ? beats[key] + 1 : 1;
        if (((actual ^ expected) & byte_mask(mask)) !== '0) begin
          if (!misses.exists(key)) begin
            misses[key] = 0;
            first_miss[key] = $sformatf("memory at %h: expected %h actual %h mask %h", addr,
                                        expected, actual, mask);
          end
          misses[key]++;
        end
      end else if (((actual ^ expected) & byte_mask(mask)) !== '0) begin
        if (wrong == 0) begin
          first = $sformatf("memory at %h: expected %h actual %h mask %h", addr, expected, actual,
                            mask);
        end
        wrong++;
      end
    end
    if (wrong > 0) fail($sformatf("%s (%0d beats wrong)", first, wrong));
    foreach (pinned_outcomes[g]) begin
      if (!choices.exists(g) || pinned_outcomes[g] >= choices[g]) begin
        fail($sformatf("memory group %0d has no alternative %0d", g, pinned_outcomes[g]));
      end
    end

    // alternatives
    foreach (choices[g]) begin
      matched = -1;
      reasons = "";
      if (choices[g] < 2) fail($sformatf("memory group %0d has one alternative", g));
      for (int unsigned c = 0; c < choices[g]; c++) begin
        key = g << 16 | c;
        if (!beats.exists(key) || beats[key] != beats[g<<16]) begin
          fail($sformatf("memory group %0d: alternatives 0 and %0d list different beats", g, c));
        end
        if (!misses.exists(key)) begin
          if (matched < 0) matched = c;
        end else begin
          reasons = {
            reasons,
            $sformatf("; alternative %0d: %s (%0d beats wrong)", c, first_miss[key], misses[key])
          };
        end
      end
      if (matched < 0) begin
        fail($sformatf(
             "memory group %0d matches none of its %0d alternatives%s", g, choices[g], reasons));
      end
      $display("RESULT outcome_%0d=%0d", g, matched);
      if (pinned_outcomes.exists(g) && misses.exists(g << 16 | pinned_outcomes[g])) begin
        fail($sformatf(
             "memory group %0d does not match alternative %0d, the mix the memory sent",
             g,
             pinned_outcomes[g]
             ));
      end
    end
  endtask

  task automatic finish_case();
    int unsigned number;
    bit edge_errors;
    int unsigned min_pct;
    real keys;
    real rate;
    poll_completions();
    if (cmpl_total != cmpl_checked) begin
      fail($sformatf("%0d completions written, %0d checked", cmpl_total, cmpl_checked));
    end
    if (cmpl_checked != expect_cmpl_data.size()) begin
      fail($sformatf("%0d completions checked, %0d expected", cmpl_checked, expect_cmpl_data.size()
           ));
    end
    if ($value$plusargs("min_keys_pct=%d", min_pct)) begin
      if (first_kv_cycle < 0 || last_cmpl_cycle <= first_kv_cycle || key_bytes == 0 ||
          mixed_keys) begin
        fail("no throughput figure for the +min_keys_pct check");
      end
      keys = real'(k_beats) * KV_BEAT_BYTES / key_bytes;
      rate = keys / (last_cmpl_cycle - first_kv_cycle);
      if (rate * 100 < min_pct) begin
        fail($sformatf("%0.4f keys per cycle, below the %0d %% target", rate, min_pct));
      end
    end
    if ($value$plusargs("max_recovery=%d", number) && recovery_cycles > number) begin
      fail($sformatf(
           "%0d cycles from an entry with its error bit to the next, limit %0d",
           recovery_cycles,
           number
           ));
    end
    if ($value$plusargs("expect_abort_jobs=%d", number) && abort_jobs != number) begin
      fail($sformatf("%0d jobs charged with a read error, %0d expected", abort_jobs, number));
    end
    if ($value$plusargs("min_table_checked_beats=%d", number) && table_checked_beats < number)
    begin
      fail($sformatf(
           "%0d beats checked against a block-table read error, %0d expected at least",
           table_checked_beats,
           number
           ));
    end
    if (unmixed_ranges() != 0) begin
      fail($sformatf(
           "%0d mix ranges whose read burst sent no mix of old and new beats", unmixed_ranges()));
    end
    if (unmet_error_ranges() != 0) begin
      fail($sformatf(
           "%0d counted error ranges read fewer times than their count", unmet_error_ranges()));
    end
    if (late_reads != 0) begin
      fail($sformatf(
           "%0d bursts presented for a job past the bound after its read error", late_reads));
    end
    if (table_barred_reads != 0) begin
      fail($sformatf(
           "%0d K, V and scale beats read past a block-table read error, first: %s",
           table_barred_reads,
           first_table_read
           ));
    end
    if (double_reads != 0) begin
      fail($sformatf(
           "%0d K and V beats read against the job rule, %0d of them outside a pass span, first: %s",
           double_reads,
           span_reads,
           first_double_read
           ));
    end
    if ($test$plusargs("expect_stale") && stale_responses == 0) begin
      fail("no response to a request from before the reset arrived after it");
    end
    if ($test$plusargs("expect_stale_held") && held_stale == 0) begin
      fail("no response to a held read from before the reset arrived after it");
    end
    if (overlap_lag && (overlap_same == 0 || overlap_next == 0)) begin
      fail($sformatf(
           "%0d reads taken in the cycle of their write and %0d in the cycle after, both wanted",
           overlap_same,
           overlap_next
           ));
    end
    foreach (PORT_NAMES[p]) begin
      if ($test$plusargs("expect_stale_ports") && port_stale[p] == 0) begin
        fail($sformatf("no response on the %s port crossed a reset", PORT_NAMES[p]));
      end
      if ($test$plusargs("expect_first_cycle") && first_cycle_responses[p] == 0) begin
        fail($sformatf("no response on the %s port in the first cycle after reset", PORT_NAMES[p]));
      end
      edge_errors = first_beat_errors[p] > 0 && last_beat_errors[p] > 0;
      if ($test$plusargs("expect_edge_errors") && p < NUM_PORTS - 1 && !edge_errors) begin
        fail($sformatf(
             "%s port: %0d errors on a first beat alone, %0d on a last beat alone",
             PORT_NAMES[p],
             first_beat_errors[p],
             last_beat_errors[p]
             ));
      end
      if ($value$plusargs("min_stall_open=%d", number) && p < 2 && stall_open[p] < number) begin
        fail($sformatf(
             "%s port: RREADY low with at most %0d bursts open, %0d wanted",
             PORT_NAMES[p],
             stall_open[p],
             number
             ));
      end
    end
    check_memory();
    print_results();
    if (errors == 0) $display("TB PASS");
    else $display("TB FAIL: %0d errors", errors);
    stop();
  endtask

  task automatic run_line(string line);
    string word;
    logic [31:0] offset;
    logic [31:0] value;
    logic [31:0] reset_value;
    logic [31:0] mask;
    logic [31:0] actual;
    logic [1:0] resp;
    longint unsigned accepted;
    int unsigned count;
    longint unsigned addr;
    logic [255:0] beat;

    void'($sscanf(line, "%s", word));
    if (verbose) $display("host: cycle %0d: %s", cycle, line);
    case (word)
      "reg": begin
        if ($sscanf(line, "%s %h %h", word, offset, value) != 3) fail({"bad line: ", line});
        reg_write(offset[11:0], value);
      end
      "reg_refused": begin
        if ($sscanf(line, "%s %h %h", word, offset, value) != 3) fail({"bad line: ", line});
        reg_write(offset[11:0], value);
        if (last_write_resp != AXI_RESP_SLVERR) begin
          fail($sformatf(
               "register %h: write of %h answered %0d, expected SLVERR",
               offset,
               value,
               last_write_resp
               ));
        end
      end
      "expect_reg": begin
        if ($sscanf(line, "%s %h %h %h", word, offset, value, mask) != 4) begin
          fail({"bad line: ", line});
        end
        axl_read(offset[11:0], actual, resp, accepted);
        if (((actual ^ value) & mask) !== '0) begin
          fail($sformatf("register %h: expected %h actual %h mask %h", offset, value, actual, mask
               ));
        end
      end
      "mem": begin
        if ($sscanf(line, "%s %h %h", word, addr, beat) != 3) fail({"bad line: ", line});
        mem_write(addr, beat, '1);
      end
      "submit": begin
        void'($sscanf(line, "%s %d", word, count));
        submit(count);
      end
      "wait_cmpl": begin
        void'($sscanf(line, "%s %d", word, count));
        wait_completions(count);
      end
      "wait_cmpl_aw": begin
        void'($sscanf(line, "%s %d", word, count));
        while (cmpl_aws < count) @(negedge clk);
      end
      "expect_cmpl_aw": begin
        void'($sscanf(line, "%s %d", word, count));
        if (cmpl_aws != count) begin
          fail($sformatf("%0d completion AWs taken, %0d expected", cmpl_aws, count));
        end
      end
      "wait_irq": begin
        while (irq !== 1'b1) @(negedge clk);
      end
      "wait_stall": begin
        do @(negedge clk); while (!rd_stalled[0] && !rd_stalled[1]);
      end
      "wait": begin
        void'($sscanf(line, "%s %d", word, count));
        repeat (count) @(posedge clk);
      end
      "reset": engine_reset();
      "reset_access": begin
        if ($sscanf(line, "%s %h %h %h", word, offset, reset_value, value) != 4) begin
          fail({"bad line: ", line});
        end
        reset_access(offset[11:0], reset_value, value);
      end
      "end":   finish_case();
      default: fail({"unknown command: ", line});
    endcase
  endtask

  // SCRIPT
  // Power-on reset falls a quarter period after time 0, before the first clock edge,
  // so that it is an edge every simulator sees and the asynchronous reset takes effect.
  initial begin
    load_case();
    #(CLOCK_PERIOD / 4);
    eng_rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PERIOD / 4);
    eng_rst_n = 1'b1;
    @(posedge clk);
    foreach (script[i]) run_line(script[i]);
    fail("case.txt has no end");
  end

endmodule
