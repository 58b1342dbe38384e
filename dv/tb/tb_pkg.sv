// Shared state of the testbench: sparse memory, case settings, random streams and figures.

package tb_pkg;


  // SPARSE MEMORY
  // One entry per 32-byte beat, keyed by address / 32. Bytes never written read zero.
  localparam int MEM_BEAT_BYTES = 32;
  localparam int MEM_BEAT_W = 256;

  logic [MEM_BEAT_W-1:0] mem[longint unsigned];

  function automatic logic [MEM_BEAT_W-1:0] mem_read(longint unsigned addr);
    longint unsigned key = addr >> 5;
    if (mem.exists(key)) return mem[key];
    return '0;
  endfunction

  function automatic void mem_write(longint unsigned addr, logic [MEM_BEAT_W-1:0] data,
                                    logic [MEM_BEAT_BYTES-1:0] strb);
    longint unsigned key = addr >> 5;
    logic [MEM_BEAT_W-1:0] beat = mem_read(addr);
    for (int i = 0; i < MEM_BEAT_BYTES; i++) begin
      if (strb[i]) beat[8*i+:8] = data[8*i+:8];
    end
    mem[key] = beat;
  endfunction

  // CASE SETTINGS
  int unsigned seed = 1;
  int unsigned read_lat_min = 200;
  int unsigned read_lat_max = 400;
  int unsigned write_lat_min = 200;
  int unsigned write_lat_max = 400;
  bit reorder = 1'b1;
  int unsigned bp_pct = 10;
  longint unsigned timeout_cycles = 64'd2_000_000;
  bit settings_done = 1'b0;  // set once case.txt settings and mem.hex are loaded

  // HELD RANGE
  // Reads touching [hold_lo, hold_hi] are answered hold_cycles after their request.
  longint unsigned hold_lo = 1;
  longint unsigned hold_hi = 0;
  int unsigned hold_cycles = 0;

  // PORT STRESS KNOBS
  // All off by default. reset_beats presents responses that fall due in the engine's
  // reset at once instead of holding them past it. rd_switch sends the next R beat from
  // a due burst with the fewest beats sent, of another ID than the last beat where it
  // can. With rd_gap N the K and V ports present no beat in every other window of N
  // cycles.
  bit reset_beats = 1'b0;
  bit rd_switch = 1'b0;
  int unsigned rd_gap = 0;
  int unsigned reset_cycles = 8;

  // ERROR RANGES
  // A read range with a count N answers only the Nth read burst that touches it, over all
  // ports, and every other burst OKAY. Count 0 answers every burst that touches it.
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  logic [1:0] err_resp[$];
  bit err_is_write[$];
  int unsigned err_nth[$];
  int unsigned err_bursts[$];  // read bursts so far that touch the range
  int err_port[$];  // port and serial of the Nth burst, -1 before it
  longint err_serial[$];

  function automatic void add_error_range(longint unsigned low, longint unsigned high,
                                          logic [1:0] resp, bit is_write, int unsigned nth);
    err_lo.push_back(low);
    err_hi.push_back(high);
    err_resp.push_back(resp);
    err_is_write.push_back(is_write);
    err_nth.push_back(nth);
    err_bursts.push_back(0);
    err_port.push_back(-1);
    err_serial.push_back(-1);
  endfunction

  // Counts a read burst against the counted ranges it touches, at its AR handshake.
  function automatic void count_read_burst(int port, longint serial, longint unsigned addr,
                                           longint unsigned bytes);
    longint unsigned last = addr + bytes - 1;
    for (int i = 0; i < err_lo.size(); i++) begin
      if (err_nth[i] == 0 || err_is_write[i] || addr > err_hi[i] || last < err_lo[i]) continue;
      err_bursts[i]++;
      if (err_bursts[i] == err_nth[i]) begin
        err_port[i]   = port;
        err_serial[i] = serial;
        $display("hbm: read burst %0d at %h touching %h to %h gets the error in cycle %0d",
                 err_bursts[i], addr, err_lo[i], err_hi[i], cycle);
      end
    end
  endfunction

  // Counted ranges whose Nth burst never came, so that their error was never given.
  function automatic int unsigned unmet_error_ranges();
    int unsigned count = 0;
    foreach (err_nth[i]) if (err_nth[i] != 0 && err_bursts[i] < err_nth[i]) count++;
    return count;
  endfunction

  // Response for a burst of the given byte span, OKAY when no range touches it. A read
  // names its port and burst serial, for the counted ranges.
  function automatic logic [1:0] lookup_resp(longint unsigned addr, longint unsigned bytes,
                                             bit is_write, int port = -1, longint serial = -1);
    longint unsigned last = addr + bytes - 1;
    for (int i = 0; i < err_lo.size(); i++) begin
      if (err_is_write[i] == is_write && addr <= err_hi[i] && last >= err_lo[i] &&
          (err_nth[i] == 0 || (err_port[i] == port && err_serial[i] == serial))) begin
        return err_resp[i];
      end
    end
    return 2'b00;
  endfunction

  // MIXED READS
  // The Nth read burst that touches a mix range, counted over the ports from the start,
  // sends its first beat in the range before a write of the range and its later beats
  // there after one. Writes that touch the range are neither applied nor answered until
  // that first beat has been sent, and each later beat waits until a write of it has been
  // applied, both for at most MIX_WAIT cycles. A beat is new when a write of it was
  // applied after the burst's AR, and old otherwise.
  localparam int MIX_WAIT = 4000;
  localparam int MIX_BEFORE_AR = 0;
  localparam int MIX_BEFORE_BEAT = 1;
  localparam int MIX_SPLIT = 2;
  localparam int MIX_DONE = 3;
  longint unsigned mix_lo[$];
  longint unsigned mix_hi[$];
  int unsigned mix_nth[$];
  int unsigned mix_bursts[$];  // read bursts so far that touch the range
  int unsigned mix_stage[$];
  longint unsigned mix_split_cycle[$];  // cycle the first beat in the range was sent
  int unsigned mix_old[$];  // beats of the Nth burst in the range, old and new
  int unsigned mix_new[$];
  bit mix_written[longint unsigned];  // 32-byte beats of a range written after the AR
  longint unsigned mixed_reads = 0;  // bursts that sent both old and new beats

  function automatic void add_mix_range(longint unsigned low, longint unsigned high,
                                        int unsigned nth);
    mix_lo.push_back(low);
    mix_hi.push_back(high);
    mix_nth.push_back(nth);
    mix_bursts.push_back(0);
    mix_stage.push_back(MIX_BEFORE_AR);
    mix_split_cycle.push_back(0);
    mix_old.push_back(0);
    mix_new.push_back(0);
  endfunction

  function automatic bit mix_touches(int range, longint unsigned addr, longint unsigned bytes);
    return addr <= mix_hi[range] && addr + bytes - 1 >= mix_lo[range];
  endfunction

  // Counts a read burst at its AR handshake. Returns the range whose Nth burst it is, or -1.
  function automatic int count_mix_burst(longint unsigned addr, longint unsigned bytes);
    int found = -1;
    foreach (mix_lo[i]) begin
      if (!mix_touches(i, addr, bytes)) continue;
      mix_bursts[i]++;
      if (mix_bursts[i] == mix_nth[i] && found < 0) begin
        found = i;
        mix_stage[i] = MIX_BEFORE_BEAT;
      end
    end
    return found;
  endfunction

  // A write that touches a range waits while the range's Nth burst has sent no beat there.
  function automatic bit mix_holds_write(longint unsigned addr, longint unsigned bytes,
                                         longint unsigned since);
    if (cycle >= since + MIX_WAIT) return 1'b0;
    foreach (mix_lo[i]) begin
      if (mix_stage[i] <= MIX_BEFORE_BEAT && mix_touches(i, addr, bytes)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void mix_note_write(longint unsigned addr, longint unsigned bytes);
    foreach (mix_lo[i]) begin
      if (!(mix_stage[i] inside {MIX_BEFORE_BEAT, MIX_SPLIT})) continue;
      for (longint unsigned beat = addr; beat < addr + bytes; beat += MEM_BEAT_BYTES) begin
        if (mix_touches(i, beat, MEM_BEAT_BYTES)) mix_written[beat>>5] = 1'b1;
      end
    end
  endfunction

  function automatic bit mix_beat_new(longint unsigned addr, longint unsigned bytes);
    for (longint unsigned beat = addr; beat < addr + bytes; beat += MEM_BEAT_BYTES) begin
      if (mix_written.exists(beat >> 5)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // True while the next beat of the range's Nth burst waits for a write of it.
  function automatic bit mix_holds_beat(int range, longint unsigned addr, longint unsigned bytes);
    if (range < 0 || mix_stage[range] != MIX_SPLIT || mix_new[range] != 0) return 1'b0;
    if (!mix_touches(range, addr, bytes) || cycle >= mix_split_cycle[range] + MIX_WAIT) return 1'b0;
    return !mix_beat_new(addr, bytes);
  endfunction

  // One beat of the range's Nth burst put on the bus, its data sampled. last is set on the
  // burst's last beat.
  function automatic void mix_note_beat(int range, longint unsigned addr, longint unsigned bytes,
                                        bit last);
    if (range < 0 || !mix_touches(range, addr, bytes)) return;
    if (mix_stage[range] == MIX_BEFORE_BEAT) begin
      mix_stage[range] = MIX_SPLIT;
      mix_split_cycle[range] = cycle;
    end
    if (mix_beat_new(addr, bytes)) mix_new[range]++;
    else mix_old[range]++;
    if (!last && addr + bytes <= mix_hi[range]) return;
    mix_stage[range] = MIX_DONE;
    if (mix_old[range] > 0 && mix_new[range] > 0) mixed_reads++;
    $display("hbm: read burst %0d over %h to %h: %0d old and %0d new beats, cycles %0d to %0d",
             mix_nth[range], mix_lo[range], mix_hi[range], mix_old[range], mix_new[range],
             mix_split_cycle[range], cycle);
  endfunction

  // Ranges whose Nth burst sent no mix of old and new beats.
  function automatic int unsigned unmixed_ranges();
    int unsigned count = 0;
    foreach (mix_lo[i]) if (mix_old[i] == 0 || mix_new[i] == 0 || mix_stage[i] != MIX_DONE) count++;
    return count;
  endfunction

  // RANDOM STREAMS
  // Every channel owns one xorshift stream, so draws do not depend on process order.
  localparam int NUM_STREAMS = 16;
  longint unsigned streams[NUM_STREAMS];

  function automatic void stream_init(int unsigned stream);
    longint unsigned state = (longint'(seed) + 1) * 64'h9E37_79B9_7F4A_7C15;
    state ^= longint'(stream + 1) * 64'hBF58_476D_1CE4_E5B9;
    if (state == 0) state = 64'h1;
    streams[stream] = state;
  endfunction

  function automatic int unsigned draw(int unsigned stream);
    longint unsigned state = streams[stream];
    longint unsigned product;
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    streams[stream] = state;
    product = state * 64'h2545_F491_4F6C_DD1D;
    return int'(product >> 32);
  endfunction

  function automatic int unsigned draw_range(int unsigned stream, int unsigned low,
                                             int unsigned high);
    if (high <= low) return low;
    return low + (draw(stream) % (high - low + 1));
  endfunction

  function automatic bit draw_pct(int unsigned stream, int unsigned pct);
    return (draw(stream) % 100) < pct;
  endfunction

  // RUN FIGURES
  longint unsigned cycle = 0;
  longint first_kv_cycle = -1;
  longint last_cmpl_cycle = -1;
  longint unsigned k_beats = 0;
  longint unsigned v_beats = 0;
  longint unsigned k_rready_low = 0;
  longint unsigned v_rready_low = 0;
  longint unsigned stale_responses = 0;  // beats and B taken after a reset, of requests before it
  int unsigned reset_epoch = 0;  // engine resets so far
  longint unsigned recovery_cycles = 0;  // longest gap after an entry with its error bit
  longint last_entry_cycle = -1;
  bit last_entry_error = 1'b0;
  longint unsigned k_bursts = 0;
  longint unsigned v_bursts = 0;

  // PORT FIGURES
  // Indexed by port (0 K, 1 V, 2 M read, 3 M write): responses to requests from before a
  // reset, responses taken in the first live cycle, errors on the first or on the last
  // beat alone of a longer burst, most bursts open at a cycle with RREADY low, and beats
  // of another ID than the beat before.
  localparam int NUM_PORTS = 4;
  longint unsigned port_stale[NUM_PORTS] = '{default: 0};
  longint unsigned held_stale = 0;  // of those, responses to reads of the held range
  longint unsigned first_cycle_responses[NUM_PORTS] = '{default: 0};
  longint unsigned first_beat_errors[NUM_PORTS] = '{default: 0};
  longint unsigned last_beat_errors[NUM_PORTS] = '{default: 0};
  int unsigned stall_open[NUM_PORTS] = '{default: 0};
  longint unsigned id_switches[NUM_PORTS] = '{default: 0};
  bit rd_stalled[NUM_PORTS] = '{default: 0};  // RVALID high and RREADY low at the last edge

  // Completion ring as the host programmed it, for the completion time stamp and the
  // count of entry writes.
  longint unsigned cring_base = 0;
  int unsigned cring_log2 = 0;
  longint unsigned cmpl_aws = 0;  // AWs into the ring taken since the start, over resets

  function automatic bit in_cring(longint unsigned addr);
    longint unsigned span;
    if (cring_log2 == 0) return 1'b0;
    span = longint'(MEM_BEAT_BYTES) << cring_log2;
    return addr >= cring_base && addr < cring_base + span;
  endfunction

  // FAILURES
  int unsigned errors = 0;

  // LATENCY PHASES
  // From phase_cycle[i] cycles after the first K or V beat on, reads draw their latency from
  // phase_min[i] to phase_max[i].
  longint unsigned phase_cycle[$];
  int unsigned phase_min[$];
  int unsigned phase_max[$];

  function automatic int unsigned read_latency(int unsigned stream);
    int unsigned low = read_lat_min;
    int unsigned high = read_lat_max;
    foreach (phase_cycle[i]) begin
      if (first_kv_cycle >= 0 && cycle >= longint'(first_kv_cycle) + phase_cycle[i]) begin
        low  = phase_min[i];
        high = phase_max[i];
      end
    end
    return draw_range(stream, low, high);
  endfunction

  // LATENCY RANGES
  // Reads touching [lat_lo[i], lat_hi[i]] draw their latency from lat_min[i] to lat_max[i]
  // in place of the case's range, the first matching range counting.
  longint unsigned lat_lo[$];
  longint unsigned lat_hi[$];
  int unsigned lat_min[$];
  int unsigned lat_max[$];

  // Latency of a read burst of the given span, drawn from the stream in any case so that a
  // range leaves the draws of the other bursts as they were.
  function automatic int unsigned burst_latency(int unsigned stream, longint unsigned addr,
                                                longint unsigned bytes);
    int unsigned latency = read_latency(stream);
    foreach (lat_lo[i]) begin
      if (addr <= lat_hi[i] && addr + bytes - 1 >= lat_lo[i]) begin
        return draw_range(stream, lat_min[i], lat_max[i]);
      end
    end
    return latency;
  endfunction

  // POOLS AS PROGRAMMED
  longint unsigned kpool_base = 0;
  longint unsigned vpool_base = 0;
  longint unsigned pool_pages = 0;
  longint unsigned page_stride = 0;
  longint unsigned scale_stride = 0;
  longint unsigned kscale_base = 0;
  longint unsigned vscale_base = 0;
  logic [47:0] mask_base = '0;
  logic [47:0] rope_base = '0;
  logic [47:0] logit_base = '0;

  // PAGES OF THE JOBS IN FLIGHT
  // Every submitted job lists the beats it may read, from its descriptor and block table,
  // and lives until its completion entry is written. Each K or V beat is charged to the
  // oldest live job that may read it and has not used up its reads of it. Job intervals are
  // ordered at both ends, so this fails only when no assignment of the reads to the jobs
  // exists, that is when some job read a beat twice or a beat no job may read.
  localparam int KV_READ_BEAT = 128;
  localparam longint unsigned V_KEY = 64'h1 << 62;  // marks V slices and beats in the keys
  localparam longint unsigned S_KEY = 64'h1 << 61;  // marks scale runs and their beats
  localparam int SCALE_READ_BEAT = 32;
  localparam longint unsigned ADDR_END = 64'h1 << 48;
  localparam longint unsigned NO_ENTRY = '1;

  class job_pages;
    logic [15:0] index;
    longint unsigned slice_bytes;
    longint unsigned run_bytes;  // per-token or block scales of one page and KV head
    longint unsigned spans[longint unsigned][$];  // slice base to one beat span per entry
    longint unsigned span_entries[longint unsigned][$];  // block-table entry of each span
    int unsigned reads[longint unsigned];  // beat address to reads charged to the job
    longint unsigned m_first[$];  // byte ranges the job reads on the M port
    longint unsigned m_last[$];
    longint fault_cycle = -1;  // cycle its first read error was taken
    longint unsigned entry_first = 1;  // block-table entries its passes need
    longint unsigned entry_last = 0;
    longint unsigned entry_end = 0;  // one past the last entry it lists
    longint unsigned entry_stop = NO_ENTRY;  // first entry barred by a block-table error
    longint unsigned table_error_addr = 0;  // that error beat and the cycle it was taken
    longint unsigned table_error_cycle = 0;
    longint table_reads[longint unsigned];  // block-table beat to the serial of its first read

    // The queues are copied out and back, because Verilator cannot push onto a queue inside
    // an associative array that is a class member.
    function void add_span(longint unsigned slice, longint unsigned span, longint unsigned entry);
      longint unsigned list[$];
      longint unsigned entries[$];
      if (spans.exists(slice)) begin
        list = spans[slice];
        entries = span_entries[slice];
      end
      list.push_back(span);
      entries.push_back(entry);
      spans[slice] = list;
      span_entries[slice] = entries;
    endfunction
  endclass

  job_pages live_jobs[$];
  longint unsigned double_reads = 0;
  longint unsigned span_reads = 0;  // of double_reads, beats outside every span of their job
  string first_double_read = "";
  longint unsigned table_error_jobs = 0;  // jobs stopped by a block-table read error
  longint unsigned table_barred_entries = 0;  // listed entries those errors barred
  longint unsigned table_checked_beats = 0;  // beats checked against such a stop
  longint unsigned table_barred_reads = 0;  // of double_reads, beats read past the stop
  string first_table_read = "";

  function automatic longint unsigned field(logic [511:0] desc, int word, int lsb, int width);
    return longint'((desc[32*word+:32] >> lsb) & ((64'd1 << width) - 1));
  endfunction

  function automatic bit ends_high(longint unsigned base, longint unsigned bytes);
    return base >= ADDR_END || base + bytes > ADDR_END;
  endfunction

  // DESCRIPTOR FIELDS
  typedef struct {
    longint unsigned opcode;
    longint unsigned dtype;
    longint unsigned block_fmt;
    longint unsigned scale_mode;
    longint unsigned head_dim;
    longint unsigned page_code;
    longint unsigned group;
    longint unsigned tokens;
    longint unsigned kv_heads;
    longint unsigned length;
    longint unsigned qpos;
    longint unsigned window;
    longint unsigned part_pages;
    longint unsigned part_count;
    longint unsigned part_first;
    longint unsigned kv_first;
    longint unsigned tree_size;
    longint unsigned tree_index;
    longint unsigned rope_mode;
    longint unsigned rope_dim;
    longint unsigned rope_index;
    bit softcap;
    bit alibi;
    longint unsigned logit_index;
    longint unsigned bt_addr;
    longint unsigned q_addr;
    longint unsigned out_addr;
    longint unsigned aux_addr;
    bit tree;
    longint unsigned page_size;
  } job_desc;

  function automatic job_desc decode(logic [511:0] desc);
    job_desc d;
    d.opcode = field(desc, 0, 0, 4);
    d.dtype = field(desc, 0, 4, 2);
    d.block_fmt = field(desc, 0, 13, 2);
    d.scale_mode = field(desc, 0, 6, 2);
    d.head_dim = field(desc, 0, 8, 2);
    d.page_code = field(desc, 0, 10, 2);
    d.group = field(desc, 0, 16, 4);
    d.tokens = field(desc, 0, 20, 4);
    d.kv_heads = field(desc, 0, 24, 7);
    d.length = field(desc, 1, 0, 24);
    d.qpos = field(desc, 2, 0, 24);
    d.window = field(desc, 3, 0, 24);
    d.part_pages = field(desc, 4, 0, 16);
    d.part_count = field(desc, 4, 16, 16);
    d.part_first = field(desc, 5, 0, 16);
    d.kv_first = field(desc, 7, 0, 6);
    d.tree_size = field(desc, 7, 8, 7);
    d.tree_index = field(desc, 7, 16, 16);
    d.rope_mode = field(desc, 1, 24, 2);
    d.rope_dim = field(desc, 1, 26, 2);
    d.rope_index = field(desc, 2, 24, 8);
    d.softcap = field(desc, 7, 6, 1) != 0;
    d.alibi = field(desc, 7, 7, 1) != 0;
    d.logit_index = field(desc, 3, 24, 8);
    d.bt_addr = longint'(desc[256+:64]);
    d.q_addr = longint'(desc[320+:64]);
    d.out_addr = longint'(desc[384+:64]);
    d.aux_addr = longint'(desc[448+:64]);
    d.tree = (d.opcode inside {2, 3}) && d.tree_size != 0;
    d.page_size = 64'd16 << d.page_code;
    return d;
  endfunction

  // Bytes of one token of one KV head in a page slice, and of its FP4 block scales
  function automatic longint unsigned token_bytes(job_desc d);
    longint unsigned dim = 64'd64 << d.head_dim;
    if (d.dtype == 3) return dim / 2;
    return (d.dtype == 0) ? 2 * dim : dim;
  endfunction

  function automatic longint unsigned block_bytes(job_desc d);
    return (64'd64 << d.head_dim) / ((d.block_fmt == 0) ? 32 : 16);
  endfunction

  // PARSE CHECKS
  // True for a decode, prefill or partition job that parse accepts.
  function automatic bit kv_job(job_desc d, logic [511:0] desc);
    bit one_token = d.opcode == 1 || (d.opcode == 3 && !d.tree);
    longint unsigned dim = 64'd64 << d.head_dim;
    longint unsigned rows = d.kv_heads * d.tokens * d.group;
    longint unsigned records = (d.part_first + d.part_count) * d.kv_heads * 8;
    longint unsigned out_bytes = (d.opcode == 3) ? records * (32 + 4 * dim) : rows * 2 * dim;

    // job type and formats
    if (!(d.opcode inside {1, 2, 3})) return 1'b0;
    if (d.dtype == 3) begin
      if (d.block_fmt > 1 || d.scale_mode > 1) return 1'b0;
    end else if (d.scale_mode == 3 || (d.dtype == 0) != (d.scale_mode == 0)) return 1'b0;
    if (d.head_dim == 3 || d.page_code == 3) return 1'b0;

    // rows and positions
    if (d.group == 0 || d.group > 8 || d.tokens == 0 || d.tokens > 8 / d.group) return 1'b0;
    if (one_token && d.tokens != 1) return 1'b0;
    if (d.kv_heads == 0 || d.kv_heads > 64 || d.kv_first + d.kv_heads > 64) return 1'b0;
    if (d.opcode == 2 && d.length == 0) return 1'b0;
    if ((d.opcode == 2 || d.tree) ? d.qpos + d.tokens > d.length : d.qpos != 0) return 1'b0;

    // partitions
    if (d.opcode == 3 && (d.part_pages == 0 || d.part_count == 0 || d.part_first + d.part_count > 65536))
      return 1'b0;
    if (d.opcode != 3 && (d.part_pages != 0 || d.part_count != 0 || d.part_first != 0)) return 1'b0;

    // addresses
    if (d.bt_addr % 32 != 0 || d.q_addr % 512 != 0) return 1'b0;
    if (d.out_addr % ((d.opcode == 3) ? 32 : 512) != 0) return 1'b0;
    if (d.scale_mode == 1 && d.aux_addr % 32 != 0) return 1'b0;
    if (ends_high(d.bt_addr, 4 * ((d.length + d.page_size - 1) / d.page_size))) return 1'b0;
    if (ends_high(d.q_addr, rows * 2 * dim) || ends_high(d.out_addr, out_bytes)) return 1'b0;
    if (d.scale_mode == 1 && ends_high(d.aux_addr, 512)) return 1'b0;
    if ((d.kv_first + d.kv_heads) * d.page_size * token_bytes(d) > page_stride) return 1'b0;
    if (d.scale_mode == 2 && (d.kv_first + d.kv_heads) * d.page_size * 4 > scale_stride)
      return 1'b0;
    if (d.dtype == 3 && (d.kv_first + d.kv_heads) * d.page_size * block_bytes(d) > scale_stride)
      return 1'b0;

    // reserved bits
    if (field(desc, 0, 15, 1) != 0 || field(desc, 0, 31, 1) != 0) return 1'b0;
    if (field(desc, 1, 28, 4) != 0 || field(desc, 7, 15, 1) != 0) return 1'b0;

    // tree jobs
    if (d.tree_size > 64 || (d.opcode == 1 && d.tree_size != 0)) return 1'b0;
    if (d.tree && (d.tree_size > d.length || d.qpos + d.tree_size < d.length)) return 1'b0;
    if (d.tree && d.window != 0 && d.window <= 64) return 1'b0;
    if (d.tree && longint'(mask_base) + 512 * (d.tree_index + 1) > ADDR_END) return 1'b0;

    // key rotation
    if (d.rope_mode == 3) return 1'b0;
    if (d.rope_mode != 0 && d.rope_dim == 3) return 1'b0;
    if (d.rope_mode != 0 && longint'(rope_base) + 1024 * (d.rope_index + 1) > ADDR_END) return 1'b0;

    // logit records
    if ((d.softcap || d.alibi) && longint'(logit_base) + 4096 * (d.logit_index + 1) > ADDR_END)
      return 1'b0;
    return 1'b1;
  endfunction

  // Beats the job may read. A pass runs from the smallest lo to the largest hi of its rows,
  // cut to its partition, and of every entry holding one of its keys it reads the K and V
  // beats of its slice from the one holding its first key there to the one holding its
  // last. Every pass of a job has the same key range, and the union of a partition job's
  // partitions is one run of entries, so one range serves all passes. A tree pass runs
  // from its lower bound to LENGTH - 1, whatever its bitmaps name.
  function automatic void job_submit(logic [15:0] index, logic [511:0] desc);
    job_pages job = new();
    job_desc d = decode(desc);
    longint unsigned key_bytes;
    longint unsigned scale_bytes;
    longint unsigned scale_span;
    longint unsigned first;
    longint unsigned last;
    longint unsigned low;
    longint unsigned high;
    longint unsigned first_key;
    longint unsigned last_key;
    longint unsigned span;
    longint unsigned page;
    longint unsigned base;
    logic [31:0] entry;

    job.index = index;
    live_jobs.push_back(job);
    if (!kv_job(d, desc) || d.length == 0) return;
    key_bytes = token_bytes(d);
    job.slice_bytes = d.page_size * key_bytes;
    scale_bytes = (d.dtype == 3) ? block_bytes(d) : (d.scale_mode == 2) ? 4 : 0;
    job.run_bytes = d.page_size * scale_bytes;

    // M reads of the job, without the per-token scales
    job.m_first.push_back(d.bt_addr);
    job.m_last.push_back(d.bt_addr + 4 * ((d.length + d.page_size - 1) / d.page_size) - 1);
    job.m_first.push_back(d.q_addr);
    job.m_last.push_back(
        d.q_addr + d.kv_heads * d.tokens * d.group * 2 * (64'd64 << d.head_dim) - 1);
    if (d.scale_mode == 1) begin
      job.m_first.push_back(d.aux_addr);
      job.m_last.push_back(d.aux_addr + 8 * (d.kv_first + d.kv_heads) - 1);
    end
    if (d.tree) begin
      job.m_first.push_back(longint'(mask_base) + 512 * d.tree_index);
      job.m_last.push_back(longint'(mask_base) + 512 * d.tree_index + 511);
    end
    if (d.rope_mode != 0) begin
      job.m_first.push_back(longint'(rope_base) + 1024 * d.rope_index);
      job.m_last.push_back(longint'(rope_base) + 1024 * d.rope_index + 1023);
    end
    if (d.softcap) begin
      job.m_first.push_back(longint'(logit_base) + 4096 * d.logit_index);
      job.m_last.push_back(longint'(logit_base) + 4096 * d.logit_index + 31);
    end

    // the slope beats of every KV head of the job, one run from the first to the last
    if (d.alibi) begin
      job.m_first.push_back(
          longint'(logit_base) + 4096 * d.logit_index + (1 + d.kv_first * d.group / 8) * 32);
      job.m_last.push_back(
          longint'(logit_base) + 4096 * d.logit_index +
                           (2 + ((d.kv_first + d.kv_heads) * d.group - 1) / 8) * 32 - 1);
    end

    // key range of the passes
    if (d.tree) begin
      last  = d.length - 1;
      first = d.length - d.tree_size;
    end else begin
      last  = (d.opcode == 2) ? d.qpos + d.tokens - 1 : d.length - 1;
      first = (d.opcode == 2) ? d.qpos : d.length - 1;
    end
    low  = (d.window != 0 && first + 1 > d.window) ? first + 1 - d.window : 0;
    high = last;
    if (d.opcode == 3) begin
      if (low < d.part_first * d.part_pages * d.page_size)
        low = d.part_first * d.part_pages * d.page_size;
      if (high > (d.part_first + d.part_count) * d.part_pages * d.page_size - 1) begin
        high = (d.part_first + d.part_count) * d.part_pages * d.page_size - 1;
      end
    end
    if (low > high) return;
    job.entry_first = low / d.page_size;
    job.entry_last  = high / d.page_size;

    // beat spans of the needed entries
    for (longint unsigned e = job.entry_first; e <= job.entry_last; e++) begin
      entry = mem_read(d.bt_addr + 4 * e) >> (8 * ((d.bt_addr + 4 * e) % MEM_BEAT_BYTES));
      page  = longint'(entry);

      // no page at or after an out-of-pool entry is read
      if (page >= pool_pages) break;
      job.entry_end = e + 1;
      first_key = (low > e * d.page_size) ? low - e * d.page_size : 0;
      last_key = (high < e * d.page_size + d.page_size - 1) ? high - e * d.page_size : d.page_size - 1;
      span = (first_key * key_bytes / KV_READ_BEAT) << 32 |
          ((last_key + 1) * key_bytes - 1) / KV_READ_BEAT;
      scale_span = (first_key * scale_bytes / SCALE_READ_BEAT) << 32 |
          ((last_key + 1) * scale_bytes - 1) / SCALE_READ_BEAT;
      for (longint unsigned h = d.kv_first; h < d.kv_first + d.kv_heads; h++) begin
        base = page * page_stride + h * job.slice_bytes;
        job.add_span(kpool_base + base, span, e);
        job.add_span(V_KEY | (vpool_base + base), span, e);
        if (scale_bytes != 0) begin
          base = page * scale_stride + h * job.run_bytes;
          job.add_span(S_KEY | (kscale_base + base), scale_span, e);
          job.add_span(S_KEY | V_KEY | (vscale_base + base), scale_span, e);
        end
      end
    end
  endfunction

  localparam int CMPL_DINDEX_LSB = 48;  // word 1, bits 31:16 of a completion entry

  function automatic void job_done(logic [15:0] index);
    foreach (live_jobs[i]) begin
      if (live_jobs[i].index == index) begin
        live_jobs.delete(i);
        return;
      end
    end
  endfunction

  function automatic void jobs_reset();
    live_jobs.delete();
  endfunction

  function automatic string span_list(longint unsigned slice, longint unsigned spans[$]);
    string text = "";
    longint unsigned first;
    longint unsigned last;
    foreach (spans[i]) begin
      first = slice + (spans[i] >> 32) * KV_READ_BEAT;
      last  = slice + spans[i][31:0] * KV_READ_BEAT;
      text  = {text, (i == 0) ? "" : ", ", $sformatf("%h to %h", first, last)};
    end
    return text;
  endfunction

  // Base of the region of size bytes that holds addr, in pages of stride bytes from
  // origin: a K or V slice in a pool, or a scale run in a scale array.
  function automatic longint unsigned region_base(longint unsigned origin, longint unsigned addr,
                                                  longint unsigned stride, longint unsigned size);
    longint unsigned offset = addr - origin;
    return origin + offset / stride * stride + offset % stride / size * size;
  endfunction

  // Entries of the job below limit whose span in the region of key holds beat. The lowest
  // entry at or above limit whose span holds it goes to barred, NO_ENTRY when none does.
  function automatic int unsigned entries_holding(job_pages job, longint unsigned key,
                                                  longint unsigned beat, longint unsigned limit,
                                                  output longint unsigned barred);
    longint unsigned spans[$];
    longint unsigned entries[$];
    int unsigned count = 0;
    barred = NO_ENTRY;
    if (!job.spans.exists(key)) return 0;
    spans   = job.spans[key];
    entries = job.span_entries[key];
    foreach (spans[k]) begin
      if (beat < (spans[k] >> 32) || beat > spans[k][31:0]) continue;
      if (entries[k] < limit) count++;
      else if (entries[k] < barred) barred = entries[k];
    end
    return count;
  endfunction

  // Entries of the job whose span in the region of key holds beat.
  function automatic int unsigned spans_holding(job_pages job, longint unsigned key,
                                                longint unsigned beat);
    longint unsigned barred;
    return entries_holding(job, key, beat, NO_ENTRY, barred);
  endfunction

  // One K or V beat read. Returns an empty string or the reason it may not be read.
  function automatic string charge_read(bit is_v, longint unsigned addr);
    longint unsigned pool = is_v ? vpool_base : kpool_base;
    longint unsigned tag = is_v ? V_KEY : 0;
    longint unsigned slice;
    longint unsigned spans[$];
    longint unsigned barred;
    int unsigned allowed;
    bit stopped = 1'b0;
    string again = "";
    string outside = "";
    string past_error = "";
    if (addr < pool || page_stride == 0) return "outside the pool";
    foreach (live_jobs[i]) begin
      job_pages job = live_jobs[i];
      if (job.slice_bytes == 0) continue;
      slice = region_base(pool, addr, page_stride, job.slice_bytes);
      if (!job.spans.exists(tag | slice)) continue;
      allowed =
          entries_holding(job, tag | slice, (addr - slice) / KV_READ_BEAT, job.entry_stop, barred);
      if (job.entry_stop != NO_ENTRY) stopped = 1'b1;
      if (allowed == 0 && barred == NO_ENTRY) begin
        if (outside == "") begin
          spans   = job.spans[tag|slice];
          outside = $sformatf("outside the spans of job %0d, beats ", job.index);
          outside = {outside, span_list(slice, spans)};
        end
        continue;
      end
      if (!job.reads.exists(tag | addr)) job.reads[tag|addr] = 0;
      if (job.reads[tag|addr] < allowed) begin
        job.reads[tag|addr]++;
        if (stopped) table_checked_beats++;
        return "";
      end
      if (barred != NO_ENTRY && past_error == "") begin
        past_error = table_error_reason(job, barred, (slice - pool) / page_stride);
      end else if (again == "") begin
        again = $sformatf("read again by job %0d", job.index);
      end
    end
    if (stopped) table_checked_beats++;
    if (past_error != "") begin
      return note_table_read($sformatf("%s beat %h", is_v ? "V" : "K", addr), past_error);
    end
    if (again != "") return again;
    if (outside != "") begin
      span_reads++;
      return outside;
    end
    return "read with no job in flight needing its page";
  endfunction

  // READS AFTER A READ ERROR
  // An error beat is charged to the one live job that reads its address, and from then on
  // a burst of that job alone fails the run when its ARVALID rose more than ABORT_LAG
  // cycles after the error beat was taken, not counting the cycles between in which its
  // port held ARVALID high and ARREADY low. Addresses that two live jobs read, block
  // tables, per-token scales and merge jobs are not charged.
  //
  // A block-table error ends the job only where the walk reaches the entry, so it has no
  // bound in cycles. It bars instead, from the cycle its beat is taken, the spans of the
  // first entry of the beat that the job needs and of every later entry, K, V and scale
  // beats alike, as an out-of-pool entry does. A page that an earlier entry also names
  // keeps the reads of that entry. The error is charged only on the job's first read of
  // the beat, because a later pass reads the beat again while an earlier pass may still
  // read the pages past it.
  localparam int ABORT_LAG = 24;
  longint unsigned abort_jobs = 0;  // jobs charged with a read error
  longint unsigned abort_read_lag = 0;  // longest from an error to a later read of its job
  longint unsigned late_reads = 0;  // bursts past the bound
  longint unsigned ar_stalls[NUM_PORTS][$];  // cycles with ARVALID high and ARREADY low

  function automatic void note_ar_stall(int port);
    ar_stalls[port].push_back(cycle);
  endfunction

  // Stall cycles of the port after first and before last
  function automatic longint unsigned stalls_between(int port, longint unsigned first,
                                                     longint unsigned last);
    longint unsigned count = 0;
    for (int i = ar_stalls[port].size() - 1; i >= 0; i--) begin
      if (ar_stalls[port][i] <= first) break;
      if (ar_stalls[port][i] < last) count++;
    end
    return count;
  endfunction

  function automatic bit job_reads(job_pages job, int port, longint unsigned addr,
                                   longint unsigned bytes);
    longint unsigned last = addr + bytes - 1;
    longint unsigned pool = (port == 1) ? vpool_base : kpool_base;
    longint unsigned tag = (port == 1) ? V_KEY : 0;
    longint unsigned slice;
    if (port == 2) begin
      foreach (job.m_first[i]) if (addr <= job.m_last[i] && last >= job.m_first[i]) return 1'b1;
      return 1'b0;
    end
    if (job.slice_bytes == 0 || page_stride == 0 || addr < pool) return 1'b0;
    slice = region_base(pool, addr, page_stride, job.slice_bytes);
    return spans_holding(job, tag | slice, (addr - slice) / KV_READ_BEAT) != 0;
  endfunction

  // Position in live_jobs of the one job that reads the span, or -1.
  function automatic int sole_reader(int port, longint unsigned addr, longint unsigned bytes);
    int found = -1;
    foreach (live_jobs[i]) begin
      if (!job_reads(live_jobs[i], port, addr, bytes)) continue;
      if (found >= 0) return -1;
      found = i;
    end
    return found;
  endfunction

  function automatic bit in_table(job_pages job, longint unsigned addr, longint unsigned bytes);
    return addr <= job.m_last[0] && addr + bytes - 1 >= job.m_first[0];
  endfunction

  // The serial of each job's first read of each block-table beat, at its AR handshake
  function automatic void note_table_burst(longint serial, longint unsigned addr,
                                           int unsigned beats);
    longint unsigned beat;
    int owner;
    for (int unsigned b = 0; b < beats; b++) begin
      beat  = addr + b * MEM_BEAT_BYTES;
      owner = sole_reader(2, beat, MEM_BEAT_BYTES);
      if (owner < 0 || !in_table(live_jobs[owner], beat, MEM_BEAT_BYTES)) continue;
      if (!live_jobs[owner].table_reads.exists(beat >> 5)) begin
        live_jobs[owner].table_reads[beat>>5] = serial;
      end
    end
  endfunction

  function automatic void note_table_error(job_pages job, longint unsigned addr, longint serial);
    longint unsigned entry = (addr - job.m_first[0]) / 4;
    longint unsigned listed;
    if (!job.table_reads.exists(addr >> 5) || job.table_reads[addr>>5] != serial) return;
    if (entry < job.entry_first) entry = job.entry_first;
    if (entry > job.entry_last || entry >= job.entry_stop) return;
    if (job.entry_stop == NO_ENTRY) table_error_jobs++;
    listed = (job.entry_stop < job.entry_end) ? job.entry_stop : job.entry_end;
    if (entry < listed) table_barred_entries += listed - entry;
    job.entry_stop = entry;
    job.table_error_addr = addr;
    job.table_error_cycle = cycle;
    $display(
        "hbm: block-table beat %h of job %0d gets the error in cycle %0d, entries %0d on barred",
        addr, job.index, cycle, entry);
  endfunction

  function automatic string table_error_reason(job_pages job, longint unsigned entry,
                                               longint unsigned page);
    string error = $sformatf(
        "beat %h taken in cycle %0d", job.table_error_addr, job.table_error_cycle
    );
    string where = $sformatf("of page %0d, entry %0d of job %0d", page, entry, job.index);
    return $sformatf(
        "%s, read in cycle %0d past its block-table error (%s, entries %0d on)",
        where,
        cycle,
        error,
        job.entry_stop
    );
  endfunction

  function automatic string note_table_read(string what, string reason);
    if (table_barred_reads == 0) first_table_read = {what, " ", reason};
    table_barred_reads++;
    return reason;
  endfunction

  function automatic void note_read_error(int port, longint unsigned addr, longint unsigned bytes,
                                          longint serial = -1);
    int owner = sole_reader(port, addr, bytes);
    if (owner < 0) return;
    if (port == 2 && in_table(live_jobs[owner], addr, bytes)) begin
      note_table_error(live_jobs[owner], addr, serial);
      return;
    end
    if (live_jobs[owner].fault_cycle >= 0) return;
    live_jobs[owner].fault_cycle = longint'(cycle);
    abort_jobs++;
  endfunction

  function automatic void check_late_read(int port, longint unsigned addr, int unsigned beats,
                                          longint unsigned beat_bytes, longint unsigned since);
    int owner;
    longint unsigned lag;
    bit any = 1'b0;
    foreach (live_jobs[i]) if (live_jobs[i].fault_cycle >= 0) any = 1'b1;
    if (!any) return;
    for (int unsigned b = 0; b < beats; b++) begin
      owner = sole_reader(port, addr + b * beat_bytes, beat_bytes);
      if (owner < 0 || live_jobs[owner].fault_cycle < 0) continue;
      if (since <= longint'(live_jobs[owner].fault_cycle)) continue;
      lag = since - live_jobs[owner].fault_cycle;
      lag -= stalls_between(port, live_jobs[owner].fault_cycle, since);
      if (lag > abort_read_lag) abort_read_lag = lag;
      if (lag > ABORT_LAG) begin
        if (late_reads == 0) begin
          $error("%s read at %h for job %0d presented %0d cycles after its read error",
                 port == 0 ? "K" : port == 1 ? "V" : "M", addr, live_jobs[owner].index, lag);
        end
        late_reads++;
      end
      return;
    end
  endfunction

  // One 32-byte beat of a per-token or block-scale read on the M port, charged like a K
  // or V beat to the oldest job whose scale runs hold it, K array first. Returns an empty
  // string or the reason it may not be read.
  function automatic string charge_scale_read(longint unsigned addr);
    longint unsigned run;
    longint unsigned base;
    longint unsigned tag;
    longint unsigned barred;
    int unsigned allowed;
    bit stopped = 1'b0;
    string again = "";
    string outside = "";
    string past_error = "";
    if (scale_stride == 0) return "with SCALE_STRIDE 0";
    foreach (live_jobs[i]) begin
      job_pages job = live_jobs[i];
      if (job.run_bytes == 0) continue;
      for (int side = 0; side < 2; side++) begin
        base = (side == 0) ? kscale_base : vscale_base;
        tag  = (side == 0) ? S_KEY : S_KEY | V_KEY;
        if (addr < base) continue;
        run = region_base(base, addr, scale_stride, job.run_bytes);
        if (!job.spans.exists(tag | run)) continue;
        allowed =
            entries_holding(job, tag | run, (addr - run) / SCALE_READ_BEAT, job.entry_stop, barred);
        if (job.entry_stop != NO_ENTRY) stopped = 1'b1;
        if (allowed == 0 && barred == NO_ENTRY) begin
          if (outside == "") outside = $sformatf("outside the scale spans of job %0d", job.index);
          continue;
        end
        if (!job.reads.exists(tag | addr)) job.reads[tag|addr] = 0;
        if (job.reads[tag|addr] < allowed) begin
          job.reads[tag|addr]++;
          if (stopped) table_checked_beats++;
          return "";
        end
        if (barred != NO_ENTRY && past_error == "") begin
          past_error = table_error_reason(job, barred, (run - base) / scale_stride);
        end else if (again == "") begin
          again = $sformatf("scale read again by job %0d", job.index);
        end
      end
    end
    if (stopped) table_checked_beats++;
    if (past_error != "") return note_table_read($sformatf("scale beat %h", addr), past_error);
    if (again != "") return again;
    if (outside != "") begin
      span_reads++;
      return outside;
    end
    return "scale read with no job in flight needing it";
  endfunction

endpackage
