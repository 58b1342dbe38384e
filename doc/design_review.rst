Design review
=============

Before design work the plan was reviewed by reviewers who had no part in it
and who had only the requirements and the plan (DR-1 to DR-11). A second
review of the plan added R2-1 and R2-2. Our own architecture, interface and
arithmetic notes change the plan in places, so they were reviewed the same way
(R3-1 to R3-10). F-1 was found later by the slot-reuse protocol model,
F-2 while the ring registers were specified in full, and F-3 and F-4 by the
layout. The tree-mask extension was reviewed before design work by a reader
of the requirements, the plan and our interface specification (TM-1 and
TM-2), and the key-rotation extension by a reader of the requirements, the
plan and our interface, architecture and arithmetic notes (RP-1 to RP-3),
the block-scaled FP4 extension by a reader of the requirements, the plan
and the same three notes (FP-1 to FP-3), and the soft-cap and ALiBi extension
by two such readers, one on the budgets and one on data flow, ordering and
errors (SC-1 to SC-3). TP-1 and TP-2 were found when the throughput floors
were measured at 32- and 64-token pages, and the fix of TP-1 was reviewed by
a reader of the requirements and our notes.
Each row gives the failing case, its severity, the fix or the reason for
none, and the test or run that covers it. The status column says whether that
test exists and passes in the current tree. The known-issues list in the
README carries every row that is not yet covered.

.. list-table::
   :header-rows: 1
   :widths: 6 30 7 30 20 7

   * - id
     - failing case
     - severity
     - fix
     - test or run
     - status
   * - DR-1
     - Decode of length 9, four substreams, scores 0, -1e4 x 7, 0. Key 4 of
       substream 0 stores a clipped x as ln w, lambda jumps, and key 8 takes
       over (v8 instead of the mean of v0 and v8). A merge clipped low fails
       alike (scores 40, -MAX, 20 at length 3 give v2).
     - high
     - A dropped key leaves s, ln w and o exactly as they were, like a masked
       key. A merge below the drop threshold returns state a. The fixed-point
       range of x holds the whole band from the drop threshold to 11, so
       clipping only selects a take or a drop.
     - ``dr1_substream``, ``dr1_merge`` and ``score_steps`` (top level,
       bit-exact against the model), ``wgt_unit`` (steps past both bounds),
       and ``make test-model``, which holds the model's results of the same
       scenarios against float64 attention
     - passes
   * - DR-2
     - One key per cycle needs a 1,024-bit write and read per port per cycle.
       With two banks, writes collide with the V read in half the cycles and
       the read rate falls to about 67 %.
     - high
     - Eight banks by beat address, four macros each. Reads win, a write queue
       takes the loser, RREADY drops only while the queue is nearly full. V
       beats may be staged early.
     - ``kvf_interleave``, ``kvf_reverse`` and ``kvf_collide`` (``hh_kvf``
       unit testbench), and the RREADY-low counts of the ``perf_*`` runs
     - passes, and the ``perf_*`` runs of ``make test`` report RREADY low on
       at most 28 cycles (``perf_tree_g8``)
   * - DR-3
     - Pool registers laid out for FP8, d = 128, 16-token pages. A BF16,
       d = 256, 64-token descriptor passes a page-count check and reads 250 MB
       past the pool base.
     - high
     - PAGE_STRIDE register. Parse rejects a job whose highest KV head's slice
       ends past the stride. Addresses use the stride.
     - ``malformed`` and ``malformed_only`` (check 14, SLICE_STRIDE), and the
       pool bound checker of ``hh_top_chk`` in every top-level test
     - passes, with one oversize combination (FP8, d = 128, 16-token pages)
       rather than each
   * - DR-4
     - Job A hits an out-of-pool entry at index 0 with block-table bursts
       outstanding, completes, and its tag goes to job E. A's late burst
       returns SLVERR and aborts E with a code not its own.
     - high
     - Every M-port client counts outstanding reads per tag and checks the
       abort vector before each request. Every unit holds the end marker until
       the job has nothing outstanding. A tag is reused only after its
       completion is written. A rejected job is one end marker with no read.
     - ``dr4_late_bt_error`` (400-cycle latency, SLVERR on the late beats,
       recovery within 2,000 cycles) and ``malformed_only`` (check 12, a
       misaligned query address, with ``+no_job_reads``)
     - passes
   * - DR-5
     - One-key context, INT8 V with scale 0.0123. BF16 rounding of the output
       alone reaches 2^-8 of abs(o), above 2^-9 of max abs(V), on about 8 % of
       elements with an exact datapath.
     - high
     - Accuracy criteria apply to the FP32 result, read as the partial state of
       a one-partition job. The BF16 output is checked bit-exactly as its
       rounding, and its own error is reported beside it.
     - accuracy run (``make accuracy``) reporting both figures against float64
       and onnxruntime
     - ``make accuracy`` reports both. The BF16 excess (2.5e-3) is a known
       issue.
   * - DR-6
     - d = 256, FP8, 64-token pages with per-token scales at the end of the
       slice: key 0 needs the slice's last beats and about 555 beats must be
       reserved at 400 cycles against 512.
     - medium
     - Superseded by R2-1: per-token scales live in separate arrays read over
       the M port, so every slice starts with its first token.
     - ``perf_tok_d256`` (a stream) and ``dr6_token_scales`` (a lone job) at
       d = 256, FP8, 64-token pages, per-token scales
     - ``perf_tok_d256`` passes its floor of 0.45 keys per cycle. The lone
       job ``dr6_token_scales`` is reported only.
   * - DR-7
     - o(1 - w) + t as a separate multiply and add takes the whole 4-cycle
       budget with no room for the state read and write. A hold done as w = 0
       turns a NaN V of a masked key into a poisoned row.
     - medium
     - Fused multiply-add with one rounding, state in flops, and a hold that
       does no arithmetic on V.
     - ``make synth`` (the engine and the flat ``hh_out_row`` at 3.0 ns),
       ``nonfinite`` (infinite V seen by some prefill rows) and
       ``random_nonfinite``
     - passes
   * - DR-8
     - Reset pulses with reads and writes outstanding. A stale descriptor
       response is parsed as the new descriptor, a stale page lands on a new
       burst, stale write responses count for the first job.
     - medium
     - A quiet interval after reset in which every R and B response is dropped
       and nothing is issued, while registers are live. Quiesce before a
       planned reset.
     - ``reset_mid`` and ``reset_decode`` (register access in the first cycle
       after release, then jobs checked bit-exactly), ``quiesce`` (ends with a
       reset once QUIESCED is set)
     - passes. No job runs after the reset in ``quiesce``.
   * - DR-9
     - A lone single-KV-head job of 4,096 keys lands between 89 % and 94 %;
       measuring only an eight-head job would hide it.
     - medium
     - ``hh_mrg`` writes each row as soon as it is ready. The measurement
       reports a stream of single-head jobs, one eight-head job and a lone job.
     - ``perf_stream``, ``perf_heads`` and ``perf_lone`` in ``make test``
     - the stream and the eight-head job pass 0.90. The lone job is
       reported only, a known issue.
   * - DR-10
     - A 16K-context partition job is followed by its fenced merge. The merge
       waits on the fence and a watchdog sized for its own work aborts it.
     - medium
     - The watchdog counts only while the job is the oldest uncompleted one
       and the completion ring has room, and stops once every read and write
       of the job is answered, before its completion entry is written.
     - ``dr10_watchdog_fence``, ``watchdog_charge``, and ``watchdog``
       expecting the watchdog code
     - passes
   * - DR-11
     - A K response is lost. The watchdog aborts the job, but the drain waits
       for that ID forever.
     - medium
     - No change. AXI requires every response, and a second recovery path for
       a fault outside the protocol is not worth its risk. The engine stays
       draining, shows its outstanding counts, and reset recovers.
     - ``drain``: a K page answered 20,000 cycles late, checking DRAINING,
       OUTST_K, the watchdog code and the next job
     - passes
   * - R2-1
     - d = 128, FP8, 16-token pages with per-token scales inside the slice: a
       slice is 17 beats, every odd head crosses 4 KB, each page needs two
       bursts and 32 IDs cover only 272 beats, 0.85 keys per cycle at 300
       cycles.
     - high
     - Per-token scales live in separate K and V arrays indexed by page, head
       and token, read over the M port. Slices stay power-of-two sized and
       aligned, and each is read in bursts of at most 2 KB (TP-1).
     - ``perf_tok_stream`` and ``perf_tok_heads`` in ``make test``
     - passes (floor 0.90)
   * - R2-2
     - Jobs 1 to 4 in flight, job 1's completion write returns SLVERR once, the
       plan halts the engine and jobs 2 to 4 never complete.
     - high
     - The failed entry's index and first words are latched in CWERR
       registers, IRQ_STATUS.CWERR is raised, and the next job's entry is
       written.
     - ``ring_errors``
     - passes
   * - R3-1
     - d = 256: the notes said a merge item and the read-out act on one word
       of a lane, while a lane holds two words per substream. Substream 1's
       elements 128 to 255 would never merge, and read-out beats 4 to 7 had no
       source.
     - high
     - The design already acts on both chunk words. The architecture note now
       gives the word map (``2 sub + chunk``), the two-cycle item spacing and
       the read-out order at d = 256.
     - ``dims`` and ``partition_wide`` (d = 256 jobs with keys on both
       substreams, bit-exact)
     - passes
   * - R3-2
     - The accuracy budget had no bound on score or product size. A key whose
       two large products cancel in the aligned window scores 0 against an
       exact 0.1226 (error 2^-4), and two scores near 2^17 that differ by
       0.0077 round equal (error 2^-8).
     - medium
     - The arithmetic note now states the domain in which the accuracy figures
       hold (abs(s) up to 2^12, abs(q k) x scale up to 2^4 per chunk, V scales
       from 2^-97). Inputs outside it are a known limitation.
     - ``make accuracy``, directed cases (2^-4.0 and 2^-8.0, reported as
       outside the stated domain)
     - reported, known issue
   * - R3-3
     - Two completion writes in a row answered SLVERR: the CWERR registers
       held only the last, so the first job's tag and code were lost.
     - medium
     - The first error is latched until software clears IRQ_STATUS.CWERR, and
       CWERR_COUNT counts every one.
     - ``ring_errors`` (completion writes answered with errors)
     - passes
   * - R3-4
     - An 8 KB slice cannot be read in one burst, as the interface said, and
       SCALE_STRIDE = 288 put one page's scale run across 4 KB.
     - low
     - The interface says that slices above 2 KB are read in 2 KB bursts
       (TP-1). SCALE_STRIDE is a multiple of 256 (its low bits read as zero), so a scale
       run never crosses 4 KB.
     - the AXI checkers' 4 KB rule in every test; ``dims`` (32 KB slices)
     - passes
   * - R3-5
     - The entry gate's conditions named only K and V beats, not the
       per-token scales that travel with each key.
     - low
     - The design already waits for the scales. The architecture note now
       lists them among the gate's conditions.
     - ``kvf_scales`` (unit), ``dr6_token_scales``, ``decode_heads``
     - passes
   * - R3-6
     - With a V scale of 2^-118 the product w x v_scale of late keys flushes
       to zero, and a flat 4,096-key row ends at a quarter of its value.
     - low
     - Stated as a limit of the arithmetic note (V scales from 2^-97).
     - none; outside the stated domain
     - limit stated, known issue
   * - R3-7
     - The exponential tail uses w = e^x instead of sigma(x), a bias of up to
       0.25 % per key that the budget did not count. A flat 2,800-key row with
       V stepping from -1 to +1 errs by 2^-9.9.
     - medium
     - The tail is second order: w = e^x - e^(2x) and ln w = x - e^x +
       e^(2x)/2, with e^(2x)/2 from the same power-of-two table (arithmetic
       note, "Exponential tail"). The extra power of two and subtraction sit
       after the loop, and the loop keeps its four cycles.
     - ``make accuracy``, directed case ``flat, V steps at key 1620`` and the
       16K tail case with scores held just below -6 at S = 4 and S = 2;
       ``wgt_unit``, ``wfunc_unit`` and ``mrg_step_unit`` at both ends of the
       tail band
     - passes: the directed case went from 1.06e-3 to 3.1e-6 of max abs(V), the
       tail case from 6.4e-4 to 7.8e-5 at most
   * - R3-8
     - A pass that loads no queries (empty, merge, aborted) could free a bank
       that a later pass already holds, and a load would overwrite live
       queries.
     - high
     - The design already holds the bank for every pass until its own END.
       The architecture note now states the order: pass n loads after the END
       of pass n - 2.
     - ``bank_empty_pass`` (the reviewer's job sequence, bit-exact)
     - passes
   * - R3-9
     - A partition job with OUT_ADDR near 2^48 passed parse and wrote its
       records past 2^48, wrapping to low memory.
     - medium
     - Check 13 now also rejects a job whose regions end at or above 2^48.
     - ``malformed`` (a partition job whose records and a decode whose
       queries end past 2^48)
     - passes
   * - R3-10
     - The arithmetic note's recipe for reaching R32 from an IEEE result
       disagreed with the rule just below 2^-126.
     - low
     - The recipe is corrected. The model and the RTL already agreed on the
       reviewer's case.
     - ``fp_unit`` (the case and its neighbour as directed pairs)
     - passes
   * - F-1
     - Found by the slot-reuse protocol model. A span whose V beat of the
       previous round is still in the V line counts as resident. It is handed
       back and reserved again, and the V beat of the round in between then
       returns into a slot that a newer burst owns. This needs a V line longer
       than the buffer less the hand-back limit (51 reads against 448 in the
       shipped unit).
     - low (out of reach at the shipped sizes)
     - The rule is stated in the K/V read protocol note. ``hh_kvf_slot_chk``
       checks it at elaboration and checks every hand-back at run time.
     - ``make model`` (``kvf_rob``, which fails with ``V_LAG`` set to 5),
       ``make formal`` (``hh_kvf_ahead``), ``kvf_latency_drop``
     - passes
   * - F-2
     - Software enables the engine with CRING_SIZE 0 (or writes 16, which
       keeps 0). A fetched job can never write its completion entry, so the
       engine never turns idle, and the idle-only CRING_SIZE can no longer be
       written. Only reset recovers.
     - medium
     - Descriptor fetches wait while either ring has size 0, so the engine
       stays idle and the size can be written again.
     - ``ring_config`` (a descriptor submitted with CRING_SIZE 0, then the
       ring sized and the job completed)
     - passes
   * - F-3
     - Layout at 1 x 32, with the port budgets referenced to the clock at the
       registers. The inputs are padded for hold at WC, and an input that
       then runs through logic misses setup: ``axk_rid`` through the K port's
       ID table and slot add to ``in_addr_q`` missed by 23.2 ps at WC. The
       audit of every port found the same pattern on RID, RVALID, RLAST and
       ARREADY of K and V, the ready inputs of the M port and the address
       decode of the register port, and outputs of the M, K, V and register
       ports driven through logic.
     - medium
     - Every input of the K, V, M and register ports is loaded into a
       register at the pin, and the K and V ID lookup, error report, counts
       and ID release run a cycle later. Ready inputs load only the
       registers of a two-entry slice, and outputs leave registers. RREADY of
       K and V is a register, and their write queues hold six beats so that
       the throughput floors still hold. The port-mode gate in front of the
       K and V ports stays, one or two gates after the mode registers.
     - ``make pnr`` (WC setup met by 64.8 ps), the ``perf_*`` runs of ``make
       test``, and the port tests ``kv_stall``, ``kv_stall_errors``,
       ``kv_stall_reset``, ``burst_edge_errors``, ``reset_ports``,
       ``reset_ports_short``, ``reset_access`` and ``reg_overlap``
     - passes
   * - F-4
     - Layout at 1 x 32. Hold was repaired once, after global routing, on
       estimated wires. The routed wires are faster, and 878 ends missed hold
       at BC by up to 47.9 ps, most of them outputs behind chains of hold
       buffers. A larger hold margin ran the repair into its buffer limit.
     - medium
     - Hold is repaired after clock tree synthesis and after global routing
       to 20 ps of slack, and a hook after detailed routing repairs it again
       on the extracted wires to 5 ps and routes the changed nets.
     - ``make pnr`` (BC hold met by 13.7 ps, WC hold by 72.3 ps, no router
       violation)
     - passes
   * - TM-1
     - A partition tree job with LENGTH 1,000, N = 64 (PREFIX 936), G = 1,
       T = 8 and QPOS 999 passed every check, because only prefill jobs were
       held to QPOS + T <= LENGTH. Its nodes 63 to 70 take record bytes 504 to
       567, so the bitmap burst runs into the next record (and across 4 KB when
       the record is the last of its 4 KB block), rows 1 to 7 use another
       tree's bitmaps, and the merge turns their states into outputs with no
       error.
     - high
     - Check 10 (POSITION) holds every tree job, partition jobs included, to
       QPOS + T <= LENGTH.
     - ``tree_malformed`` (that job rejected with POSITION and no read, with
       ``+no_job_reads``), and ``tree_parse_edges`` (the same job at QPOS 992,
       which ends on the last key, run and merged)
     - passes
   * - TM-2
     - A prefill tree job with LENGTH 4,160, N = 64, 16-token pages and T = 8
       checks nodes 0 to 7 of a breadth-first tree, whose bitmaps name only
       tree tokens 0 to 7 (page 256). Entries 257 to 259 hold no attended key
       but are walked and read, because the bitmaps arrive after the walk has
       begun, and entry 259 out of the pool aborts a job that the page rule of
       other jobs would let complete.
     - low
     - The interface note states that a tree pass needs every entry that holds
       a key from lo to LENGTH - 1, whatever its bitmaps name, and bases its
       read-once and out-of-pool rules on those bounds.
     - ``tree_out_of_pool`` (that job with entry 259 out of the pool, expecting
       BT_OUT_OF_POOL, no read of the page and the next job within 2,000
       cycles), and the testbench's read-once check, which lists those pages
       for every tree job in every test
     - passes
   * - RP-1
     - RoPE decode job A, then decode job B without RoPE, ROPE_LAT = 20.
       After A's ``out_release`` in cycle c the gate sends JOB_END(A) on the
       long path and, a cycle later, START(B) and B's keys on the short path.
       At c + 21 JOB_END(A) and B's key 18 leave ``hh_rope`` in the same
       cycle of a valid-only stream. One of them is lost, and every later
       completion waits. A bank counter that sees only RoPE passes also
       drifts, so pass 2 is rotated with pass 0's frequencies.
     - high
     - Only the items from a pass's START to its END take the pass's path.
       JOB_END and every other item take the short path. The gate waits for
       ``out_release`` after every END, so the datapath is empty whenever the
       path changes. The bypass is a mux inside ``hh_rope``, which sees every
       item and counts its banks from every START.
     - ``rope_alternate`` (RoPE and plain decode, prefill, tree and partition
       jobs back to back at short latency without backpressure, with rejected
       RoPE descriptors and merges between them, bit-exact against the
       model), ``rope_unit_alternate`` (the ``hh_rope`` unit testbench), the
       bound checker ``hh_rope_chk`` in every top-level test (no two items
       leave in one cycle, and the bank follows the query bank) and the proof
       ``rope/hh_rope_path`` of ``make formal``
     - passes
   * - RP-2
     - Decode, d = 128, FP8, R = d / 2, scales 1.0, only element 64 nonzero:
       q = 1.0, key 0 = 4.0, key 1 = 0, V = +1 and -1. With the rotator's
       gain folded into the per-key scale, element 64, which is never
       rotated, gives tanh(1.215) = 0.838 against tanh(2) = 0.964, an error
       of 2^-3.
     - medium
     - The gain is compensated inside ``hh_rope`` (the constant C of the
       arithmetic note's key rotation). Elements past R leave exactly as
       they came, and the per-key scale is untouched.
     - ``rope_partial`` (that case in both pair styles, and partial-rotary
       jobs at R = d / 2 and d / 4 in both pair styles at d = 64, 128 and
       256, bit-exact against the model, and the generator holds every
       expected output within 2^-7 of float64 attention with float64
       rotation)
     - passes
   * - RP-3
     - BF16, interleaved pairs, 1 rad per position. Query pair 0 is
       (2^-20, 2^20) and key 0's pair 0 is (1.0, 2^-20). Aligned to the
       larger element, the small one falls out of the window, and the score
       is off by 1 against a float64 result of 1 + 2^-20, while every
       earlier domain condition holds.
     - low
     - The arithmetic note's domain gains a per-pair bound (abs(q_j) times
       the larger abs element of k_j's pair times sc at most 2^4), and the
       accuracy budget a rotation line inside it. Outside the bound the
       error is reported and listed among the known issues.
     - ``make accuracy``, RoPE part (a one-row case just inside the pair
       bound, held to the target, and the case above, reported)
     - passes inside the bound (5.39e-5 of the largest abs(V)). Outside it
       the error is 0.462 (output -0.000002 against -0.462 in float64), a
       known issue in the README.
   * - FP-1
     - Decode, d = 128, MX, scale mode 1 with a per-head K scale of 2^-118,
       SM_SCALE 2^-4 (sc = 2^-122). Every query element 2.0, key A all +6,
       key B all +4, block scales 2^118, V = +1 and -1. The true scores are
       96 and 64 and the output about +1, but the chunk sums 1.5 · 2^128 and
       2^128 saturate to FP32_MAX before sc, both scores come out just below
       64 and the output is about 0. Every stated domain condition holds. A
       BF16 chunk whose products reach 2^128 under a small SM_SCALE does the
       same.
     - medium
     - The arithmetic note's accuracy domain gains, for every cache type,
       the condition that each chunk's sum of abs(q_j k_j) stays below
       2^127. Behaviour outside it stays defined by R32, and the case is
       listed there.
     - ``make accuracy``, FP4 part (this case reported outside the domain,
       and the same keys at block scales of 2^116 just inside it, held to
       the target), and ``fp4_saturate`` (the saturated scores bit-exact
       against the model)
     - passes inside the condition (2.5e-14 of the largest abs(V)).
       Outside it the error is 1.0 (output -0.000002 against 1.0 in
       float64), a known issue in the README.
   * - FP-2
     - Decode, length 2, MX, scale mode 0, equal scores. V of key 0 is +6 at
       E8M0 code 254 (3 · 2^128), V of key 1 is -4 at 254 (-2^129). The two
       substreams take +FP32_MAX and -FP32_MAX and merge to about 0, where
       the true output is 2^127, and nothing is flagged. The decoded
       exponent also reaches 129, past the plan's range of -128 to 128.
     - medium
     - A folded FP4 element of magnitude 2^128 or more flags its key or
       value as non-finite, as a BF16 infinity does, and poisons exactly
       the rows that attend it. The decoded exponent range is -128 to 129.
     - ``fp4_scale_edges`` (E8M0 codes 0, 1, 127, 253, 254 and 255 and E4M3
       scales zero, subnormal, largest, negative and NaN, in K and in V,
       with every element value at codes 253 and 254, bit-exact against the
       model, whose poisoned rows the generator checks against the rows
       that attend the flagged keys)
     - passes
   * - FP-3
     - SCALE_STRIDE left at 0, FP4 NV, d = 128, scale mode 1, PS = 64.
       Check 15 covers per-token scales only, so the job is accepted and
       every page reads the same block-scale bytes. A small nonzero stride
       overlaps neighbouring pages.
     - low
     - Check 15 applies to every FP4 job whatever its scale mode, and the
       ring reservation, the scale reads and the gate's wait for scales key
       on "FP4 or scale mode 2".
     - ``fp4_malformed`` (check 15 one KV head past its bound for FP4 in
       modes 0 and 1, alone and behind an earlier failing check),
       ``fp4_stride_zero`` (SCALE_STRIDE 0 in both modes, alone and behind
       an earlier check) and ``fp4_slice_bounds`` (check 14 past its bound
       while check 15 holds), each with no read but descriptor fetches, and
       ``fp4_parse_edges`` (the same jobs at the bound, accepted)
     - passes
   * - SC-1
     - Decode, d = 128, FP8, scale mode 1 at 1.0, CAP = 100. Key A has two
       products that cancel beside 126 products 20 binades below the
       largest, so the chunk window cuts each of them. Key B is A without
       the two cancelling elements, with the same true u. V = +1 for A and
       -1 for B. With the largest product times sc at the note's bound of
       2^4, the window loses 2^-12.1 of u, which reaches the capped scores
       as 100 · 0.997 · 2^-12.1 = 0.0225, and the engine writes -0.0112
       (2^-6.5) where float64 gives 0, past 2^-7.
     - high
     - For a SOFTCAP job the domain's conditions on sc apply to sc · CAP,
       the softmax scale before the fold, and the budget gains a soft-cap
       line CAP · sech²(u) · δu + 2^-18 · abs(c) and a bias line.
     - ``make accuracy``, soft-cap part (this case inside the restated
       domain, held to the target, and under the old condition, reported)
     - passes inside the restated domain (1.15e-4 of the largest abs(V)).
       Under the old condition the error is 1.13e-2 (output -0.0113 against
       0 in float64), a known issue in the README.
   * - SC-2
     - One decode job over 8 KV heads with soft cap and ALiBi at G = 8. Pass
       0 uses bank 0 and pass 1 is loaded in bank 1. When pass 0's END
       passes ``hh_score``, the query bank's free pulse lets ``hh_deq``
       write pass 2's settings into bank 0, and a fast memory returns pass
       2's slopes while pass 0's last keys are still in the 12 stages of
       ``hh_logit``. Those keys take pass 2's CAP or slope, and KV head 0's
       outputs are wrong with no flag. A query position written with the
       settings does the same in a stream of decode jobs.
     - high
     - A logit bank is freed only when its pass's END leaves the last stage
       of ``hh_logit`` (``logit_bank_free``), and ``hh_deq`` holds each
       pass's settings, CAP, slopes and query positions until then. The
       pass's credit waits for that write, so queries still load on the
       score bank's free pulse.
     - ``logit_sc2_heads`` and ``logit_sc2_stream`` (jobs over 8 KV heads and
       streams of short decodes, each with its own lengths, caps and slopes,
       record reads answered at once, bit-exact against the model), the
       bound assertions of ``hh_logit_chk`` (no bank written while an item
       of its pass is inside) and ``hh_deq_chk`` (no logit write before the
       free pulse, every write to its pass's bank and in the cycle of the
       credit), and the formal proofs ``hh_logit`` (no bank
       written under its pass, given the write rule) and ``hh_deq_logit``
       (the write rule, on ``hh_deq`` as it ships, given the free pulse
       that ``hh_logit`` proves)
     - passes
   * - SC-3
     - Window W above 64. The tree pass starts at PREFIX - W + 1 and the
       prefill pass at QPOS - W + 1, so keys fall into other substreams and
       the outputs of a chain tree with ALiBi differ from those of the
       causal prefill within the accuracy limits.
     - low
     - The bit-identity of a chain tree and the causal prefill is stated for
       passes that begin at the same key, which excludes such windows.
     - ``logit_tree_chain`` (chain trees with ALiBi, with soft cap and with
       RoPE and no window, each bit-identical to the causal prefill or to the
       plain partition and merge, and against the model, and three windows
       above 64 against the model alone)
     - passes
   * - TP-1
     - Decode stream at d = 128, FP8, G = 8 with 32- or 64-token pages. Each
       4 KB slice part was one 32-beat burst, so the 512-beat buffer held 16
       bursts. The memory interleaves the beats of its due bursts, the oldest
       burst's last beat comes late, the gate waits for it with the buffer
       full, and the ports fall idle: 0.89 to 0.90 keys per cycle.
     - medium
     - K and V bursts hold at most 16 beats and never cross 2 KB, so the
       buffer holds 32 bursts, one per ID, and a burst is whole sooner.
     - ``perf_stream_p32``, ``perf_stream_p64``, ``perf_heads_p32`` and
       ``perf_heads_p64`` in ``make test``, the other throughput rows with a
       floor at the page sizes that ``make test`` leaves out in ``make
       perf-pages``, and the 2 KB rule of the K and V
       port checkers in every test and in the gate-level runs
     - passes
   * - TP-2
     - FP4 NV decode with 64-token pages (d = 128) or 32- and 64-token pages
       (d = 256). A page's block-scale run is 16 or 32 beats and returns to
       one ring back to back. The ring's one port belongs to the returns, so
       the gate's three-beat prefetch runs dry and the gate waits for scales
       with its keys resident: 0.83 keys per cycle at d = 128, 0.38 at
       d = 256.
     - medium
     - Each ring is banked four ways by beat address, and a prefetch read
       waits only for a return to its own bank.
     - ``fp4_perf_nv_stream_p64`` and ``fp4_perf_nv_d256_p64`` in ``make
       test``, the FP4 rows of ``make perf-pages``, the bank assertion and
       cover points of ``hh_kvf_scale_chk``
     - passes
