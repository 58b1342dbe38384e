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
  longint unsigned reread_beats = 0;  // K and V beats read a second time
  longint unsigned recovery_cycles = 0;  // longest gap after an entry with its error bit
  longint last_entry_cycle = -1;
  bit last_entry_error = 1'b0;
  longint unsigned k_bursts = 0;
  longint unsigned v_bursts = 0;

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

endpackage
