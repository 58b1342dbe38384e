Design review
=============

Before design work the plan was reviewed by reviewers who had no part in it
and who had only the requirements and the plan. A second review of the plan
added cases R2-1 and R2-2. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. The status
column says whether that test exists and passes in the current tree; the
known-issues list in the README carries every row that is not yet covered.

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
     - ``dr1_len9``, ``dr1_len3`` (top level, against float64 and the model);
       score steps past both bounds in the ``hh_wgt`` unit testbench
     - TBD
   * - DR-2
     - One key per cycle needs a 1,024-bit write and read per port per cycle.
       With two banks, writes collide with the V read in half the cycles and
       the read rate falls to about 67 %.
     - high
     - Eight banks by beat address, four macros each. Reads win, a write queue
       takes the loser, RREADY drops only when the queue is full. V beats may
       be staged early.
     - ``hh_kvf`` unit testbench with interleaved returns and RVALID gaps;
       RREADY-low cycles reported by the decode throughput run
     - TBD
   * - DR-3
     - Pool registers laid out for FP8, d = 128, 16-token pages. A BF16,
       d = 256, 64-token descriptor passes a page-count check and reads 250 MB
       past the pool base.
     - high
     - PAGE_STRIDE register. Parse rejects a job whose highest KV head's slice
       ends past the stride. Addresses use the stride.
     - malformed-descriptor tests for each oversize combination; the pool
       bound checker on the K and V ports in every test
     - TBD
   * - DR-4
     - Job A hits an out-of-pool entry at index 0 with block-table bursts
       outstanding, completes, and its tag goes to job E. A's late burst
       returns SLVERR and aborts E with a code not its own.
     - high
     - Every M-port client counts outstanding reads per tag and checks the
       abort vector before each request. Every unit holds the end marker until
       the job has nothing outstanding. A tag is reused only after its
       completion is written. A rejected job is one end marker with no read.
     - ``bt_oop_entry0_late_slverr`` with 400-cycle latency; malformed
       descriptor with a misaligned query address and no read issued
     - TBD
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
     - TBD
   * - DR-6
     - d = 256, FP8, 64-token pages with per-token scales at the end of the
       slice: key 0 needs the slice's last beats and about 555 beats must be
       reserved at 400 cycles against 512.
     - medium
     - Superseded by R2-1: per-token scales live in separate arrays read over
       the M port, so every slice starts with its first token.
     - decode throughput run at d = 256, FP8, 64-token pages, per-token scales
     - TBD
   * - DR-7
     - o(1 - w) + t as a separate multiply and add takes the whole 4-cycle
       budget with no room for the state read and write. A hold done as w = 0
       turns a NaN V of a masked key into a poisoned row.
     - medium
     - Fused multiply-add with one rounding, state in flops, and a hold that
       does no arithmetic on V.
     - synthesis timing of the loop at 333 MHz; ``nan_v_masked_rows``
     - TBD
   * - DR-8
     - Reset pulses with reads and writes outstanding. A stale descriptor
       response is parsed as the new descriptor, a stale page lands on a new
       burst, stale write responses count for the first job.
     - medium
     - A quiet interval after reset in which every R and B response is dropped
       and nothing is issued, while registers are live. Quiesce before a
       planned reset.
     - ``reset_mid_traffic`` (register access in the first cycle after
       release, then a job checked bit-exactly); ``quiesce_then_reset``
     - TBD
   * - DR-9
     - A lone single-KV-head job of 4,096 keys lands between 89 % and 94 %;
       measuring only an eight-head job would hide it.
     - medium
     - ``hh_mrg`` writes each row as soon as it is ready. The measurement
       reports a stream of single-head jobs, one eight-head job and a lone job.
     - decode throughput run printing all three figures
     - TBD
   * - DR-10
     - A 16K-context partition job is followed by its fenced merge. The merge
       waits on the fence and a watchdog sized for its own work aborts it.
     - medium
     - The watchdog counts only while the job is the oldest uncompleted one
       and the completion ring has room.
     - ``wdog_fenced_merge``; ``wdog_stall`` expecting the watchdog code
     - TBD
   * - DR-11
     - A K response is lost. The watchdog aborts the job, but the drain waits
       for that ID forever.
     - medium
     - No change. AXI requires every response, and a second recovery path for
       a fault outside the protocol is not worth its risk. The engine stays
       draining, shows its outstanding counts, and reset recovers.
     - ``wdog_late_response``: responses delayed past the budget and then
       delivered, checking DRAINING, the code and the next job
     - TBD
   * - R2-1
     - d = 128, FP8, 16-token pages with per-token scales inside the slice: a
       slice is 17 beats, every odd head crosses 4 KB, each page needs two
       bursts and 32 IDs cover only 272 beats, 0.85 keys per cycle at 300
       cycles.
     - high
     - Per-token scales live in separate K and V arrays indexed by page, head
       and token, read over the M port. Slices stay power-of-two sized and
       each is one burst.
     - decode throughput run with per-token scales
     - TBD
   * - R2-2
     - Jobs 1 to 4 in flight, job 1's completion write returns SLVERR once, the
       plan halts the engine and jobs 2 to 4 never complete.
     - high
     - The failed entry's index and first words are latched in CWERR
       registers, IRQ_STATUS.CWERR is raised, and the next job's entry is
       written.
     - ``cmpl_write_error``
     - TBD
