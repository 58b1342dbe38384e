// Unit testbench of hh_kvf: page stream in, AXI memories with reordering, keys checked out.
`timescale 1ns / 1ps

module tb;

  localparam int NUM_ROWS = 8;
  localparam int DOT_WIDTH = 128;
  localparam int CHUNK_W = DOT_WIDTH * 16;
  localparam int V_DELAY = 25;  // hh_pipe.vh
  localparam int ROPE_LAT = 12;
  localparam int LOGIT_LAT = 12;

  // FIELD POSITIONS (hh_stream.vh)
  localparam int KIND_DATA = 0;
  localparam int KIND_START = 1;
  localparam int KIND_END = 2;
  localparam int KIND_JOB_END = 3;
  localparam int PG_KIND_LSB = 0;
  localparam int PG_TAG_LSB = 2;
  localparam int PG_PAGE_LSB = 4;
  localparam int PG_TFIRST_LSB = 36;
  localparam int PG_TLAST_LSB = 42;
  localparam int PG_KPOS_LSB = 48;
  localparam int PAGE_ENTRY_W = 72;
  localparam int R_TAG_LSB = 0;
  localparam int R_DTYPE_LSB = 5;
  localparam int R_SMODE_LSB = 7;
  localparam int R_HD_LSB = 9;
  localparam int R_PS_LSB = 11;
  localparam int R_KVH_LSB = 21;
  localparam int R_TREE_BIT = 715;
  localparam int R_RMODE_LSB = 853;
  localparam int R_BFMT_LSB = 905;
  localparam int R_SOFTCAP_BIT = 907;
  localparam int R_ALIBI_BIT = 908;
  localparam int REC_W = 981;

  // CACHE LAYOUT CODES
  localparam int DTYPE_BF16 = 0;
  localparam int DTYPE_FP8 = 1;
  localparam int DTYPE_INT8 = 2;
  localparam int DTYPE_FP4 = 3;
  localparam int BFMT_MX = 0;
  localparam int BFMT_NV = 1;
  localparam int SMODE_NONE = 0;
  localparam int SMODE_HEAD = 1;
  localparam int SMODE_TOKEN = 2;

  // MEMORY MAP
  localparam longint unsigned KPOOL_BASE = 48'h0010_0000_0000;
  localparam longint unsigned VPOOL_BASE = 48'h0020_0000_0000;
  localparam longint unsigned KSCALE_BASE = 48'h0030_0000_0000;
  localparam longint unsigned VSCALE_BASE = 48'h0031_0000_0000;
  localparam longint unsigned PAGE_STRIDE = 64'h4_0000;  // 256 KB
  localparam longint unsigned SCALE_STRIDE = 64'h1060;  // not a 4 KB multiple on purpose
  localparam int POOL_PAGES = 2048;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5 clk = !clk;
  longint unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // DUT PORTS
  logic [3:0] cmd_abort;
  logic seq_kvf_rec_valid;
  logic kvf_rec_pop;
  logic [REC_W-1:0] seq_kvf_rec;
  logic bt_page_valid;
  logic kvf_page_ready;
  logic [PAGE_ENTRY_W-1:0] bt_page;
  logic kvf_k_arvalid, kg_arready, kg_rvalid, kvf_k_rready, kg_rlast;
  logic [47:0] kvf_k_araddr;
  logic [4:0] kvf_k_arid, kg_rid;
  logic [7:0] kvf_k_arlen;
  logic [1023:0] kg_rdata;
  logic [1:0] kg_rresp;
  logic kvf_v_arvalid, vg_arready, vg_rvalid, kvf_v_rready, vg_rlast;
  logic [47:0] kvf_v_araddr;
  logic [4:0] kvf_v_arid, vg_rid;
  logic [7:0] kvf_v_arlen;
  logic [1023:0] vg_rdata;
  logic [1:0] vg_rresp;
  logic kvf_m_arvalid, mp_kvf_arready, mp_kvf_rvalid, mp_kvf_rlast;
  logic [47:0] kvf_m_araddr;
  logic [7:0] kvf_m_arlen;
  logic [255:0] mp_kvf_rdata;
  logic [1:0] mp_kvf_rresp;
  logic deq_q_loaded;
  logic out_release;
  logic kvf_k_valid, kvf_k_chunk, kvf_k_last;
  logic [1:0] kvf_k_kind, kvf_k_tag;
  logic [23:0] kvf_k_pos;
  logic [CHUNK_W-1:0] kvf_k_data;
  logic [31:0] kvf_k_scale;
  logic [63:0] kvf_k_bscale;
  logic kvf_v_valid, kvf_v_chunk;
  logic [CHUNK_W-1:0] kvf_v_data;
  logic [31:0] kvf_v_scale;
  logic [63:0] kvf_v_bscale;
  logic kvf_fault_valid;
  logic [1:0] kvf_fault_tag;
  logic [7:0] kvf_fault_code;
  logic [5:0] kvf_outst_k, kvf_outst_v;

  hh_kvf #(
      .NUM_ROWS (NUM_ROWS),
      .DOT_WIDTH(DOT_WIDTH)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .cmd_abort        (cmd_abort),
      .cmd_kpool_base   (KPOOL_BASE[47:0]),
      .cmd_vpool_base   (VPOOL_BASE[47:0]),
      .cmd_page_stride  (PAGE_STRIDE[31:0]),
      .cmd_kscale_base  (KSCALE_BASE[47:0]),
      .cmd_vscale_base  (VSCALE_BASE[47:0]),
      .cmd_scale_stride (SCALE_STRIDE[31:0]),
      .seq_kvf_rec_valid(seq_kvf_rec_valid),
      .kvf_rec_pop      (kvf_rec_pop),
      .seq_kvf_rec      (seq_kvf_rec),
      .bt_page_valid    (bt_page_valid),
      .kvf_page_ready   (kvf_page_ready),
      .bt_page          (bt_page),
      .kvf_k_arvalid    (kvf_k_arvalid),
      .kg_arready       (kg_arready),
      .kvf_k_araddr     (kvf_k_araddr),
      .kvf_k_arid       (kvf_k_arid),
      .kvf_k_arlen      (kvf_k_arlen),
      .kg_rvalid        (kg_rvalid),
      .kvf_k_rready     (kvf_k_rready),
      .kg_rid           (kg_rid),
      .kg_rdata         (kg_rdata),
      .kg_rresp         (kg_rresp),
      .kg_rlast         (kg_rlast),
      .kvf_v_arvalid    (kvf_v_arvalid),
      .vg_arready       (vg_arready),
      .kvf_v_araddr     (kvf_v_araddr),
      .kvf_v_arid       (kvf_v_arid),
      .kvf_v_arlen      (kvf_v_arlen),
      .vg_rvalid        (vg_rvalid),
      .kvf_v_rready     (kvf_v_rready),
      .vg_rid           (vg_rid),
      .vg_rdata         (vg_rdata),
      .vg_rresp         (vg_rresp),
      .vg_rlast         (vg_rlast),
      .kvf_m_arvalid    (kvf_m_arvalid),
      .mp_kvf_arready   (mp_kvf_arready),
      .kvf_m_araddr     (kvf_m_araddr),
      .kvf_m_arlen      (kvf_m_arlen),
      .mp_kvf_rvalid    (mp_kvf_rvalid),
      .mp_kvf_rdata     (mp_kvf_rdata),
      .mp_kvf_rresp     (mp_kvf_rresp),
      .mp_kvf_rlast     (mp_kvf_rlast),
      .deq_q_loaded     (deq_q_loaded),
      .out_release      (out_release),
      .kvf_k_valid      (kvf_k_valid),
      .kvf_k_kind       (kvf_k_kind),
      .kvf_k_tag        (kvf_k_tag),
      .kvf_k_pos        (kvf_k_pos),
      .kvf_k_chunk      (kvf_k_chunk),
      .kvf_k_last       (kvf_k_last),
      .kvf_k_data       (kvf_k_data),
      .kvf_k_scale      (kvf_k_scale),
      .kvf_k_bscale     (kvf_k_bscale),
      .kvf_v_valid      (kvf_v_valid),
      .kvf_v_chunk      (kvf_v_chunk),
      .kvf_v_data       (kvf_v_data),
      .kvf_v_scale      (kvf_v_scale),
      .kvf_v_bscale     (kvf_v_bscale),
      .kvf_fault_valid  (kvf_fault_valid),
      .kvf_fault_tag    (kvf_fault_tag),
      .kvf_fault_code   (kvf_fault_code),
      .kvf_outst_k      (kvf_outst_k),
      .kvf_outst_v      (kvf_outst_v)
  );

  // ERROR COUNT
  int errors = 0;
  task automatic fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
  endtask

  // PAGE CONTENTS
  // Pools and scale arrays hold a fixed hash of the byte address, as if the
  // bench had written them before the run.
  function automatic logic [31:0] mem_word(longint unsigned addr);
    logic [63:0] x;
    x = addr ^ 64'h9E37_79B9_7F4A_7C15;
    x = (x ^ (x >> 29)) * 64'hBF58_476D_1CE4_E5B9;
    x = (x ^ (x >> 32)) * 64'h94D0_49BB_1331_11EB;
    return x[31:0] ^ x[63:32];
  endfunction

  function automatic logic [1023:0] mem_beat(longint unsigned addr);
    logic [1023:0] beat;
    for (int w = 0; w < 32; w++) beat[w*32+:32] = mem_word(addr + 4 * w);
    return beat;
  endfunction

  function automatic logic [7:0] mem_byte(longint unsigned addr);
    logic [31:0] word = mem_word(addr & ~64'd3);
    return word[8*(addr%4)+:8];
  endfunction

  function automatic logic [255:0] mem_mbeat(longint unsigned addr);
    logic [255:0] beat;
    for (int w = 0; w < 8; w++) beat[w*32+:32] = mem_word(addr + 4 * w);
    return beat;
  endfunction

  // TEST SETTINGS
  string test_name;
  int lat_min = 20;
  int lat_max = 80;
  int gap_pct = 10;  // RVALID gaps
  int arready_pct = 80;
  int order_mode = 0;  // 0 random, 1 every beat interleaved, 2 reverse ID order, 3 earliest due
  int stall_pct = 10;  // page stream gaps
  int timeout_cycles = 200000;
  bit early_release = 1'b0;
  int resets_done = 0;
  int jobs_flushed = 0;  // jobs begun before the last reset
  bit debug = 1'b0;

  // LATENCY DROP SETTINGS
  localparam int SLOW_MIN = 200;
  localparam int SLOW_MAX = 400;
  localparam int DROP_FIRST_KEY = 4096;
  localparam int DROP_PERIOD = 1024;
  localparam int DROP_KEYS = 512;
  localparam int DROP_COUNT = 4;

  int drops = 0;  // fast windows begun
  int parked_seen[2] = '{0, 0};  // the ports' own count of beats held, for comparison

  localparam int ROB_BEATS = 512;
  localparam int REUSE_MARGIN = 12;
  localparam int REUSE_GOAL = 24;  // K and V beats each

  typedef struct {
    int port;
    int key;
    longint unsigned taken;
  } reuse_t;

  bit count_reuse = 1'b0;
  int beat_serial[longint unsigned];  // by offset in the pool
  int beat_last_key[$];
  longint unsigned key_left[$];  // cycle each key's last K chunk left
  reuse_t reuse_open[$];
  int reused_unread[2] = '{0, 0};

  // JOBS, PASSES AND PAGES
  typedef struct {
    int kind;
    int tag;
    int job;
    int pass;
    longint unsigned page;
    int tfirst;
    int tlast;
    int kpos;
  } item_t;

  typedef struct {
    int dtype;
    int hd;
    int ps;
    int smode;
    int bfmt;
    int kvh;
    int tag;
    int job;
    int rmode;
    bit tree;
    bit softcap;
    bit alibi;
  } pass_t;

  typedef struct {
    int kind;
    int tag;
    int job;
    int pass;
    int pos;
    longint unsigned page;
    int token;
  } key_t;

  pass_t passes[$];
  item_t stream[$];
  key_t expected[$];
  int job_tag[$];
  int job_abort_key[$];  // abort when this many keys of the job have left, -1 none
  bit job_abort_full[$];  // and only with every K ID outstanding
  int job_abort_outst[$];  // K bursts outstanding when the abort was raised
  int job_abort_reads[$];  // and only with this many of its own bursts outstanding
  int job_latency[$];  // fixed memory latency of the job's reads, -1 for the drawn one
  int job_outst[$];  // reads of the job the memories still owe
  bit err_sent[$];
  int fault_count[$];
  int job_err_port[$];  // -1 none, 0 K, 1 V, 2 K scale, 3 V scale
  bit job_aborted[$];
  bit job_done[$];
  longint unsigned job_abort_seen_at[$];
  int job_keys_out[$];
  int tag_job[4];
  int num_jobs = 0;
  int total_keys = 0;

  // Page numbers are drawn without repeats, so every read maps to one job.
  bit page_used[POOL_PAGES];
  int page_job[POOL_PAGES];

  int fixed_page = -1;  // next page and KV head, for a directed case
  int fixed_kvh = -1;

  function automatic longint unsigned draw_page(int job);
    int p;
    if (fixed_page >= 0 && !page_used[fixed_page]) p = fixed_page;
    else do p = $urandom_range(0, POOL_PAGES - 1); while (page_used[p]);
    page_used[p] = 1'b1;
    page_job[p]  = job;
    return p;
  endfunction

  // A token of the slice is d x element bytes, and an FP4 element half a byte.
  function automatic int token_log2(int dtype, int hd);
    return 6 + hd + ((dtype == DTYPE_BF16) ? 1 : 0) - ((dtype == DTYPE_FP4) ? 1 : 0);
  endfunction

  // Scale bytes of a token in the scale arrays: FP32 per-token scales, or B block
  // scales of FP4, d / 32 with MX and d / 16 with NV. Zero when the pass reads none.
  function automatic int scale_bytes(pass_t p);
    if (p.dtype == DTYPE_FP4) return (64 << p.hd) / ((p.bfmt == BFMT_NV) ? 16 : 32);
    return (p.smode == SMODE_TOKEN) ? 4 : 0;
  endfunction

  function automatic int slice_bytes(pass_t ps_rec);
    return (16 << ps_rec.ps) << token_log2(ps_rec.dtype, ps_rec.hd);
  endfunction

  function automatic int key_beats(pass_t p);
    int b = (1 << token_log2(p.dtype, p.hd)) / 128;
    return (b == 0) ? 1 : b;
  endfunction

  function automatic bit key_two_chunks(pass_t p);
    return p.hd == 2;
  endfunction

  // A pass's keys take the long path of hh_rope with RoPE and in a tree with
  // ALiBi, and its scores the long path of hh_logit with soft cap or ALiBi. Each
  // long path adds its latency to the V delay.
  function automatic bit rope_long(pass_t p);
    return (p.rmode != 0) || (p.tree && p.alibi);
  endfunction

  function automatic bit logit_long(pass_t p);
    return p.softcap || p.alibi;
  endfunction

  function automatic int v_delay(pass_t p);
    return V_DELAY + (rope_long(p) ? ROPE_LAT : 0) + (logit_long(p) ? LOGIT_LAT : 0);
  endfunction

  // One pass over keys first to last of the sequence.
  task automatic add_pass(int job, int dtype, int hd, int ps, int smode, int first, int last,
                          int bfmt = 0, int rmode = 0, bit tree = 1'b0, bit softcap = 1'b0,
                          bit alibi = 1'b0);
    pass_t p;
    item_t it;
    key_t k;
    int size = 16 << ps;
    int max_kvh;
    p.dtype = dtype;
    p.hd = hd;
    p.ps = ps;
    p.smode = smode;
    p.bfmt = (dtype == DTYPE_FP4) ? bfmt : 0;
    p.tag = job_tag[job];
    p.job = job;
    p.rmode = rmode;
    p.tree = tree;
    p.softcap = softcap;
    p.alibi = alibi;
    max_kvh = PAGE_STRIDE / slice_bytes(p) - 1;
    if (scale_bytes(p) != 0 && (SCALE_STRIDE / (size * scale_bytes(p)) - 1) < max_kvh) begin
      max_kvh = SCALE_STRIDE / (size * scale_bytes(p)) - 1;
    end
    if (max_kvh > 63) max_kvh = 63;
    p.kvh = (fixed_kvh >= 0) ? fixed_kvh : $urandom_range(0, max_kvh);
    passes.push_back(p);

    it = '{
        kind: KIND_START,
        tag: p.tag,
        job: job,
        pass: passes.size() - 1,
        page: 0,
        tfirst: 0,
        tlast: 0,
        kpos: 0
    };
    stream.push_back(it);
    k = '{
        kind: KIND_START,
        tag: p.tag,
        job: job,
        pass: passes.size() - 1,
        pos: 0,
        page: 0,
        token: 0
    };
    expected.push_back(k);
    for (int e = first / size; e <= last / size; e++) begin
      it.kind   = KIND_DATA;
      it.page   = draw_page(job);
      it.tfirst = (e == first / size) ? first % size : 0;
      it.tlast  = (e == last / size) ? last % size : size - 1;
      it.kpos   = e * size + it.tfirst;
      stream.push_back(it);
      need_scales(p, it.page, it.tfirst, it.tlast);
      for (int t = it.tfirst; t <= it.tlast; t++) begin
        k = '{
            kind: KIND_DATA,
            tag: p.tag,
            job: job,
            pass: passes.size() - 1,
            pos: e * size + t,
            page: it.page,
            token: t
        };
        expected.push_back(k);
        total_keys++;
      end
    end
    it = '{
        kind: KIND_END,
        tag: p.tag,
        job: job,
        pass: passes.size() - 1,
        page: 0,
        tfirst: 0,
        tlast: 0,
        kpos: 0
    };
    stream.push_back(it);
    k.kind = KIND_END;
    expected.push_back(k);
  endtask

  function automatic int new_job(int abort_key, int err_port, bit abort_full = 1'b0,
                                 int abort_reads = 0, int latency = -1);
    job_tag.push_back(num_jobs % 4);
    job_abort_reads.push_back(abort_reads);
    job_latency.push_back(latency);
    job_abort_seen_at.push_back(0);
    job_keys_out.push_back(0);
    job_outst.push_back(0);
    err_sent.push_back(1'b0);
    fault_count.push_back(0);
    job_abort_key.push_back(abort_key);
    job_abort_full.push_back(abort_full);
    job_abort_outst.push_back(-1);
    job_err_port.push_back(err_port);
    job_aborted.push_back(1'b0);
    job_done.push_back(1'b0);
    num_jobs++;
    return num_jobs - 1;
  endfunction

  task automatic end_job(int job);
    item_t it;
    key_t  k;
    it = '{
        kind: KIND_JOB_END,
        tag: job_tag[job],
        job: job,
        pass: -1,
        page: 0,
        tfirst: 0,
        tlast: 0,
        kpos: 0
    };
    stream.push_back(it);
    k = '{
        kind: KIND_JOB_END,
        tag: job_tag[job],
        job: job,
        pass: -1,
        pos: 0,
        page: 0,
        token: 0
    };
    expected.push_back(k);
  endtask

  // EXPECTED DATA
  function automatic longint unsigned token_addr(longint unsigned base, pass_t p,
                                                 longint unsigned page, int token);
    return base + page * PAGE_STRIDE + p.kvh * slice_bytes(p) +
        (token << token_log2(p.dtype, p.hd));
  endfunction

  // An FP4 chunk holds element i's code in bits 16 i + 3 to 16 i, element 2 j in
  // bits 3:0 of key byte j and element 2 j + 1 in bits 7:4.
  function automatic logic [CHUNK_W-1:0] expect_chunk(longint unsigned base, pass_t p,
                                                      longint unsigned page, int token, int chunk);
    logic [CHUNK_W-1:0] data = '0;
    longint unsigned addr = token_addr(base, p, page, token);
    int bytes = 1 << token_log2(p.dtype, p.hd);
    int chunk_bytes = (p.dtype == DTYPE_BF16) ? 256 : (p.dtype == DTYPE_FP4) ? 64 : 128;
    int n = (bytes < chunk_bytes) ? bytes : chunk_bytes;
    if (p.dtype == DTYPE_FP4) begin
      for (int i = 0; i < 2 * n; i++) begin
        logic [7:0] b = mem_byte(addr + chunk * chunk_bytes + i / 2);
        data[16*i+:4] = (i % 2) ? b[7:4] : b[3:0];
      end
      return data;
    end
    for (int w = 0; w < n / 4; w++) begin
      data[w*32+:32] = mem_word(addr + chunk * chunk_bytes + 4 * w);
    end
    return data;
  endfunction

  function automatic longint unsigned scale_addr(longint unsigned base, pass_t p,
                                                 longint unsigned page, int token);
    return base + page * SCALE_STRIDE + ((p.kvh * (16 << p.ps)) + token) * scale_bytes(p);
  endfunction

  function automatic logic [31:0] expect_scale(longint unsigned base, pass_t p,
                                               longint unsigned page, int token);
    if (p.dtype == DTYPE_FP4 || p.smode != SMODE_TOKEN) return 32'd0;
    return mem_word(scale_addr(base, p, page, token));
  endfunction

  // Byte b of a chunk's block-scale word scales its elements 32 b (MX) or 16 b (NV)
  // onward. At d = 256 chunk 1 starts at element 128, so it takes the upper half of
  // the token's bytes.
  function automatic logic [63:0] expect_bscale(longint unsigned base, pass_t p,
                                                longint unsigned page, int token, int chunk);
    logic [63:0] word = '0;
    int n;
    if (p.dtype != DTYPE_FP4) return word;
    n = (p.hd == 2) ? scale_bytes(p) / 2 : scale_bytes(p);
    for (int b = 0; b < n; b++) begin
      word[8*b+:8] = mem_byte(scale_addr(base, p, page, token) + chunk * n + b);
    end
    return word;
  endfunction

  // SCALE BEATS A PASS NEEDS
  // Each 32-byte scale beat that holds a needed token's scales is read exactly
  // once, and no other.
  int scale_need[longint unsigned];  // beat address, with bit 60 for V, to its job
  bit scale_got[longint unsigned];
  int scale_reads = 0;
  int scale_bursts_cut = 0;
  int scale_run_beats[int];  // runs seen, by length in beats

  function automatic void need_scales(pass_t p, longint unsigned page, int tfirst, int tlast);
    longint unsigned first;
    longint unsigned last;
    if (scale_bytes(p) == 0) return;
    for (int v = 0; v < 2; v++) begin
      first = scale_addr(v ? VSCALE_BASE : KSCALE_BASE, p, page, tfirst) & ~64'd31;
      last  = scale_addr(v ? VSCALE_BASE : KSCALE_BASE, p, page, tlast) & ~64'd31;
      for (longint unsigned a = first; a <= last; a += 32) begin
        scale_need[(longint'(v)<<60)|a] = p.job;
      end
      if (v == 0) scale_run_beats[int'((last-first)/32)+1]++;
    end
  endfunction

  // PASS RECORDS
  int rec_next = 0;
  always_comb begin
    seq_kvf_rec = '0;
    seq_kvf_rec_valid = (rec_next < passes.size());
    if (seq_kvf_rec_valid) begin
      seq_kvf_rec[R_TAG_LSB+:2] = passes[rec_next].tag;
      seq_kvf_rec[R_DTYPE_LSB+:2] = passes[rec_next].dtype;
      seq_kvf_rec[R_SMODE_LSB+:2] = passes[rec_next].smode;
      seq_kvf_rec[R_HD_LSB+:2] = passes[rec_next].hd;
      seq_kvf_rec[R_PS_LSB+:2] = passes[rec_next].ps;
      seq_kvf_rec[R_KVH_LSB+:6] = passes[rec_next].kvh;
      seq_kvf_rec[R_BFMT_LSB+:2] = passes[rec_next].bfmt;
      seq_kvf_rec[R_RMODE_LSB+:2] = passes[rec_next].rmode;
      seq_kvf_rec[R_TREE_BIT] = passes[rec_next].tree;
      seq_kvf_rec[R_SOFTCAP_BIT] = passes[rec_next].softcap;
      seq_kvf_rec[R_ALIBI_BIT] = passes[rec_next].alibi;
    end
  end

  // QUERY CREDITS
  // One credit per pass, in order, some cycles after its record is popped.
  // Two query banks: pass n loads only after the END of pass n - 2 has left.
  longint unsigned credit_due[$];
  int credits_sent = 0;
  int ends_out = 0;
  always @(posedge clk) begin
    if (rst_n && kvf_rec_pop) begin
      credit_due.push_back(cycle + $urandom_range(1, 30));
      rec_next <= rec_next + 1;
    end
    deq_q_loaded <= 1'b0;
    if (credit_due.size() > 0 && credit_due[0] <= cycle && credits_sent < ends_out + 2) begin
      deq_q_loaded <= 1'b1;
      credits_sent++;
      void'(credit_due.pop_front());
    end
  end

  // PAGE STREAM
  // A job is fed only after the last job on its tag has left, as tags are reused.
  int stream_next = 0;
  bit tag_live[4];
  always @(posedge clk) begin
    if (!rst_n) begin
      bt_page_valid <= 1'b0;
    end else if (!bt_page_valid || kvf_page_ready) begin
      bt_page_valid <= 1'b0;
      if (stream_next < stream.size() && $urandom_range(0, 99) >= stall_pct) begin
        item_t it;
        bit first_of_job;
        it = stream[stream_next];
        first_of_job = (stream_next == 0) || (stream[stream_next-1].kind == KIND_JOB_END);
        if (!(first_of_job && tag_live[it.tag])) begin
          if (first_of_job) begin
            tag_live[it.tag] = 1'b1;
            tag_job[it.tag]  = it.job;
          end
          bt_page_valid <= 1'b1;
          bt_page <= '0;
          bt_page[PG_KIND_LSB+:2] <= it.kind;
          bt_page[PG_TAG_LSB+:2] <= it.tag;
          bt_page[PG_PAGE_LSB+:32] <= it.page;
          bt_page[PG_TFIRST_LSB+:6] <= it.tfirst;
          bt_page[PG_TLAST_LSB+:6] <= it.tlast;
          bt_page[PG_KPOS_LSB+:24] <= it.kpos;
          stream_next++;
        end
      end
    end
  end

  // AXI K AND V MEMORIES
  typedef struct {
    int id;
    longint unsigned addr;
    int len;
    int sent;
    longint unsigned due;
    logic [1:0] resp;
    longint unsigned serial;
  } burst_t;

  burst_t kv_pending[2][$];
  bit kv_id_busy[2][32];
  longint unsigned kv_serial = 0;
  int kv_current[2] = '{-1, -1};
  int kv_rotate[2] = '{0, 0};
  longint unsigned kv_last_serial[2] = '{0, 0};
  longint unsigned ar_shown[3];  // cycle a request was first presented
  int rready_low[2] = '{0, 0};
  int collisions[2] = '{0, 0};
  int scale_splits = 0;
  longint unsigned first_beat_cycle = 0;
  bit beat_seen = 1'b0;
  int port_outst_job[2][$];
  bit beat_read[longint unsigned];

  function automatic bit in_pool(longint unsigned base, longint unsigned addr, int bytes);
    return addr >= base && addr + bytes <= base + POOL_PAGES * PAGE_STRIDE;
  endfunction

  function automatic int job_of_addr(longint unsigned base, longint unsigned addr);
    return page_job[(addr-base)/PAGE_STRIDE];
  endfunction

  // Which job's burst gets an error response: the first burst of the chosen port.

  task automatic kv_accept(int port, logic [4:0] id, logic [47:0] addr, logic [7:0] len);
    burst_t b;
    longint unsigned base = port ? VPOOL_BASE : KPOOL_BASE;
    int job;
    if (!in_pool(base, addr, (len + 1) * 128)) begin
      fail($sformatf("port %0d read outside the pool at %h", port, addr));
      return;
    end
    if (kv_id_busy[port][id]) fail($sformatf("port %0d ID %0d reused while outstanding", port, id));
    kv_id_busy[port][id] = 1'b1;
    if (!page_used[(addr-base)/PAGE_STRIDE]) begin
      fail($sformatf("port %0d read of page %0d, never given", port, (addr - base) / PAGE_STRIDE));
      return;
    end
    job = job_of_addr(base, addr);

    // The abort is seen one cycle after it is raised. A request presented
    // before that may still be accepted.
    if (job_aborted[job] && ar_shown[port] > job_abort_seen_at[job] + 1) begin
      fail($sformatf("port %0d burst for aborted job %0d", port, job));
    end
    for (int i = 0; i <= len; i++) begin
      longint unsigned key = (longint'(port) << 60) | (addr + i * 128);
      if (beat_read.exists(key))
        fail($sformatf("port %0d beat %h read twice", port, addr + i * 128));
      beat_read[key] = 1'b1;
    end
    b.id = id;
    b.addr = addr;
    b.len = len;
    b.sent = 0;
    b.due = cycle + ((job_latency[job] >= 0) ? job_latency[job] : $urandom_range(lat_min, lat_max));
    b.resp = 2'b00;
    if (job_err_port[job] == port && !err_sent[job]) begin
      b.resp = (port == 0) ? 2'b10 : 2'b11;
      err_sent[job] = 1'b1;
    end
    b.serial = kv_serial++;
    kv_pending[port].push_back(b);
    job_outst[job]++;
  endtask

  // Pick the burst that sends the next beat, by the test's order policy.
  function automatic int kv_pick(int port);
    int ready[$];
    int pick;
    for (int i = 0; i < kv_pending[port].size(); i++) begin
      if (kv_pending[port][i].due <= cycle) ready.push_back(i);
    end
    if (ready.size() == 0) return -1;
    case (order_mode)
      1: begin
        // Every beat from another burst than the last one, when there is one.
        pick = ready[kv_rotate[port]%ready.size()];
        if (ready.size() > 1 && kv_pending[port][pick].serial == kv_last_serial[port]) begin
          pick = ready[(kv_rotate[port]+1)%ready.size()];
        end
        kv_rotate[port]++;
      end
      2: begin
        // Youngest burst first, so IDs come back in reverse order of issue.
        pick = ready[0];
        foreach (ready[i])
        if (kv_pending[port][ready[i]].serial > kv_pending[port][pick].serial) pick = ready[i];
      end
      3: begin
        // The burst whose latency ran out first, so returns follow the drawn latencies.
        pick = ready[0];
        foreach (ready[i])
        if (kv_pending[port][ready[i]].due < kv_pending[port][pick].due) pick = ready[i];
      end
      default: pick = ready[$urandom_range(0, ready.size()-1)];
    endcase
    return pick;
  endfunction

  task automatic kv_drive(int port, output logic valid, output logic [4:0] id,
                          output logic [1023:0] data, output logic [1:0] resp, output logic last);
    int pick;
    burst_t b;
    valid = 1'b0;
    id = '0;
    data = '0;
    resp = '0;
    last = 1'b0;
    if ($urandom_range(0, 99) < gap_pct) return;
    pick = kv_pick(port);
    if (pick < 0) return;
    b = kv_pending[port][pick];
    valid = 1'b1;
    id = b.id;
    data = mem_beat(b.addr + b.sent * 128);
    resp = b.resp;
    last = (b.sent == b.len);
    kv_current[port] = pick;
    kv_last_serial[port] = b.serial;
  endtask

  task automatic kv_beat_taken(int port);
    int i = kv_current[port];
    longint unsigned base = port ? VPOOL_BASE : KPOOL_BASE;
    if (count_reuse)
      note_reuse(port, kv_pending[port][i].addr + kv_pending[port][i].sent * 128 - base);
    kv_pending[port][i].sent++;
    if (!beat_seen) begin
      beat_seen = 1'b1;
      first_beat_cycle = cycle;
    end
    if (kv_pending[port][i].sent > kv_pending[port][i].len) begin
      kv_id_busy[port][kv_pending[port][i].id] = 1'b0;
      job_outst[job_of_addr(base, kv_pending[port][i].addr)]--;
      kv_pending[port].delete(i);
    end
  endtask

  logic [2:0] ar_prev;
  always @(posedge clk) begin
    logic [2:0] ar_now;
    ar_now = {kvf_m_arvalid, kvf_v_arvalid, kvf_k_arvalid};
    for (int port = 0; port < 3; port++) begin
      if (ar_now[port] && !ar_prev[port]) ar_shown[port] = cycle;
    end
    ar_prev <= ar_now & ~{kvf_m_arvalid && mp_kvf_arready, kvf_v_arvalid && vg_arready,
                          kvf_k_arvalid && kg_arready};
  end

  always @(posedge clk) begin
    logic v;
    logic [4:0] id;
    logic [1023:0] d;
    logic [1:0] r;
    logic l;
    if (!rst_n) begin
      kg_arready <= 1'b0;
      vg_arready <= 1'b0;
      kg_rvalid  <= 1'b0;
      vg_rvalid  <= 1'b0;
    end else begin
      if (kvf_k_arvalid && kg_arready) kv_accept(0, kvf_k_arid, kvf_k_araddr, kvf_k_arlen);
      if (kvf_v_arvalid && vg_arready) kv_accept(1, kvf_v_arid, kvf_v_araddr, kvf_v_arlen);
      kg_arready <= ($urandom_range(0, 99) < arready_pct);
      vg_arready <= ($urandom_range(0, 99) < arready_pct);

      // A beat on the bus stays until RREADY takes it.
      // Bank collisions are counted from the reorder buffers' own write queues.
      if (u_dut.u_kport.in_valid_q && (u_dut.u_kport.in_blocked || u_dut.u_kport.wr_from_queue))
        collisions[0]++;
      if (u_dut.u_vport.in_valid_q && (u_dut.u_vport.in_blocked || u_dut.u_vport.wr_from_queue))
        collisions[1]++;
      if (kg_rvalid && !kvf_k_rready) rready_low[0]++;
      if (vg_rvalid && !kvf_v_rready) rready_low[1]++;
      if (kg_rvalid && kvf_k_rready) kv_beat_taken(0);
      if (vg_rvalid && kvf_v_rready) kv_beat_taken(1);
      if (!kg_rvalid || kvf_k_rready) begin
        kv_drive(0, v, id, d, r, l);
        kg_rvalid <= v;
        kg_rid <= id;
        kg_rdata <= d;
        kg_rresp <= r;
        kg_rlast <= l;
      end
      if (!vg_rvalid || kvf_v_rready) begin
        kv_drive(1, v, id, d, r, l);
        vg_rvalid <= v;
        vg_rid <= id;
        vg_rdata <= d;
        vg_rresp <= r;
        vg_rlast <= l;
      end
    end
  end

  // M-PORT SCALE MEMORY
  // One ID, so bursts return in order. R beats have no ready.
  burst_t m_pending[$];
  always @(posedge clk) begin
    if (!rst_n) begin
      mp_kvf_arready <= 1'b0;
      mp_kvf_rvalid  <= 1'b0;
    end else begin
      mp_kvf_rvalid <= 1'b0;
      if (kvf_m_arvalid && mp_kvf_arready) begin
        burst_t b;
        bit is_v;
        longint unsigned base;
        int job;
        is_v = kvf_m_araddr >= VSCALE_BASE;
        base = is_v ? VSCALE_BASE : KSCALE_BASE;
        if (kvf_m_araddr < base
            || kvf_m_araddr + (kvf_m_arlen + 1) * 32 > base + POOL_PAGES * SCALE_STRIDE) begin
          fail($sformatf("scale read outside the scale array at %h", kvf_m_araddr));
        end
        job = page_job[(kvf_m_araddr-base)/SCALE_STRIDE];
        if (kvf_m_arlen > 7 || kvf_m_araddr[7:5] + kvf_m_arlen > 7) begin
          fail($sformatf(
               "scale burst at %h of %0d beats crosses 256 bytes", kvf_m_araddr, kvf_m_arlen + 1));
        end
        for (int i = 0; i <= kvf_m_arlen; i++) begin
          automatic longint unsigned key = (longint'(is_v) << 60) | (kvf_m_araddr + 32 * i);
          if (!scale_need.exists(key)) begin
            fail($sformatf("scale beat %h read, which no key needs", kvf_m_araddr + 32 * i));
          end else if (scale_got.exists(key)) begin
            fail($sformatf("scale beat %h read twice", kvf_m_araddr + 32 * i));
          end
          scale_got[key] = 1'b1;
          scale_reads++;
        end
        if (job_aborted[job] && ar_shown[2] > job_abort_seen_at[job] + 1) begin
          fail($sformatf("scale read for aborted job %0d", job));
        end
        b.id   = 0;
        b.addr = kvf_m_araddr;
        b.len  = kvf_m_arlen;
        b.sent = 0;
        b.due  = cycle + $urandom_range(lat_min, lat_max);
        if (m_pending.size() > 0 && b.due < m_pending[$].due) b.due = m_pending[$].due;
        b.resp = 2'b00;
        if (job_err_port[job] == 2 + is_v && !err_sent[job]) begin
          b.resp = 2'b10;
          err_sent[job] = 1'b1;
        end
        b.serial = job;
        m_pending.push_back(b);
        job_outst[job]++;
      end
      mp_kvf_arready <= ($urandom_range(0, 99) < arready_pct);
      if (kvf_m_arvalid && mp_kvf_arready && u_dut.u_scale.split) scale_splits++;
      if (m_pending.size() > 0 && m_pending[0].due <= cycle && $urandom_range(
              0, 99
          ) >= gap_pct) begin
        mp_kvf_rvalid <= 1'b1;
        mp_kvf_rdata  <= mem_mbeat(m_pending[0].addr + m_pending[0].sent * 32);
        mp_kvf_rresp  <= m_pending[0].resp;
        mp_kvf_rlast  <= (m_pending[0].sent == m_pending[0].len);
        m_pending[0].sent++;
        if (m_pending[0].sent > m_pending[0].len) begin
          job_outst[m_pending[0].serial]--;
          void'(m_pending.pop_front());
        end
      end
    end
  end

  // ABORTS AND FAULTS
  // The bench plays hh_cmd: a reported fault raises the job's abort bit two
  // cycles later, and the bit stays until the job's end marker has left.
  int faults_seen = 0;

  task automatic raise_abort(int job);
    if (!job_aborted[job]) begin
      job_aborted[job] = 1'b1;
      job_abort_seen_at[job] = cycle;
      job_abort_outst[job] = kvf_outst_k;
      cmd_abort[job_tag[job]] <= 1'b1;
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_abort <= '0;
    end else begin
      if (kvf_fault_valid) begin
        int job;
        int want;
        job  = tag_job[kvf_fault_tag];
        want = (job_err_port[job] == 1 || job_err_port[job] == 3) ? 8'h06 : 8'h05;
        faults_seen++;
        if (job_err_port[job] < 0) fail($sformatf("fault for job %0d, which has no error", job));
        if (kvf_fault_code != want)
          fail($sformatf("fault code %h, expected %h", kvf_fault_code, want));
        if (fault_count[job] != 0) fail("second fault report of one job");
        fault_count[job]++;
        fork
          begin
            automatic int j = job;
            repeat (2) @(posedge clk);
            raise_abort(j);
          end
        join_none
      end
      for (int j = 0; j < num_jobs; j++) begin
        if (!job_aborted[j] && !job_done[j] && tag_job[job_tag[j]] == j && job_abort_key[j] >= 0) begin
          if (job_keys_out[j] >= job_abort_key[j] && (!job_abort_full[j] || kvf_outst_k == 32)
              && job_outst[j] >= job_abort_reads[j]) begin
            raise_abort(j);
          end
        end
      end
    end
  end

  // OUTPUT CHECK
  int exp_next = 0;
  int keys_out = 0;
  int path_keys[4] = '{0, 0, 0, 0};  // by long paths of hh_rope and hh_logit
  int tree_alibi_keys = 0;  // on the long path of hh_rope through ALiBi alone
  int chunk_next = 0;
  longint unsigned last_key_cycle = 0;
  longint unsigned release_due[$];
  typedef struct {
    longint unsigned due;
    int chunk;
    logic [CHUNK_W-1:0] data;
    logic [31:0] scale;
    logic [63:0] bscale;
  } vexp_t;
  vexp_t v_expected[$];

  always @(posedge clk) begin
    out_release <= 1'b0;
    if (release_due.size() > 0 && release_due[0] <= cycle) begin
      out_release <= 1'b1;
      void'(release_due.pop_front());
    end
    if (rst_n && kvf_k_valid) begin
      key_t  e;
      pass_t p;

      // Keys of an aborted job stop early, but markers still come in order.
      while (kvf_k_kind != KIND_DATA && exp_next < expected.size()
             && expected[exp_next].kind == KIND_DATA && job_aborted[expected[exp_next].job]) begin
        exp_next++;
      end
      if (exp_next >= expected.size()) begin
        fail("item after the last expected one");
      end else begin
        e = expected[exp_next];
        if (kvf_k_kind != e.kind || kvf_k_tag != e.tag) begin
          fail($sformatf(
               "item kind %0d tag %0d, expected kind %0d tag %0d (job %0d)",
               kvf_k_kind,
               kvf_k_tag,
               e.kind,
               e.tag,
               e.job
               ));
          exp_next++;
        end else if (e.kind == KIND_DATA) begin
          logic [CHUNK_W-1:0] want;
          p = passes[e.pass];
          want = expect_chunk(KPOOL_BASE, p, e.page, e.token, chunk_next);
          if (kvf_k_pos != e.pos)
            fail($sformatf("key position %0d, expected %0d", kvf_k_pos, e.pos));
          if (kvf_k_chunk != chunk_next) fail("chunk index out of order");
          if (kvf_k_data !== want) begin
            fail($sformatf("K data of job %0d key %0d chunk %0d differs", e.job, e.pos, chunk_next
                 ));
          end
          if (kvf_k_scale !== expect_scale(KSCALE_BASE, p, e.page, e.token)) begin
            fail($sformatf("K scale of key %0d differs", e.pos));
          end
          if (kvf_k_bscale !== expect_bscale(KSCALE_BASE, p, e.page, e.token, chunk_next)) begin
            fail($sformatf("K block scales of key %0d chunk %0d differ", e.pos, chunk_next));
          end
          if (kvf_k_last != (chunk_next == (key_two_chunks(p) ? 1 : 0))) fail("last-chunk flag");
          if (kvf_k_last) begin
            for (int c = 0; c <= (key_two_chunks(p) ? 1 : 0); c++) begin
              vexp_t ve;
              ve.due = cycle + v_delay(p) + c;
              ve.chunk = c;
              ve.data = expect_chunk(VPOOL_BASE, p, e.page, e.token, c);
              ve.scale = expect_scale(VSCALE_BASE, p, e.page, e.token);
              ve.bscale = expect_bscale(VSCALE_BASE, p, e.page, e.token, c);
              v_expected.push_back(ve);
            end
            if (count_reuse) key_left.push_back(cycle);
            chunk_next = 0;
            exp_next++;
            keys_out++;
            path_keys[2*rope_long(p)+logit_long(p)]++;
            if (p.tree && p.alibi && p.rmode == 0) tree_alibi_keys++;
            job_keys_out[e.job]++;
            last_key_cycle = cycle;
          end else begin
            chunk_next = 1;
          end
        end else begin
          exp_next++;
          if (e.kind == KIND_END) begin
            // hh_out releases only after the pass's last V chunk has reached it.
            longint unsigned due;
            // The END itself takes DEQ_K_LAT + SCORE_LAT + WGT_LAT = 28 cycles to get
            // there. The errors test releases sooner, to stress the gate's own guard.
            due = cycle + (early_release ? 0 : 28) + $urandom_range(3, 40);
            if (v_expected.size() > 0 && due < v_expected[$].due + 8) due = v_expected[$].due + 8;
            release_due.push_back(due);
            ends_out++;
          end
          if (e.kind == KIND_JOB_END) begin
            if (job_outst[e.job] != 0)
              fail($sformatf("job %0d ended with reads outstanding", e.job));
            if (job_err_port[e.job] >= 0 && fault_count[e.job] != 1) begin
              fail($sformatf("job %0d ended without its fault report", e.job));
            end
            job_done[e.job] = 1'b1;
            tag_live[e.tag] = 1'b0;
            if (job_aborted[e.job]) cmd_abort[e.tag] <= 1'b0;
          end
        end
      end
    end

    // V chunks: exactly at their due cycle, with the key's V data.
    if (rst_n) begin
      if (v_expected.size() > 0 && v_expected[0].due == cycle) begin
        vexp_t ve;
        ve = v_expected.pop_front();
        if (!kvf_v_valid) fail("V chunk missing at its due cycle");
        else begin
          if (kvf_v_chunk != ve.chunk) fail("V chunk index");
          if (kvf_v_data !== ve.data) begin
            if (debug) begin
              $display("  got %h", kvf_v_data[255:0]);
              $display("  exp %h", ve.data[255:0]);
            end
            fail("V data differs");
          end
          if (kvf_v_scale !== ve.scale) fail("V scale differs");
          if (kvf_v_bscale !== ve.bscale) fail("V block scales differ");
        end
      end else if (kvf_v_valid) begin
        fail("V chunk with no key due");
      end
    end
  end

  // JOB SETS
  task automatic build_layouts();
    int j;
    // Every cache layout on every page size, with ragged first and last pages.
    for (int dtype = 0; dtype < 3; dtype++) begin
      for (int hd = 0; hd < 3; hd++) begin
        j = new_job(-1, -1);
        for (int ps = 0; ps < 3; ps++) begin
          int size = 16 << ps;
          int first = $urandom_range(0, 2 * size);
          int last = first + $urandom_range(0, 3 * size);
          add_pass(j, dtype, hd, ps, (dtype == DTYPE_BF16) ? SMODE_NONE : SMODE_HEAD, first, last);
        end
        end_job(j);
      end
    end
    // Single keys, odd first tokens and one-token pages.
    for (int n = 0; n < 6; n++) begin
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP8, 0, $urandom_range(0, 2), SMODE_HEAD, 2 * n + 1, 2 * n + 1);
      add_pass(j, DTYPE_INT8, 0, 0, SMODE_HEAD, 15, 16 + n);
      end_job(j);
    end
  endtask

  task automatic build_scales();
    int j;
    // Page 85 starts its scales 32 bytes below a 4 KB boundary (85 x 0x1060 = 0x1FE0),
    // so the run of KV head 0 is split in two bursts.
    j = new_job(-1, -1);
    fixed_page = 85;
    fixed_kvh = 0;
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_TOKEN, 0, 15);
    fixed_page = -1;
    fixed_kvh  = -1;
    end_job(j);
    for (int hd = 0; hd < 3; hd++) begin
      for (int ps = 0; ps < 3; ps++) begin
        int size = 16 << ps;
        j = new_job(-1, -1);
        add_pass(j, (hd == 1) ? DTYPE_INT8 : DTYPE_FP8, hd, ps, SMODE_TOKEN, $urandom_range(0, size
                 ), $urandom_range(2 * size, 6 * size));
        end_job(j);
      end
    end
  endtask

  // Every FP4 layout in both block formats and scale modes 0 and 1, keys of
  // d = 64 starting and ending at every quarter of a beat, and passes of other
  // cache types between FP4 passes of one job.
  task automatic build_fp4_layouts();
    int j;
    for (int bfmt = 0; bfmt < 2; bfmt++) begin
      for (int hd = 0; hd < 3; hd++) begin
        j = new_job(-1, -1);
        for (int ps = 0; ps < 3; ps++) begin
          int size = 16 << ps;
          int first = $urandom_range(0, 2 * size);
          int last = first + $urandom_range(0, 3 * size);
          add_pass(j, DTYPE_FP4, hd, ps, $urandom_range(0, 1), first, last, bfmt);
        end
        end_job(j);
      end
    end
    for (int q = 0; q < 4; q++) begin
      j = new_job(-1, -1);
      for (int r = 0; r < 4; r++) begin
        int first = 4 * $urandom_range(0, 20) + q;
        add_pass(j, DTYPE_FP4, 0, $urandom_range(0, 2), SMODE_HEAD, first,
                 first + 4 * $urandom_range(0, 12) + r, $urandom_range(0, 1));
        add_pass(j, DTYPE_FP4, 0, 0, SMODE_NONE, first, first, $urandom_range(0, 1));
      end
      end_job(j);
    end
    // One-token pages and layout changes inside a job
    for (int n = 0; n < 6; n++) begin
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP4, n % 3, 0, SMODE_HEAD, 15, 16 + n, n % 2);
      add_pass(j, (n % 2) ? DTYPE_BF16 : DTYPE_FP8, n % 3, 1, (n % 2) ? SMODE_NONE : SMODE_TOKEN,
               31, 33 + n);
      add_pass(j, DTYPE_FP4, 2 - n % 3, 1, SMODE_NONE, 2 * n + 1, 2 * n + 1, 1 - n % 2);
      end_job(j);
    end
  endtask

  // Block-scale runs of every length from 1 to 32 beats, starting on and off a
  // beat, then whole pages of every block size and page size. The bench's scale
  // stride is not a multiple of 256, so runs start at every 32-byte offset.
  task automatic build_fp4_scales();
    int j;
    j = new_job(-1, -1);
    for (int n = 1; n <= 32; n++) begin
      int first = 2 * $urandom_range(0, 32 - n) + (n % 2);
      int last = first + 2 * n - 1 - (n % 2);
      int e = $urandom_range(0, 3);
      add_pass(j, DTYPE_FP4, 2, 2, n % 2, 64 * e + first, 64 * e + last, BFMT_NV);
    end
    end_job(j);
    for (int bfmt = 0; bfmt < 2; bfmt++) begin
      for (int hd = 0; hd < 3; hd++) begin
        j = new_job(-1, -1);
        for (int ps = 0; ps < 3; ps++) begin
          int size = 16 << ps;
          add_pass(j, DTYPE_FP4, hd, ps, SMODE_HEAD, 0, 3 * size - 1, bfmt);
          add_pass(j, DTYPE_FP4, hd, ps, SMODE_NONE, $urandom_range(1, size - 1), $urandom_range(
                   2 * size, 4 * size), bfmt);
        end
        end_job(j);
      end
    end
  endtask

  // Read errors on K and V pages and on both block-scale arrays of FP4 jobs.
  task automatic build_fp4_errors();
    int j;
    for (int port = 0; port < 4; port++) begin
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP4, 1, 0, SMODE_HEAD, 0, 200, BFMT_NV);
      end_job(j);
      j = new_job(-1, port);
      add_pass(j, DTYPE_FP4, port % 3, 2, SMODE_NONE, 0, 400, port % 2);
      add_pass(j, DTYPE_FP4, 1, 0, SMODE_HEAD, 0, 100, BFMT_MX);
      end_job(j);
    end
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP4, 2, 1, SMODE_HEAD, 0, 200, BFMT_NV);
    end_job(j);
  endtask

  task automatic build_stream(int jobs, int keys);
    int j;
    for (int n = 0; n < jobs; n++) begin
      j = new_job(-1, -1);
      add_pass(j, $urandom_range(1, 2), $urandom_range(0, 1), $urandom_range(0, 2), SMODE_HEAD, 0,
               keys - 1);
      end_job(j);
    end
  endtask

  task automatic build_abort();
    int j;
    // Job 1 is aborted with all 32 K IDs outstanding. Its reads take 400 cycles so that they fill up.
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 255);
    end_job(j);
    j = new_job(100, -1, 1'b1, 0, 400);
    add_pass(j, DTYPE_FP8, 0, 0, SMODE_HEAD, 0, 2047);
    end_job(j);
    for (int n = 0; n < 4; n++) begin
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 511);
      end_job(j);
    end
    j = new_job(0, -1);
    add_pass(j, DTYPE_BF16, 2, 2, SMODE_NONE, 0, 300);
    end_job(j);
    j = new_job(-1, -1);
    add_pass(j, DTYPE_BF16, 2, 2, SMODE_NONE, 0, 300);
    end_job(j);

    // Job 8 fills both the reorder buffer and the IDs, so bursts wait for an ID
    // in slots that K has just read. The abort skips them, and each skipped
    // beat must wait for the V read of the slot's previous beat.
    j = new_job(400, -1, 1'b1, 0, 400);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 2047);
    end_job(j);
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 511);
    end_job(j);
  endtask

  // The read-protocol model's counterexample: an aborted job's reads return
  // late, after the next job's bursts were issued. Passing the aborted
  // reservation without waiting for its beats lets them land in the next job.
  task automatic build_abort_late();
    int j;
    j = new_job(0, -1, 1'b0, 8, 600);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 63);
    end_job(j);
    j = new_job(-1, -1, 1'b0, 0, 900);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 599);
    end_job(j);
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 300);
    end_job(j);
  endtask

  // Short memory latency with many passes: the reorder buffer fills while the
  // gate waits between passes, so slots are handed out again and written
  // before their V beats have been read.
  task automatic build_short();
    int j;
    for (int n = 0; n < 6; n++) begin
      j = new_job((n % 3 == 1) ? 40 + 30 * n : -1, -1);
      for (int p = 0; p < 5; p++) begin
        add_pass(j, (p % 2) ? DTYPE_BF16 : DTYPE_FP8, $urandom_range(0, 2), $urandom_range(0, 2),
                 (p % 2) ? SMODE_NONE : SMODE_HEAD, 0, $urandom_range(60, 300));
      end
      end_job(j);
    end

    // Eight-beat bursts of 64-byte keys, aborted while AR backpressure holds
    // bursts in slots that K has just read. Each skipped beat then waits for
    // the V read of the slot's previous beat.
    for (int n = 0; n < 3; n++) begin
      j = new_job(150, -1);
      add_pass(j, DTYPE_FP8, 0, 0, SMODE_HEAD, 0, 1023);
      end_job(j);
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP8, 0, 0, SMODE_HEAD, 0, 300);
      end_job(j);
    end
  endtask

  // Passes on every combination of RoPE, tree, soft cap and ALiBi, twice each in
  // random order and cache layouts, so that the V delay changes at most pass
  // boundaries, and at one with a key of two chunks.
  task automatic build_paths();
    int j;
    int paths[$];
    for (int n = 0; n < 32; n++) paths.push_back(n % 16);
    paths.shuffle();
    for (int n = 0; n < 32; n++) begin
      bit [3:0] code = paths[n];
      int dtype = $urandom_range(0, 3);
      int ps = $urandom_range(0, 2);
      int size = 16 << ps;
      int first = $urandom_range(0, size);
      int last = first + $urandom_range(0, 2 * size);
      int smode = (dtype == DTYPE_BF16) ? SMODE_NONE : $urandom_range(SMODE_HEAD, SMODE_TOKEN);
      int rmode = code[0] ? $urandom_range(1, 2) : 0;
      if (dtype == DTYPE_FP4) smode = $urandom_range(SMODE_NONE, SMODE_HEAD);
      if (n % 8 == 0) j = new_job(-1, -1);
      add_pass(j, dtype, $urandom_range(0, 2), ps, smode, first, last, $urandom_range(0, 1), rmode,
               code[1], code[2], code[3]);
      if (n % 8 == 7) end_job(j);
    end
  endtask

  task automatic build_errors();
    int j;
    for (int port = 0; port < 4; port++) begin
      j = new_job(-1, -1);
      add_pass(j, DTYPE_FP8, 1, 0, SMODE_TOKEN, 0, 200);
      end_job(j);
      j = new_job(-1, port);
      add_pass(j, DTYPE_FP8, 1, 0, SMODE_TOKEN, 0, 400);
      add_pass(j, DTYPE_FP8, 1, 0, SMODE_TOKEN, 0, 100);
      end_job(j);
    end
    j = new_job(-1, -1);
    add_pass(j, DTYPE_INT8, 2, 1, SMODE_TOKEN, 0, 200);
    end_job(j);
  endtask

  // RUN
  initial begin
    int  seed_dummy;
    real rate;
    cmd_abort = '0;
    deq_q_loaded = 1'b0;
    out_release = 1'b0;
    bt_page_valid = 1'b0;
    if ($bits(u_dut.seq_kvf_rec) != REC_W)
      $fatal(1, "pass record is %0d bits, the bench's layout %0d", $bits(u_dut.seq_kvf_rec), REC_W);
    if (!$value$plusargs("test=%s", test_name)) test_name = "layouts";
    debug = $test$plusargs("debug");

    case (test_name)
      "layouts": build_layouts();
      "interleave": begin
        order_mode = 1;
        gap_pct = 30;
        build_layouts();
      end
      "reverse": begin
        order_mode = 2;
        lat_min = 60;
        lat_max = 120;
        build_stream(3, 700);
      end
      "scales": build_scales();
      "fp4_layouts": build_fp4_layouts();
      "fp4_scales": build_fp4_scales();
      "fp4_errors": begin
        early_release = 1'b1;
        lat_min = 50;
        lat_max = 200;
        build_fp4_errors();
      end
      "fp4_throughput": begin
        lat_min = 200;
        lat_max = 400;
        gap_pct = 0;
        arready_pct = 100;
        stall_pct = 0;
        order_mode = 3;
        j_fp4_throughput();
      end
      "abort": begin
        lat_min = 300;
        lat_max = 400;
        build_abort();
      end
      "abort_late": build_abort_late();
      "short": begin
        lat_min = 2;
        lat_max = 30;
        arready_pct = 40;
        build_short();
      end
      "collide": begin
        build_stream(4, 600);
        start_stress();
      end
      "reset": build_layouts();
      "paths": build_paths();
      "errors": begin
        early_release = 1'b1;
        lat_min = 50;
        lat_max = 200;
        build_errors();
      end
      "latency_drop": begin
        lat_min = SLOW_MIN;
        lat_max = SLOW_MAX;
        gap_pct = 5;
        arready_pct = 100;
        stall_pct = 0;
        build_latency_drop();
      end
      "throughput": begin
        lat_min = 200;
        lat_max = 400;
        gap_pct = 0;
        arready_pct = 100;
        stall_pct = 0;
        order_mode = 3;
        j_throughput();
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic, then a fresh set of jobs from the first cycle after it.
    if (test_name == "reset") begin
      wait (exp_next >= expected.size() / 3);
      @(posedge clk);
      rst_n <= 1'b0;
      @(negedge clk);
      flush_bench();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;
      build_stream(2, 300);
      build_scales();
    end

    fork
      begin
        wait (exp_next == expected.size() && v_expected.size() == 0);
        repeat (10) @(posedge clk);
      end
      begin
        repeat (timeout_cycles) @(posedge clk);
        fail($sformatf("timeout with %0d of %0d items out", exp_next, expected.size()));
      end
    join_any

    if (test_name == "throughput" || test_name == "fp4_throughput") begin
      rate = real'(keys_out) / real'(last_key_cycle - first_beat_cycle + 1);
      $display("throughput: %0d keys in %0d cycles from the first beat, %0.3f keys per cycle",
               keys_out, last_key_cycle - first_beat_cycle + 1, rate);
      if (rate < 0.9) fail($sformatf("throughput %0.3f below 0.9 keys per cycle", rate));
    end
    for (int j = 0; j < num_jobs; j++) begin
      if (job_err_port[j] >= 0 && !job_aborted[j]) fail($sformatf("job %0d error not reported", j));
      if (job_abort_key[j] >= 0) begin
        if (!job_aborted[j]) fail($sformatf("job %0d was never aborted", j));
        else $display("job %0d aborted with %0d K bursts outstanding", j, job_abort_outst[j]);
        if (job_abort_full[j] && job_abort_outst[j] != 32)
          fail("abort without 32 reads outstanding");
      end
    end
    $display(
        "test %s: %0d keys, %0d jobs, %0d faults, RREADY low %0d/%0d cycles, %0d/%0d beats queued (K/V)",
        test_name, keys_out, num_jobs, faults_seen, rready_low[0], rready_low[1], collisions[0],
        collisions[1]);
    // The stress tests must meet the write-queue path, the throughput run need not.
    if (test_name != "throughput" && test_name != "fp4_throughput"
        && (collisions[0] == 0 || collisions[1] == 0)) begin
      fail("no bank collision on a port");
    end
    if (test_name == "reset" && resets_done != 1) fail("reset was not applied");
    if (test_name == "paths") begin
      $display("keys on the long paths of none, hh_logit, hh_rope and both: %0d %0d %0d %0d",
               path_keys[0], path_keys[1], path_keys[2], path_keys[3]);
      $display("keys on the long path of hh_rope by ALiBi in a tree: %0d", tree_alibi_keys);
      if (path_keys[0] == 0 || path_keys[1] == 0 || path_keys[2] == 0 || path_keys[3] == 0
          || tree_alibi_keys == 0) begin
        fail("a V delay was not taken");
      end
    end
    if (test_name == "collide" && (rready_low[0] == 0 || rready_low[1] == 0)) begin
      fail("the write queue never filled");
    end
    if (test_name == "latency_drop") begin
      $display("beats returned into an unread slot: %0d/%0d (K/V), %0d/%0d as the ports saw them",
               reused_unread[0], reused_unread[1], parked_seen[0], parked_seen[1]);
      if (drops != DROP_COUNT) fail($sformatf("%0d of %0d latency drops", drops, DROP_COUNT));
      if (lat_min != SLOW_MIN) fail("latency did not rise again");
      if (reused_unread[0] < REUSE_GOAL || reused_unread[1] < REUSE_GOAL) begin
        fail($sformatf("fewer than %0d K or V beats returned into an unread slot", REUSE_GOAL));
      end
    end
    // Every scale beat a key needs was read, unless its job was aborted or reset.
    foreach (scale_need[key]) begin
      automatic int j = scale_need[key];
      if (!scale_got.exists(key) && !job_aborted[j] && j >= jobs_flushed) begin
        fail($sformatf("scale beat %h of job %0d never read", key & 64'hFFFF_FFFF_FFFF, j));
      end
    end
    $display("scale beats read: %0d, bursts cut at 256 bytes: %0d", scale_reads, scale_splits);
    if (test_name == "fp4_scales") begin
      for (int n = 1; n <= 32; n++) begin
        if (!scale_run_beats.exists(n)) fail($sformatf("no scale run of %0d beats", n));
      end
      if (scale_splits == 0) fail("no scale run was cut");
    end
    if (test_name == "scales") begin
      $display("scale runs split at 4 KB: %0d", scale_splits);
      if (scale_splits == 0) fail("no scale run crossed 4 KB");
    end
    if (errors == 0) $display("PASS %s", test_name);
    else $error("FAIL %s: %0d errors", test_name, errors);
    $finish;
  end

  // What the port guards and the other units do in a reset: responses still
  // owed are dropped, and every stream starts again empty.
  task automatic flush_bench();
    exp_next = expected.size();
    stream_next = stream.size();
    rec_next <= passes.size();
    credit_due.delete();
    credits_sent = 0;
    ends_out = 0;
    release_due.delete();
    v_expected.delete();
    chunk_next = 0;
    for (int port = 0; port < 2; port++) begin
      kv_pending[port].delete();
      for (int id = 0; id < 32; id++) kv_id_busy[port][id] = 1'b0;
    end
    m_pending.delete();
    for (int j = 0; j < num_jobs; j++) begin
      job_outst[j] = 0;
      job_done[j]  = 1'b1;
    end
    for (int t = 0; t < 4; t++) tag_live[t] = 1'b0;
    cmd_abort <= '0;
    jobs_flushed = num_jobs;
    resets_done++;
  endtask

  // Nothing leaves the unit while it is in reset.
  always @(posedge clk) begin
    if (!rst_n && resets_done > 0) begin
      if (kvf_k_valid || kvf_v_valid || kvf_k_arvalid || kvf_v_arvalid || kvf_m_arvalid
          || kvf_fault_valid || kvf_rec_pop) begin
        fail("output valid in reset");
      end
    end
  end

  // BANK STRESS
  // Between the gate's own reads, the reorder buffers are also read at one
  // fixed bank for a hundred cycles at a time. Every returning beat of that
  // bank then has to wait in the write queue, which fills and drops RREADY.
  logic stress_on = 1'b0;
  logic [8:0] stress_addr = '0;

  task automatic start_stress();
    force u_dut.k_rd_en = u_dut.cmd_read || stress_on;
    force u_dut.k_rd_addr = u_dut.cmd_read ? u_dut.cmd_addr : stress_addr;
    force u_dut.v_rd_en = u_dut.vcmd_read || stress_on;
    force u_dut.v_rd_addr = u_dut.vcmd_read ? u_dut.vcmd_addr : stress_addr;
    fork
      forever begin
        repeat (150) @(posedge clk);
        stress_addr = $urandom_range(0, 511);
        stress_on   = 1'b1;
        repeat (100) @(posedge clk);
        stress_on = 1'b0;
      end
    join_none
  endtask

  // One long pass whose memory turns fast and slow again in its middle, then
  // a short job behind it. Its keys are 64 bytes, two to a beat, so the gate
  // passes half a slot per cycle. A fast burst into a span handed back early
  // can then overtake the gate and find the span's K beats still unread. With
  // keys of a whole beat the gate keeps pace with such a burst, so only V
  // beats had to wait.
  task automatic build_latency_drop();
    int j;
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP8, 0, 2, SMODE_HEAD, 0, 12287);
    end_job(j);
    j = new_job(-1, -1);
    add_pass(j, DTYPE_INT8, 1, 1, SMODE_HEAD, 0, 299);
    end_job(j);
    map_beats();
  endtask

  // LATENCY PHASES
  // Latency is drawn when a burst is accepted. From a third of the long pass
  // to two thirds, it falls to 1 to 16 cycles for 512 keys and rises to 200 to
  // 400 again for the next 512, four times. Each slow window fills the buffer
  // and lets spans be handed back, and the fast bursts that follow return into
  // them while the latency last sampled is still slow. Due beats return in
  // random order, so that fast bursts also overtake the slow ones still owed.
  always @(posedge clk) begin
    bit fast;
    if (rst_n && test_name == "latency_drop") begin
      fast = keys_out >= DROP_FIRST_KEY && keys_out < DROP_FIRST_KEY + DROP_COUNT * DROP_PERIOD
          && (keys_out - DROP_FIRST_KEY) % DROP_PERIOD < DROP_KEYS;
      if (fast && lat_min == SLOW_MIN) begin
        drops++;
        lat_min = 1;
        lat_max = 16;
        $display("%0d: latency falls at key %0d with %0d slots handed back early", cycle, keys_out,
                 u_dut.u_ahead.ahead_count_q);
      end else if (!fast && lat_min != SLOW_MIN) begin
        lat_min = SLOW_MIN;
        lat_max = SLOW_MAX;
        $display("%0d: latency rises at key %0d", cycle, keys_out);
      end
      if (u_dut.u_kport.in_valid_q && u_dut.u_kport.resident_q[u_dut.u_kport.in_addr_q])
        parked_seen[0]++;
      if (u_dut.u_vport.in_valid_q && u_dut.u_vport.resident_q[u_dut.u_vport.in_addr_q])
        parked_seen[1]++;
    end
  end

  // SLOT REUSE COUNT
  // Both ports reserve beats in stream order in a ring of ROB_BEATS slots, so
  // beat n of the stream follows beat n - ROB_BEATS in its slot, and the old
  // beat is read with the last key that uses it. A returning beat counts when
  // the old key's K chunk (K port) or V chunk (V port) leaves at least
  // REUSE_MARGIN cycles after the new beat was taken. The margin is more than
  // the port's three cycles to its bank and the gate's read pipeline together,
  // so every beat counted had to wait for the old one.
  function automatic void map_beats();
    int key = 0;
    foreach (expected[n]) begin
      if (expected[n].kind == KIND_DATA) begin
        pass_t p = passes[expected[n].pass];
        longint unsigned offset = token_addr(0, p, expected[n].page, expected[n].token);
        longint unsigned last = offset + (1 << token_log2(p.dtype, p.hd)) - 1;
        for (longint unsigned beat = offset / 128; beat <= last / 128; beat++) begin
          if (!beat_serial.exists(beat * 128)) begin
            beat_serial[beat*128] = beat_last_key.size();
            beat_last_key.push_back(key);
          end
          beat_last_key[beat_serial[beat*128]] = key;
        end
        key++;
      end
    end
    count_reuse = 1'b1;
  endfunction

  task automatic note_reuse(int port, longint unsigned offset);
    int n;
    if (!beat_serial.exists(offset)) begin
      fail($sformatf("port %0d beat at pool offset %h is no key's", port, offset));
      return;
    end
    n = beat_serial[offset];
    if (n >= ROB_BEATS)
      reuse_open.push_back('{port: port, key: beat_last_key[n-ROB_BEATS], taken: cycle});
  endtask

  // A key that has not left yet leaves in the next cycle at the earliest.
  always @(posedge clk) begin
    reuse_t r;
    bit left;
    longint unsigned out_at;
    for (int i = reuse_open.size() - 1; i >= 0; i--) begin
      r = reuse_open[i];
      left = r.key < key_left.size();
      out_at = left ? key_left[r.key] : cycle + 1;
      if (r.port == 1) out_at += V_DELAY;
      if (out_at >= r.taken + REUSE_MARGIN) begin
        reused_unread[r.port]++;
        reuse_open.delete(i);
      end else if (left) begin
        reuse_open.delete(i);
      end
    end
  end

  // NV at d = 128 moves 16 scale bytes per key over the M port, half of it.
  task automatic j_fp4_throughput();
    int j;
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP4, 1, 0, SMODE_HEAD, 0, 4095, BFMT_NV);
    end_job(j);
  endtask

  task automatic j_throughput();
    int j;
    j = new_job(-1, -1);
    add_pass(j, DTYPE_FP8, 1, 0, SMODE_HEAD, 0, 4095);
    end_job(j);
  endtask

endmodule
