Architecture
============

Hollyhock-ATTN streams the paged key-value cache of one sequence past eight
query rows and keeps, for every row, a FLASH-D state that needs no running
maximum and no divider. One key enters the datapath per cycle at head
dimension 128 with an FP8, INT8 or FP4 cache. The engine runs on one clock at
333 MHz with one active-low asynchronous reset, released synchronously by
``hh_rst_sync``.

The top is ``hh_top`` with two parameters, ``NUM_ROWS`` (8) and ``DOT_WIDTH``
(128). They exist so that layout can place reduced sizes. The shipped build
is 8 by 128 and it is the only build that is simulated. Every other constant
lives in the localparam include files in ``rtl/include``:

============== ===========================================================
file           contents
============== ===========================================================
hh_defs.vh     sizes, port widths, M-port client IDs, job types, codes,
               error codes, stream item kinds, port guard modes
hh_desc.vh     descriptor and completion-entry bit positions
hh_regs.vh     register offsets and fields
hh_stream.vh   packed records between units, weight operations, indices
hh_arith.vh    decoded element format and arithmetic constants
hh_pipe.vh     fixed datapath latencies and the V delay
hh_kvf_item.vh items of the planner-to-gate queue in ``hh_kvf``
hh_kvf_cmd.vh  beat commands from the entry gate to the K and V lanes
============== ===========================================================

Units
-----

============ ==============================================================
unit         job
============ ==============================================================
hh_cmd       registers, descriptor fetch and parse, completion ring, error
             codes, interrupt, watchdog, job tags, abort vector, port modes
hh_mport     M-port arbitration, fixed ID per client, R and B routed by ID
hh_seq       jobs into passes, per-row key bounds, addresses, walk requests,
             pass records
hh_bt        block-table reads, pool bounds check, prefetch buffer of
             checked pages
hh_kvf       burst planning and issue on K and V, ID allocation, reorder
             buffers, per-token and block scales, key assembly, entry gate,
             V delay
hh_deq       query load, scale tables, loads of the rotation banks, element
             decode, block-scale fold, scale products, non-finite detection
hh_rope      frequency and depth banks, key phases, pair rotators, path
             mux
hh_score     query banks, dot-product array, score scaling, saturation,
             masking
hh_logit     logit banks, soft cap (tanh unit and cap product) and ALiBi
             bias per row, path mux
hh_wgt       score differences, sigmoid and log-sigmoid units, exponential
             tail, substream recurrence, skip path, substream merge control,
             non-finite policy
hh_out       output update array over the substream state, in-place
             substream merge, state read-out
hh_mrg       zero and NaN rows, partition merges, BF16 rounding, output and
             partial-state writes, job-done reports
============ ==============================================================

Common modules sit in ``rtl/common``: ``hh_fifo``, the register slice
``hh_skid``, ``hh_rst_sync``, the K and V port guard ``hh_rd_guard``, the RAM
wrappers and the shared floating-point pieces.

Jobs and passes
---------------

A job covers one sequence, one block of query tokens and one or more KV heads.
With group size G a row group holds T tokens of G query heads, and row r is
token r / G of head r mod G. ``hh_seq`` splits a job into passes. A pass is
one row group (one KV head) over one partition. Decode and prefill jobs have
one partition, so a pass per KV head. A partition job has one pass per KV head
and partition, KV head outer. A merge job has one pass per KV head, and the
pass carries no keys.

For every pass ``hh_seq`` pushes one record (``hh_stream.vh``, fields
``R_*``) into each consumer's FIFO and one walk request to ``hh_bt``. A job
ends with a job-end walk request. A rejected job, or a job aborted before
``hh_seq`` has split it, is only the job-end request, so no read is issued
for it.

Streams and markers
-------------------

Every stream from ``hh_bt`` onwards carries the markers START and END around
each pass, and JOB_END after the last pass of a job, in order with its data.
Markers flow for aborted jobs too, whose data items are dropped. Each unit
passes a marker on in the same order and with the same latency as a data item.

============================= ================ ========================= =============
stream                        signals          unit of transfer          flow control
============================= ================ ========================= =============
jobs                          ``cmd_job*``     parsed job and tag        valid/ready
walk requests                 ``seq_walk*``    pass page range           valid/ready
pass records                  ``seq_*_rec*``   one pass                  FIFO, pop
checked pages                 ``bt_page*``     page and token range      valid/ready
keys                          ``kvf_k_*``      one K chunk, or a marker  valid only
values                        ``kvf_v_*``      one V chunk               valid only
decoded keys                  ``deq_k_*``      decoded chunk, scale      valid only
decoded values                ``deq_v_*``      decoded chunk, scale      valid only
rotated keys                  ``rope_k_*``     key chunk, scale          valid only
query load                    ``deq_q_*``      one query beat            write only
scores                        ``score_*``      8 scores, attend bits     valid only
capped and biased scores      ``logit_*``      8 scores, attend bits     valid only
weights                       ``wgt_*``        8 row operations          valid only
state read-out                ``out_rd_*``     32 FP32 words of one row  valid/ready
job done                      ``mrg_done_*``   tag and status            valid/ready
faults                        ``*_fault_*``    tag and code              pulse
============================= ================ ========================= =============

Entry gate
----------

The datapath from the entry gate in ``hh_kvf`` to ``hh_out`` has no
backpressure. The gate lets a pass in when four conditions hold:

- Every K and V beat of the next key is resident in the reorder buffers, and
  with per-token scales or an FP4 cache its K and V scales are too.
- The pass's queries are loaded. ``hh_deq`` pulses ``deq_q_loaded`` once for
  every pass record it has handled, in pass order, and the gate takes one
  such credit at each START it emits.
- ``hh_out`` holds no state of an earlier pass. After emitting an END the gate
  emits nothing until ``hh_out`` pulses ``out_release`` for that pass, so at
  most one pass is inside the datapath.
- The V line of ``hh_kvf`` is empty, because the pass may have a V delay
  other than that of the pass before it (Key timing). A START whose credit
  is in therefore waits at most 51 cycles after the previous pass's release
  (``V_DELAY`` + ``ROPE_LAT`` + ``LOGIT_LAT`` + 2).

Key timing
----------

A key of head dimension d is ``ceil(d / DOT_WIDTH)`` chunks. The key period
is the larger of the chunk count and the beats per key on one port: 1 cycle
at d = 64 or 128 with FP8, INT8 or FP4, 2 at d = 128 with BF16 and at
d = 256 with FP8, INT8 or FP4, and 4 at d = 256 with BF16. The gate never
emits keys closer than the period. Chunks of one key leave ``hh_kvf`` with
``kvf_k_chunk`` 0 then 1, and ``kvf_k_last`` marks the last. A chunk holds
its elements in memory order, little-endian: BF16 element i in bits
[16 i + 15 : 16 i], FP8 and INT8 element i in bits [8 i + 7 : 8 i]. With
8-bit elements the upper half of the chunk is zero. At d = 64 the elements
past 64 are zero and ``hh_score`` does not use them. An FP4 chunk holds
element i's code in bits [16 i + 3 : 16 i], in the lane of a BF16 element,
and ``hh_deq`` ignores the other bits of each lane.

The V chunks of a key leave ``hh_kvf`` on consecutive cycles starting exactly
one V delay after the key's last K chunk. The V delay of a pass is
``V_DELAY``, plus ``ROPE_LAT`` when its keys take the long path of
``hh_rope`` (a RoPE pass, or a tree pass with ALIBI), plus ``LOGIT_LAT`` when
its scores take the long path of ``hh_logit`` (a pass with SOFTCAP or ALIBI).
The planner copies both choices from the pass record into the pass's START
item (``I_ROPE_BIT`` and ``I_LOGIT_BIT`` in ``hh_kvf_item.vh``), and the gate
takes them at START. ``hh_kvf`` replays the K reads on V through a line of
50 stages, ``V_DELAY`` + ``ROPE_LAT`` + ``LOGIT_LAT`` + 1, the last stage for
keys of two chunks. Every unit holds its own latency from ``hh_pipe.vh``
exactly, so the key's weight item reaches ``hh_out`` in the same cycle as its
first decoded V chunk. A second V chunk (d = 256) arrives one cycle later and
uses the same weight item.

The substream count S is 4 divided by the chunk count. Key i of a pass goes to
substream i mod S, counted by ``hh_wgt`` from the pass's START.

FP4 caches
----------

An FP4 key is half the bytes of an FP8 key, so its key period is that of
FP8. ``hh_kvf`` assembles the chunks of FP4 keys from the reorder buffer
beat as follows:

===== ============= ======================= ==================================
d     keys per beat key k of a beat         chunks
===== ============= ======================= ==================================
64    4             bytes 32 k to 32 k + 31 one, elements 64 to 127 zero
128   2             bytes 64 k to 64 k + 63 one
256   1             the whole beat          chunk 0 from bytes 0 to 63,
                                            chunk 1 from bytes 64 to 127
===== ============= ======================= ==================================

A pass may start at any key of a beat, so at any quarter of a beat at
d = 64 and at either half at d = 128, and it may end at any key too. The
beats of a page are still read from the one that holds the pass's first key
to the one that holds its last.

Beside each K or V chunk the gate hands ``hh_deq`` the block scales of that
chunk in a word of ``BSCALE_W`` (64) bits, where it hands the FP32 scale of
a per-token job. Byte b of the word is the scale of the block that starts at
element 32 b (MX) or 16 b (NV) of the chunk. A chunk uses bytes 0 to 3 with
MX and 0 to 7 with NV, and half of them at d = 64. At d = 256 chunk 0 takes
the token's blocks 0 to 3 (MX) or 0 to 7 (NV) and chunk 1 the rest.
``hh_deq`` ignores the bytes that a chunk does not use.

``hh_deq`` decodes each element and folds its block scale into it exactly,
as the arithmetic specification defines, so the element leaves in the
decoded-element format and no unit behind ``hh_deq`` sees a block. The
decoded exponent then lies from −128 to 129, which the 9 bits of
``DEC_EXP_W`` hold, and ``hh_rope``, ``hh_score`` and ``hh_out`` take that
range with no other change. ``hh_deq`` also flags the key's K or V when a
block scale is non-finite or a folded element reaches 2^128. The per-key
scale is the KV head's FP32 scale in scale mode 1 and 1.0 in mode 0.

The block scales of a page and KV head are one run of PS × B bytes in each
scale array, read through the scale rings like per-token scales, in bursts
of at most 256 bytes that never cross 4 KB. A ring beat holds the scales of
32 / B tokens, so the 256-beat rings hold the following lead:

============ === ====================== ==============================
format, d    B   tokens in a ring       cycles of keys in a ring
============ === ====================== ==============================
MX, 64       2   4,096                  4,096
MX, 128      4   2,048                  2,048
NV, 64       4   2,048                  2,048
MX, 256      8   1,024                  2,048
NV, 128      8   1,024                  1,024
NV, 256      16  512                    1,024
============ === ====================== ==============================

NV at d = 128 moves 16 scale bytes per key on the 32-byte M port, half of
its bandwidth, beside the queries and outputs of the job.

Query banks
-----------

``hh_score`` has two query banks. Pass n of the engine, counted from reset
over all passes, uses bank n mod 2. ``hh_deq`` loads pass n into that bank
through the ``deq_q_*`` write port (one 256-bit beat of BF16 queries of one
row per write, with a non-finite flag for the beat) and pulses
``deq_q_loaded`` when the whole pass is loaded. ``hh_score`` pulses
``score_bank_free`` when it passes the END of a pass, and ``hh_deq`` may then
reload that bank. Both banks are free after reset. A pass that has no key,
that is a merge pass, or whose job is aborted loads nothing and still earns
its credit. It still holds its bank until its own END passes ``hh_score``, so
pass n is loaded only after the END of pass n - 2 has freed the bank.

Tree masks
----------

A tree job reaches the datapath as an ordinary prefill or partition job with
a different mask. ``hh_cmd`` adds the tree-mask table base to 512 times the
record index at parse and passes the record address in the job
(``J_MADDR``). ``hh_seq`` gives every active row of a tree pass the same
bounds, from the window's cut of the prefix to the last key, so the walk,
the page reads and the read-once rule work exactly as for a prefill pass. It
also passes the tree size, PREFIX and the window in the pass record
(``R_TREE_BIT``, ``R_TSIZE``, ``R_PREFIX``, ``R_WINDOW``), with the pass's
bitmap burst. These fields are read only together with ``R_TREE_BIT``, so
other passes leave them as the job holds them. Every pass record also carries
the query token of each row (``R_TOKEN``), from the fold of rows onto tokens
that ``hh_seq`` already makes for the bounds. The burst fields are:

============ ==========================================================
field        meaning
============ ==========================================================
``R_MADDR``  address of the burst's first beat
``R_MLEN``   beats of the burst minus one
``R_MWORD``  word of token 0 within the burst
============ ==========================================================

A tree pass with RoPE or ALIBI reads every node's word from the record's
first one, so that ``hh_rope`` can count depths, and any other tree pass
reads only the words of its rows.

``hh_deq`` reads the pass's bitmap words on its own M-port ID, in one burst
issued beside the query bursts, and under the same abort check, room
reservation and outstanding count. Each pass slot of ``hh_deq_tree`` keeps
the rows' tokens, the lane of the pass's first word and the tree size. The
unit takes each row's word from the beats by its token, clears the bits at
or above the tree size, counts the remaining bits and forms the row's own
lower bound in three stages, then writes the bitmap and the bound into the
pass's query bank through the ``deq_tree_*`` port. The burst counts as done
only once these rows are written, so ``deq_q_loaded``, and with it the entry
gate, waits for the bitmaps as it waits for the queries. A bitmap burst
answered with an error reports MASK_READ.

``hh_score`` keeps a 64-bit bitmap and a lower bound per row in each bank,
and takes the tree flag and PREFIX from its pass record at START. At START of
a tree pass each row's own bound is loaded as the row's lower bound, in place
of the pass's shared one, because it is never below it. ``hh_score_tree``
applies the rest of the attend rule in ``SCORE_TREE_LAT`` (two) stages beside
the dot product, from the key position that enters with the key. The first
stage compares the position with PREFIX and forms the offset into the tree,
and the second selects the bitmap bit. The result joins the existing bound
check, so tree passes run at the key rate of prefill passes. Outside tree
passes the rule gives all ones.

Key rotation
------------

``hh_rope`` sits between ``hh_deq`` and ``hh_score`` and rotates the keys of
RoPE passes as they load, as the arithmetic specification defines (Key
rotation). It sees every item of the decoded key stream. Items of a long
pass, from its START to its END, take the long path of ``ROPE_LAT`` (12)
cycles through the rotator, and every other item, JOB_END included, takes the
short path, a mux with no register. A long pass is a RoPE pass or a tree pass
with ALIBI, whose bias needs the depth positions of its tree keys even
without RoPE. A job with neither keeps its latency. The elements leave in
the key format (``KEY_*`` in ``hh_arith.vh``): 16-bit magnitudes and 10-bit
exponents. Elements that are not rotated are mapped exactly, so the elements
of a tree pass with ALIBI and no RoPE leave bit for bit as the short path
gives them.

Every key leaves with its sequence position p_k on ``rope_k_position``. Tree
key j = PREFIX + m of a long pass is at PREFIX + c_m − 1, from the depth
table, and every other key at its index j, on either path. ``hh_score``
takes the position on ``deq_k_position`` and carries it beside the key's
scores to ``score_position``.

Banks
  ``hh_rope`` keeps two banks beside the query banks, and pass n uses bank
  n mod 2, counted from every START whatever its path. ``hh_deq`` loads them
  through three write ports, listed below. A bank holds the pass's settings,
  128 frequencies F_i and as many phase accumulators, of which a pass uses
  R / 2, and a 64-entry depth table, all in flops. Pair i is held by lane
  i mod 64, in slot i / 64.

Reads
  ``hh_cmd`` forms the frequency record's address, ROPE_BASE plus 1024 times
  ROPE_INDEX, at parse. ``hh_seq`` copies it, ROPE_MODE and ROPE_DIM into
  every pass record of the job (``R_RADDR``, ``R_RMODE``, ``R_RDIM``), and
  ``R_RMODE`` is 0 in the records of other jobs. ``hh_deq`` writes the
  settings of every pass record it takes into the pass's bank in the next
  cycle, RoPE or not. For a RoPE pass it then issues one frequency burst of
  R / 8 beats (2 to 32) from ``R_RADDR``, after the scale-table and bitmap
  bursts and before the query bursts, under the same abort check, room
  reservation and outstanding count. Every frequency beat is written into the
  bank as it returns, and so is every bitmap beat of a tree pass with RoPE or
  ALIBI. The pass's ``deq_q_loaded`` waits for the frequency burst as it
  waits for the queries, and a frequency burst answered with an error
  reports ROPE_READ.

Write ports
  ============================ ===== ================================================
  signal                       width meaning
  ============================ ===== ================================================
  ``deq_rope_cfg_we``          1     settings of one pass, for every pass record
                                     that ``hh_deq`` handles
  ``deq_rope_cfg_bank``        1     the pass's query bank
  ``deq_rope_cfg_mode``        2     ROPE_MODE, 0 for a pass without RoPE
  ``deq_rope_cfg_dim``         2     ROPE_DIM code (R = d, d / 2, d / 4)
  ``deq_rope_cfg_hd``          2     HEAD_DIM code
  ``deq_rope_cfg_kfirst``      24    position of the pass's first key (``R_KFIRST``)
  ``deq_rope_cfg_tree``        1     tree pass (``R_TREE_BIT``)
  ``deq_rope_cfg_alibi``       1     tree pass with ALIBI, 0 for any other pass
  ``deq_rope_cfg_prefix``      24    PREFIX (``R_PREFIX``)
  ``deq_rope_cfg_tsize``       7     tree size N (``R_TSIZE``)
  ``deq_rope_f_we``            1     one beat of the frequency record
  ``deq_rope_f_bank``          1     the pass's query bank
  ``deq_rope_f_beat``          5     beat b of the record, words 4b to 4b + 3
  ``deq_rope_f_data``          256   the beat as read, bits 63:48 of each word
                                     ignored
  ``deq_rope_map_we``          1     one beat of the tree-mask record
  ``deq_rope_map_bank``        1     the pass's query bank
  ``deq_rope_map_beat``        4     beat b of the record, nodes 4b to 4b + 3
  ``deq_rope_map_data``        256   the beat as read
  ============================ ===== ================================================

  The settings of a pass are written before its first frequency or bitmap
  beat, and every write of a pass comes no later than the cycle of its
  ``deq_q_loaded`` pulse. A bank is written only after the END of its earlier
  pass has passed ``hh_score``, which ``score_bank_free`` already tells
  ``hh_deq``. A RoPE pass writes beats 0 to R / 8 − 1 of its frequency record,
  and a tree pass with RoPE or ALIBI every beat that holds the bitmaps of
  nodes 0 to N − 1.
  Writes take at most three cycles to reach the bank. ``deq_q_loaded`` leads the
  pass's START at ``hh_rope`` by at least five cycles, so the bank is complete
  before the START.

Phases
  Each accumulator holds p · F_i mod 2^48 for the position p of the pass's
  next key. A frequency beat loads F_i and the base product
  KFIRST · F_i mod 2^48 of its four words. The write pipeline, which every
  lane shares, forms each base product from two products of F_i, by the low
  and by the high 12 bits of KFIRST. Each key of the pass then adds F_i once
  to the accumulators of its slot. A tree key j = PREFIX + m is at
  p = j + (c_m − 1 − m), so its phase adds the small product
  (c_m − 1 − m) · F_i, a 7-bit signed factor taken in four radix-4 Booth
  digits, to the accumulator. c_m − 1 comes from the depth table, which
  counts the set bits below N of each bitmap beat as it is written. The
  phase is therefore exact for every key that follows the pass's order: keys
  at consecutive positions from KFIRST, the keys of a tree pass included. The
  bound checker asserts that order, and the phase of every lane at every
  step. The formal phase proof covers one lane and one word of a beat at a
  reduced width, so the depth table, the tree offset and delta and the wiring
  of beats to lanes are checked by that simulation check only.

Rotator
  64 lanes each rotate one pair per cycle. Lane r takes elements (2r, 2r + 1)
  of its chunk for interleaved pairs, and (r, r + R / 2) for half pairs with
  r < R / 2 and R ≤ 128. The other lanes carry two elements past R through
  unchanged. Half pairs at d = 256 and R = 256 form pairs 0 to 63 in the
  cycle after chunk 0, from chunk 0 held in the input register and chunk 1
  arriving, and pairs 64 to 127 a cycle later, so every chunk still leaves
  ``ROPE_LAT`` cycles after it arrived. Results of the first group are held
  until the chunk they belong to leaves. The stages are:

  ===== ==========================================================================
  cycle work
  ===== ==========================================================================
  0     item arrives, tree offset, depth, position and phase factor of the key
  1     input register
  2     Booth digits, phase and accumulator step, magnitudes times C, exponents T
  3     alignment shift, signs, micro-rotation 1
  4–10  micro-rotations 2 to 15, two per cycle
  11    micro-rotation 16, quadrant fold, rounding, output format
  12    the item leaves ``hh_rope``
  ===== ==========================================================================

Path rule
  At a START, ``hh_rope`` steps its bank and takes the long path when the
  bank's settings name RoPE, or a tree with ALIBI (``deq_rope_cfg_alibi``).
  The START, the pass's keys and its END take that path, and the path
  returns to short after the END. A marker on the long path travels in a
  side pipeline of ``ROPE_LAT`` stages beside the lanes, and so does each
  key's position. The change from the long to the short path is safe because
  the entry gate emits nothing after an END until ``out_release``, so the
  rotator is empty when the next item arrives, and a short-path item followed
  by a long-path one is never overtaken. The bound checker asserts that no
  two items leave ``hh_rope`` in one cycle.

Logit soft cap and bias
-----------------------

``hh_logit`` sits between ``hh_score`` and ``hh_wgt`` and applies the soft cap
and the ALiBi bias of logit passes, the passes of jobs that set SOFTCAP or
ALIBI. It sees every item of the score stream. Items of a logit pass, from
its START to its END, take the long path of ``LOGIT_LAT`` (12) cycles, and
every other item, JOB_END included, takes the short path, a mux with no
register, so a job without logit keeps its scores and its timing bit for
bit. ``hh_wgt`` takes the ``logit_*`` stream on its ``score_*`` ports.

Each row has a tanh unit (``hh_logit_tanh``), a product of CAP and T(u), a
bias unit (``hh_logit_bias``) and an adder, with the FP32 products and the
adder split into three stages each. The bias does not depend on the score, so
it is formed beside the tanh unit from the key's position and only its final
add is in series. The distance D = p_k − p_q,r is formed as a magnitude and a
sign, from both differences at once, and abs(D) < 2^24 fits the FP32
significand, so its FP32 value is exact and the one rounding of m_r · D is
that of the product. A pass without SOFTCAP takes u in place of the capped
score, and a pass without ALIBI leaves with the capped score, each from a
delay line beside the unit that it skips. ``hh_score`` carries each key's
position p_k beside its scores (``score_position``), as ``hh_rope`` gives it.

===== ==========================================================================
cycle work
===== ==========================================================================
0     item arrives, path choice, score register
1–5   tanh (five stages)
4     distance p_k − p_q,r of each row
5     exact FP32 value of the distance
6–8   CAP · T(u) and m_r · D, products, normalization and rounding
9–11  c + b, with c selected in cycle 9, ordering, alignment and rounding
12    s' selected, the item leaves ``hh_logit``
===== ==========================================================================

Banks
  ``hh_logit`` keeps two banks beside the query banks, and pass n uses bank
  n mod 2, counted from every START whatever its path. A bank holds the pass's
  settings, CAP, and each row's slope m_r and query position p_q,r, all in
  flops. A non-finite flag is formed for CAP and for each slope as it is
  written. ``hh_deq`` writes the banks through the ports below, after the
  record beats of the pass have returned, and its ``deq_q_loaded`` waits
  for them as it waits for the queries.

  ============================ ===== ================================================
  signal                       width meaning
  ============================ ===== ================================================
  ``deq_logit_cfg_we``         1     settings of one pass, for every pass record
                                     that ``hh_deq`` handles
  ``deq_logit_cfg_bank``       1     the pass's query bank
  ``deq_logit_cfg_softcap``    1     SOFTCAP of the pass
  ``deq_logit_cfg_alibi``      1     ALIBI of the pass
  ``deq_logit_cap_we``         1     CAP of the pass
  ``deq_logit_cap_bank``       1     the pass's query bank
  ``deq_logit_cap``            32    CAP, bytes 0 to 3 of the logit record
  ``deq_logit_slope_we``       8     slope of row r, one enable per row
  ``deq_logit_slope_bank``     1     the pass's query bank
  ``deq_logit_slope``          256   slope m_r of row r in bits [32 r + 31 : 32 r]
  ``deq_logit_qpos_we``        8     query position of row r, one enable per row
  ``deq_logit_qpos_bank``      1     the pass's query bank
  ``deq_logit_qpos``           192   p_q,r of row r in bits [24 r + 23 : 24 r]
  ``logit_bank_free``          1     output: the END of a pass leaves ``hh_logit``
  ============================ ===== ================================================

  The items of a pass read its bank until its END leaves. A START reads the
  settings on arrival, a key reads the query positions in cycle 4, the slopes
  and CAP in cycle 6, and the flags as it leaves. ``hh_logit`` therefore
  pulses ``logit_bank_free`` in the cycle that a pass's END leaves it, on
  either path, and ``hh_deq`` writes a logit bank, its settings included, only
  after the pulse of the pass that last used it (SC-2). ``score_bank_free``
  frees the query bank only, ``SCORE_LAT`` − 1 cycles earlier on the short
  path and ``SCORE_LAT`` + ``LOGIT_LAT`` − 1 earlier on the long one.

Reads
  ``hh_cmd`` forms the logit record's address, LOGIT_BASE plus 4096 times
  LOGIT_INDEX, at parse. ``hh_seq`` copies it, SOFTCAP, ALIBI and the job's
  QPOS into every pass record (``R_LADDR``, ``R_SOFTCAP_BIT``,
  ``R_ALIBI_BIT``, ``R_QPOS``), and the first three are 0 in the records of
  other jobs. For a pass that loads its queries, ``hh_deq`` issues one burst
  of beat 0 of the record when SOFTCAP is set, and one burst of the one or
  two beats that hold the pass's G slopes when ALIBI is set. These bursts
  follow the scale-table, bitmap and frequency bursts and precede the query
  bursts, under the same abort check, room reservation and outstanding
  count. A record burst answered SLVERR or DECERR reports LOGIT_READ. A tree
  pass with ALIBI reads the bitmap words of all N nodes (Tree masks).

  ``hh_deq_logit`` keeps two pass slots, as ``hh_deq_tree`` does. When
  ``hh_deq`` takes a pass record, a slot takes the pass's SOFTCAP and ALIBI
  bits, the word of each row's slope and each row's query position, QPOS plus
  the row's token, or PREFIX for a tree row. CAP and the slopes are picked
  from the record beats as they return, and a tree row's position becomes
  PREFIX + c_r − 1 once ``hh_deq_tree`` has counted its node's bitmap word.
  The slot is held until the pass's logit bank is free and is then written
  into it in the cycle of the pass's ``deq_q_loaded`` pulse. Every pass
  writes its settings, and a pass that read its record also writes CAP when
  SOFTCAP is set and the slopes and positions when ALIBI is set. The query bank still loads on ``score_bank_free``, so a job without
  logit keeps its cycle counts.

Non-finite values
  In a SOFTCAP pass a non-finite CAP flags every row's query, and in an
  ALIBI pass a non-finite slope flags its own row's query. ``hh_logit`` ORs
  these flags into ``logit_qnonfinite`` for every item of a logit pass, and
  ``hh_wgt`` poisons a flagged row that attends a key, as for a flagged
  query. A CAP of a pass without SOFTCAP and the slopes of a pass without
  ALIBI never flag.

Path rule
  At a START, ``hh_logit`` steps its bank and takes the long path when the
  bank's settings name SOFTCAP or ALIBI. The START, the pass's keys and its
  END take that path, and the path returns to short after the END. A marker
  on the long path travels in a side pipeline of ``LOGIT_LAT`` stages beside
  the rows. As in ``hh_rope``, the entry gate emits nothing after an END until
  ``out_release``, so the unit is empty when the next item arrives, a
  short-path item never overtakes a long-path one, and no two items leave in
  one cycle. The gate adds ``LOGIT_LAT`` to the V delay of a logit pass's
  keys (see Key timing). The bound checker ``hh_logit_chk``
  asserts these rules and the bank rule above, and the formal proof
  ``hh_logit`` shows them at one row.

Weights and substream merge
---------------------------

For every key ``hh_wgt`` sends one weight item: per row an operation
(``OP_*`` in ``hh_stream.vh``), w and 1 - w in FP32, and an attend bit that
is set when the row is active and the key lies inside the row's bounds.
``hh_out`` applies the operation to word ``wgt_sub`` of every lane of the row.

At d = 256 a lane holds two words per substream, one per chunk: word
``2 sub + chunk``. Every key item and every merge item then acts on both words
of its substreams, chunk 0 in the item's cycle and chunk 1 one cycle later, so
``hh_wgt`` spaces its items at least two cycles apart. The read-out at END
sends chunk 0 of substream 0 (elements 0 to 127) and then chunk 1 (elements 128
to 255).

At the END of a pass ``hh_wgt`` merges the substreams in place. It sends merge
items (``OP_SCALE``, ``OP_MERGE`` and ``OP_COPY``, with ``wgt_sub`` the
destination and ``wgt_sub_b`` the source) for the pairs (0, 1) into 0 and
(2, 3) into 2, then (0, 2) into 0. An item that reads a word written by an
earlier item follows it by at least ``OUT_OP_LAT`` cycles, which is also the
loop budget of a substream's state in ``hh_out``. It then forwards the END
item, whose per-row fields carry the row's final s (in ``wgt_w``), ln w (in
``wgt_omw``) and its empty and poison flags (in ``wgt_op``). ``hh_out``
records those, reads out word 0 of every row through ``out_rd_*``, 32 lanes
per beat, rows in order, and pulses ``out_release`` when the last beat is
taken.

``hh_out`` also poisons a row on its own when the V of a key that the row
attends is non-finite, and ORs that into ``out_rd_poison``.

The read-out carries the markers too. START and JOB_END are single beats with
``out_rd_last`` set. An END is followed by rows 0 to 7, each in d / 32 beats,
beat s of a row holding elements 32 s to 32 s + 31, and ``out_rd_last`` marks
the last beat of the pass. ``hh_mrg`` keeps a buffer slot per row, so a row is
written as soon as its beats are in, and ``hh_out`` is released after 8 d / 32
beats.

The row buffer has four one-port banks of 64 beats, and data beat k of a row
sits in bank k mod 4. A read-out beat is written in one cycle to two banks (an
output row in BF16) or to all four (a partial state), while the writer reads
one bank per cycle for the M port. Where the two meet on a bank, the read-out
beat is written and the writer's read waits. The gate holds the next pass until
the read-out ends, whereas the writer only has to free a row's slot before the
next read-out reaches that row. A read-out beat therefore waits only for its
row's slot, and the read-out of an END takes 8 d / 32 cycles unless a slot
still holds a row of the previous pass. The final rows of a merge job are
written by the merge datapath, which waits for the writer's reads instead.

Reorder buffers
---------------

Each K and V port keeps 512 beats (64 KB) in eight banks of four
``fakeram7_64x256`` macros, one bank per beat address modulo eight. A burst
reserves its beats before its AR, and a read and a write that meet on one bank
give way to the read, with the write held in a small queue. A K or V burst
holds at most 16 beats (2 KB), so that the 512 beats hold 32 bursts, one per
ID. The gate reads in key order, so a burst's slots stay reserved until every
older burst has arrived whole. A memory that interleaves the beats of its due
bursts finishes a short burst sooner after its first beat, unless it shares
its beats evenly among all of them. ``hh_kvf`` paces
its bursts at one beat per cycle on average (a 64-beat allowance), because a
whole buffer issued at once only queues the returns in the memory and delays
the oldest burst, which the gate waits for. It also hands a slot back to the
planner as soon as its K beat is read, and a span of 16 slots up to 64 slots
early once every beat of the span is resident, as the K/V read protocol note
describes (Decisions it forced). A beat that returns into a slot that still
holds unread data waits in the write queue.

Every input of the K and V ports is registered before it reaches any logic,
and every output is driven from a register, except for the port-mode gate of
``hh_rd_guard`` in front of each port. That gate masks ARVALID and RVALID
until the port is live and holds RREADY high in the quiet interval, one or two
gates after the mode registers of ``hh_cmd``. It stays outside the port's
registers so that RREADY is high from the first cycle after leaving reset. A
returning beat takes three cycles to reach its bank:

===== ================ ====================================================
cycle beat held in     action
===== ================ ====================================================
1     the bus          RVALID (qualified by RREADY), RID, RDATA, RRESP and
                       RLAST are loaded into the capture register
2     capture register the ID table names the beat's slot and tag, counts
                       the beat, reports an error response and frees the
                       ID on RLAST
3     input register   the beat is written to its bank, or parked in the
                       write queue
===== ================ ====================================================

The write queue holds six beats. RREADY is a register, set for the next cycle
only while the free queue entries outnumber the beats in the capture and input
registers plus one for a beat taken in the current cycle, which is assumed
whenever RREADY is high. Every beat that is taken therefore finds an entry if
it has to park, and RREADY drops only while the queue is nearly full.

The AR channel has an output register and a skid register behind it. A burst
is issued from the burst queue whenever the skid register is empty, and it
goes to the output register when that is free or being accepted, otherwise to
the skid register. ARREADY only enables these two registers. A burst's ID and
per-tag count are taken at issue. The total counts ``kvf_outst_k`` and
``kvf_outst_v`` follow the AR handshakes and the last beats one cycle late.
The latency samples of the early hand-back take both the AR handshake and the
returning beat from the port's registers, each one cycle late, so they measure
the latency of the bus.

Per-token and block scales have two rings of their own, K and V, of 256 beats
(``SRING_BEATS``) each. Each ring takes four ``fakeram7_64x256`` macros, eight
in all. A beat holds the FP32 scales of eight tokens, or the block scales of
32 / B tokens of an FP4 job. A page reserves its run of beats in both rings
together with its first burst, and ``hh_kvf`` reads the K run and then the V
run over the M port, so its scale reads can run up to 2,048 tokens ahead of
the gate with FP32 scales. A ring beat is freed when the gate's three-beat
prefetch reads it. Each ring is banked four ways by beat address, one macro a
bank. A returning beat takes its bank's port, and a prefetch read waits only
for a return to its own bank, so it waits at most one cycle in a run of
returns. A run of up to 32 beats can return to one ring back to back, and
with one port for the whole ring the prefetch (three beats, 6 to 24 tokens)
would run dry behind it. Everything that keys on per-token scales (the ring
reservation, the scale reads and the gate's wait for scales) keys on "FP4 or
scale mode 2".

M port
------

``hh_mport`` serves five clients with fixed IDs (``M_ID_*``): ``hh_cmd``
(descriptors and completions), ``hh_bt``, ``hh_deq``, ``hh_mrg`` (partial
states and outputs) and ``hh_kvf`` (per-token and block scales). A client
reserves room for the whole burst before it raises ARVALID, so R beats are
delivered without a ready. A writer raises AWVALID only with the whole burst's
data at hand and keeps W to that burst until WLAST. Write responses are
delivered without a ready. Each client uses one ID, so its own responses
return in order.

The M port's pins are registered. AR, AW and W leave from two-entry register
slices (``hh_skid``), whose outputs drive the pins and whose ARREADY, AWREADY
or WREADY input loads only the slice's own registers. A granted request
reaches the pins in the cycle after its grant, as it did through the former
queues. R and B inputs are captured in registers without an enable and routed
by ID from there, so a beat reaches its client in the cycle after it is on the
pins. ``hh_mport`` also applies the port mode: it grants no request before the
port is live, and it drops a response unless the port was live in the cycle
the response arrived. RREADY and BREADY come from a copy of the reset
synchronizer's last stage, so they rise with the release from reset. A burst
counts in OUTST_M from the second cycle after its address handshake, which is
no later than its first response is routed.

Register port
-------------

``hh_cmd_regs`` captures AWVALID, AWADDR, WVALID, WDATA, ARVALID and ARADDR
in registers without an enable and takes a transfer a cycle after it happens,
from the captured VALID and a copy of the READY of that cycle. AWREADY, WREADY
and ARREADY are registers, so each is high at most every other cycle and stays
low while its holding register is, or may become, full. The B and R response
registers drive the pins, and BREADY and RREADY load only their valid bits.
``irq`` is a register loaded from the next IRQ_STATUS and IRQ_ENABLE values,
so it keeps their timing.

Errors and aborts
-----------------

A unit that sees a fault pulses its ``*_fault_*`` port with the job tag and
code. ``hh_cmd`` keeps the first code of each job and sets the tag's bit in
``cmd_abort`` until the job's completion entry is written. While the bit is
set, ``hh_seq`` stops splitting the job, ``hh_bt`` ends its walk, every
M-port client issues no further read of that job, ``hh_kvf`` issues no further
burst of it and discards its returning beats, the gate drops its keys and
``hh_mrg`` writes nothing more for it. Each unit holds the job's JOB_END until
it has nothing of that job outstanding on any port. The tag is reused only
after the completion is written.
