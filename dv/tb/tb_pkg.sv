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
  longint unsigned err_lo[$];
  longint unsigned err_hi[$];
  logic [1:0] err_resp[$];
  bit err_is_write[$];

  // Response for a burst of the given byte span, OKAY when no range touches it.
  function automatic logic [1:0] lookup_resp(longint unsigned addr, longint unsigned bytes,
                                             bit is_write);
    longint unsigned last = addr + bytes - 1;
    for (int i = 0; i < err_lo.size(); i++) begin
      if (err_is_write[i] == is_write && addr <= err_hi[i] && last >= err_lo[i]) begin
        return err_resp[i];
      end
    end
    return 2'b00;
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

  // Completion ring as the host programmed it, for the completion time stamp.
  longint unsigned cring_base = 0;
  int unsigned cring_log2 = 0;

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

  // POOLS AS PROGRAMMED
  longint unsigned kpool_base = 0;
  longint unsigned vpool_base = 0;
  longint unsigned pool_pages = 0;
  longint unsigned page_stride = 0;

  // PAGES OF THE JOBS IN FLIGHT
  // Every submitted job lists the page slices it may read, from its descriptor and block
  // table, and lives until its completion entry is written. Each K or V beat is charged to
  // the oldest live job that needs its slice and has not read it yet. Job intervals are
  // ordered at both ends, so this fails only when no assignment of the reads to the jobs
  // exists, that is when some job read a beat twice or a beat no job needs.
  localparam int KV_READ_BEAT = 128;
  localparam longint unsigned V_KEY = 64'h1 << 62;  // marks V slices and beats in the keys

  class job_pages;
    logic [15:0] index;
    longint unsigned slice_bytes;
    int unsigned needed[longint unsigned];  // slice base to block-table entries naming it
    int unsigned reads[longint unsigned];  // beat address to reads charged to the job
  endclass

  job_pages live_jobs[$];
  longint unsigned double_reads = 0;
  string first_double_read = "";

  function automatic longint unsigned field(logic [511:0] desc, int word, int lsb, int width);
    return longint'((desc[32*word+:32] >> lsb) & ((64'd1 << width) - 1));
  endfunction

  // Keys the job may read: whole slices of its KV heads in every page that holds a key of
  // one of its rows. Descriptors that parse must reject get none. A tree job may read
  // every page from its lower bound to LENGTH - 1, whatever its bitmaps name.
  function automatic void job_submit(logic [15:0] index, logic [511:0] desc);
    job_pages job = new();
    longint unsigned opcode = field(desc, 0, 0, 4);
    longint unsigned dtype = field(desc, 0, 4, 2);
    longint unsigned head_dim = field(desc, 0, 8, 2);
    longint unsigned page_code = field(desc, 0, 10, 2);
    longint unsigned tokens = field(desc, 0, 20, 4);
    longint unsigned kv_heads = field(desc, 0, 24, 7);
    longint unsigned length = field(desc, 1, 0, 24);
    longint unsigned qpos = field(desc, 2, 0, 24);
    longint unsigned window = field(desc, 3, 0, 24);
    longint unsigned part_pages = field(desc, 4, 0, 16);
    longint unsigned part_count = field(desc, 4, 16, 16);
    longint unsigned part_first = field(desc, 5, 0, 16);
    longint unsigned kv_first = field(desc, 7, 0, 6);
    longint unsigned tree_size = field(desc, 7, 8, 7);
    bit tree = (opcode inside {2, 3}) && tree_size != 0;
    longint unsigned bt_addr = longint'(desc[256+:64]);
    longint unsigned page_size;
    longint unsigned first;
    longint unsigned last;
    longint unsigned low;
    longint unsigned high;
    longint unsigned page;
    longint unsigned base;
    logic [31:0] entry;

    job.index = index;
    live_jobs.push_back(job);
    if (!(opcode inside {1, 2, 3}) || dtype > 2 || head_dim > 2 || page_code > 2 || length == 0)
      return;
    if ((opcode == 2 || tree) && (tokens == 0 || qpos + tokens > length)) return;
    if (tree && (tree_size > 64 || tree_size > length || qpos + tree_size < length)) return;
    if (tree && window != 0 && window <= 64) return;
    if (opcode == 1 && tree_size != 0) return;
    page_size = 64'd16 << page_code;
    job.slice_bytes = page_size * (64'd64 << head_dim) * (dtype == 0 ? 2 : 1);

    // key range of the rows
    if (tree) begin
      last  = length - 1;
      first = length - tree_size;
    end else begin
      last  = (opcode == 2) ? qpos + tokens - 1 : length - 1;
      first = (opcode == 2) ? qpos : length - 1;
    end
    low = (window != 0 && first + 1 > window) ? first + 1 - window : 0;
    high = last;
    if (opcode == 3) begin
      if (part_pages == 0 || part_count == 0) return;
      if (low < part_first * part_pages * page_size) low = part_first * part_pages * page_size;
      if (high > (part_first + part_count) * part_pages * page_size - 1) begin
        high = (part_first + part_count) * part_pages * page_size - 1;
      end
    end
    if (low > high) return;

    // slices of the pages in range
    for (longint unsigned e = low / page_size; e <= high / page_size; e++) begin
      entry = mem_read(bt_addr + 4 * e) >> (8 * ((bt_addr + 4 * e) % MEM_BEAT_BYTES));
      page  = longint'(entry);
      if (page >= pool_pages) continue;
      for (longint unsigned h = kv_first; h < kv_first + kv_heads; h++) begin
        base = page * page_stride + h * job.slice_bytes;
        if (job.needed.exists(kpool_base + base)) job.needed[kpool_base+base]++;
        else job.needed[kpool_base+base] = 1;
        if (job.needed.exists(V_KEY | (vpool_base + base))) job.needed[V_KEY|(vpool_base+base)]++;
        else job.needed[V_KEY|(vpool_base+base)] = 1;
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

  // One K or V beat read. Returns an empty string or the reason it may not be read.
  function automatic string charge_read(bit is_v, longint unsigned addr);
    longint unsigned pool = is_v ? vpool_base : kpool_base;
    longint unsigned tag = is_v ? V_KEY : 0;
    longint unsigned offset;
    longint unsigned slice;
    string again = "";
    if (addr < pool || page_stride == 0) return "outside the pool";
    offset = addr - pool;
    foreach (live_jobs[i]) begin
      job_pages job = live_jobs[i];
      if (job.slice_bytes == 0) continue;
      slice = tag | (pool + offset / page_stride * page_stride +
                     offset % page_stride / job.slice_bytes * job.slice_bytes);
      if (!job.needed.exists(slice)) continue;
      if (!job.reads.exists(tag | addr)) job.reads[tag|addr] = 0;
      if (job.reads[tag|addr] < job.needed[slice]) begin
        job.reads[tag|addr]++;
        return "";
      end
      if (again == "") again = $sformatf("read again by job %0d", job.index);
    end
    return (again != "") ? again : "read with no job in flight needing its page";
  endfunction

endpackage
