Interface specification
=======================

Software places descriptors in a ring in memory, advances the ring's head
register, and reads one completion entry per descriptor from a second ring.
The engine reads the descriptor, the sequence's block table, its queries and
its key-value pages, and writes the outputs (or partial states) before it
writes the completion entry. The arithmetic specification defines every
computed value.

Ports
-----

All ports are synchronous to ``clk`` (333 MHz). Every AXI port follows AXI4
(AXI4-Lite for the register port). Signals that AXI4 makes optional and that
are not listed (LOCK, CACHE, PROT, QOS, REGION, USER) are absent. The
interconnect must treat them as their defaults.

============================ ===== ========= ====================================
port                         dir   width     use
============================ ===== ========= ====================================
``clk``                      in    1         clock
``rst_n``                    in    1         asynchronous reset, active low
``axl_aw*``, ``axl_w*``,     in/   32 data,  register port (subordinate)
``axl_b*``, ``axl_ar*``,     out   12 addr
``axl_r*``
``irq``                      out   1         level interrupt
``axk_ar*``, ``axk_r*``      out/  1024      K pages (manager, read only)
                             in    data,
                                   5 ID
``axv_ar*``, ``axv_r*``      out/  1024      V pages (manager, read only)
                             in    data,
                                   5 ID
``axm_aw*``, ``axm_w*``,     out/  256 data, descriptors, completions, block
``axm_b*``, ``axm_ar*``,     in    3 ID      tables, queries, scales, outputs,
``axm_r*``                                   partial states (manager)
============================ ===== ========= ====================================

Every output of the register port and the M port is driven from a register,
and every input of the two is captured in a register before it reaches any
logic. The register port therefore raises AWREADY, WREADY and ARREADY at most
every other cycle. It presents a read
response two cycles after the read is accepted at the earliest, and a write
response three cycles after the later of AW and W.

Addresses are 48 bits. Every burst is INCR. K and V bursts have ARSIZE = 7
(128 bytes) and M bursts ARSIZE = AWSIZE = 5 (32 bytes). No burst crosses a
4 KB boundary, every burst is aligned to its beat size, and WSTRB is all ones.
A K or V burst holds at most 16 beats and never crosses a 2 KB boundary, and
the beats that a pass reads from one page slice are cut into bursts at 2 KB
boundaries only.

The engine uses these IDs and limits:

====== ====================================== =================================
port   IDs                                    outstanding
====== ====================================== =================================
K, V   0 to 31, each ID on one burst at a     32 bursts per port
       time; R beats of different IDs may
       interleave
M      0 descriptors and completions,         any number per ID, in order per
       1 block tables, 2 queries, scale       ID as AXI requires
       tables, tree-mask records,
       frequency records and logit
       records, 3 partial states and
       outputs, 4 per-token and block
       scales
====== ====================================== =================================

The engine keeps RREADY high on the K and V ports except while its reorder
buffer's write queue is nearly full. It keeps RREADY and BREADY high on the M
port.

Clock and reset
---------------

``rst_n`` resets the whole engine, asynchronously. Its release is
synchronized, so the engine leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises. While reset is asserted, and until that edge,
no port accepts a transfer and no request is issued: every READY and VALID
output is low.

The engine can be reset alone while the interconnect and the memory keep
running. Responses to requests issued before the reset can then arrive after
it. For ``QUIET_CYCLES`` (4,096) cycles after leaving reset the engine holds
RREADY and BREADY high on all three manager ports, accepts and drops every
response, and issues no request. STATUS.QUIET is set during that interval.
The register port takes requests from the first cycle after leaving reset.
Its READY outputs are registered, so they rise one cycle later, and an access
presented in that first cycle completes normally after one wait cycle.

A write burst cut by reset cannot be finished by the engine. Software avoids
it with CTRL.QUIESCE (see below) before a planned reset.

Every port runs on ``clk``. Every input is taken by a register at the pin or
by the load enable of a slice register, and every output leaves a register,
except that the port-mode guard of the K and V ports puts one or two gates
after the mode registers on ARVALID, RVALID and RREADY. The interconnect may
take 60 % of the cycle on either side of a port, and data is held for at
least 50 ps past the clock edge, by the neighbour at the inputs and by
the engine at the outputs. The layout of the engine at reduced size meets
these budgets against a neighbour on the same clock distribution whose clock
arrives no earlier than the engine's earliest clock sink and no later than
its latest, at each corner.

Registers
---------

All registers are 32 bits wide at 4-byte aligned offsets. Reads of unmapped
offsets return zero and writes to them are ignored, both with response OKAY.
WSTRB is ignored, so every write writes the whole register. A write to a
read-only register is ignored with response OKAY. Registers marked "idle
only" accept a write only while STATUS.IDLE is set and CTRL.ENABLE is clear.
Otherwise the write is ignored and answered SLVERR.

====== ================== ====== ============ ====================================
offset name               access reset        description
====== ================== ====== ============ ====================================
0x000  ID                 RO     0x48484154   "HHAT"
0x004  VERSION            RO     0x00010004   major 1, minor 4
0x008  CTRL               RW     0            bit 0 ENABLE, bit 1 QUIESCE
0x00C  STATUS             RO     0x00000005   engine state (see below)
0x010  IRQ_STATUS         W1C    0            interrupt causes
0x014  IRQ_ENABLE         RW     0            interrupt enables, same bits
0x020  DRING_BASE_LO      RW     0            descriptor ring base [31:0], idle only
0x024  DRING_BASE_HI      RW     0            descriptor ring base [47:32], idle only
0x028  DRING_SIZE         RW     0            log2 of ring entries [3:0], idle
                                              only
0x02C  DRING_HEAD         RW     0            producer index [15:0]
0x030  DRING_TAIL         RO     0            consumer index [15:0]
0x040  CRING_BASE_LO      RW     0            completion ring base [31:0], idle only
0x044  CRING_BASE_HI      RW     0            completion ring base [47:32], idle only
0x048  CRING_SIZE         RW     0            log2 of ring entries [3:0], idle
                                              only
0x04C  CRING_PROD         RO     0            producer index [15:0]
0x050  CRING_CONS         RW     0            consumer index [15:0]
0x060  KPOOL_BASE_LO      RW     0            K pool base [31:0], idle only
0x064  KPOOL_BASE_HI      RW     0            K pool base [47:32], idle only
0x068  VPOOL_BASE_LO      RW     0            V pool base [31:0], idle only
0x06C  VPOOL_BASE_HI      RW     0            V pool base [47:32], idle only
0x070  POOL_PAGES         RW     0            pages in each pool [31:0], idle only
0x074  PAGE_STRIDE        RW     0            bytes from page to page, idle only
0x078  KSCALE_BASE_LO     RW     0            K per-token scale array [31:0], idle only
0x07C  KSCALE_BASE_HI     RW     0            K per-token scale array [47:32], idle only
0x080  VSCALE_BASE_LO     RW     0            V per-token scale array [31:0], idle only
0x084  VSCALE_BASE_HI     RW     0            V per-token scale array [47:32], idle only
0x088  SCALE_STRIDE       RW     0            bytes from page to page in the scale
                                              arrays, idle only
0x090  WDOG_LIMIT         RW     0            watchdog limit in cycles [31:0], 0 is
                                              off, idle only
0x098  MASK_BASE_LO       RW     0            tree-mask table base [31:0], idle only
0x09C  MASK_BASE_HI       RW     0            tree-mask table base [47:32], idle only
0x0A0  OUTST_K            RO     0            K bursts outstanding
0x0A4  OUTST_V            RO     0            V bursts outstanding
0x0A8  OUTST_M            RO     0            M reads [15:0] and writes [31:16]
                                              outstanding
0x0B0  CWERR_INDEX        RO     0            ring index of the first completion
                                              write answered with an error
0x0B4  CWERR_WORD0        RO     0            word 0 of that entry
0x0B8  CWERR_WORD1        RO     0            word 1 of that entry
0x0BC  CWERR_COUNT        RO     0            completion writes answered with an
                                              error, wraps
0x0C0  JOBS_DONE          RO     0            completion entries written, wraps
0x0C4  JOBS_FAILED        RO     0            entries written with the error bit
0x0C8  ROPE_BASE_LO       RW     0            frequency table base [31:0], idle only
0x0CC  ROPE_BASE_HI       RW     0            frequency table base [47:32], idle only
0x0D0  LOGIT_BASE_LO      RW     0            logit table base [31:0], idle only
0x0D4  LOGIT_BASE_HI      RW     0            logit table base [47:32], idle only
====== ================== ====== ============ ====================================

Bits that a register does not define read as zero and ignore writes. They
include bits 31:16 of a HI register, of DRING_HEAD and of CRING_CONS, bits 31:4
of DRING_SIZE and CRING_SIZE, the bits of CTRL, STATUS, IRQ_STATUS and
IRQ_ENABLE outside their named fields, and the low bits of a base or stride
register below its alignment. A write of 16 to a size register thus sets the
size to 0. The base registers must be aligned (descriptor ring 64 bytes,
completion ring 32 bytes, pools, scale arrays, the tree-mask table, the
frequency table and the logit table 4 KB), PAGE_STRIDE is a multiple of 4 KB
and SCALE_STRIDE a multiple of 256. The engine holds these rules itself by
reading the low bits as zero.

OUTST_K and OUTST_V count the bursts of their port from the AR handshake to the
handshake of the burst's last R beat. OUTST_M counts the M reads in the same way,
and the M writes from the AW handshake to the B handshake. A read of one of
these registers returns the count after every handshake up to the cycle before
the read's own AR handshake on the register port, and none of that cycle or
later ones.

STATUS:

===== ========== ============================================================
bit   name       meaning
===== ========== ============================================================
0     IDLE       no job in flight and nothing outstanding on any port (reset 1)
1     DRAINING   an aborted or rejected job is in flight and waits for its
                 outstanding responses
2     QUIET      post-reset quiet interval (reset 1, cleared after
                 ``QUIET_CYCLES``)
3     QUIESCED   CTRL.QUIESCE is set and IDLE has been reached
10:8  JOBS       jobs in flight, 0 to 4
===== ========== ============================================================

IRQ_STATUS and IRQ_ENABLE:

===== ========== ============================================================
bit   name       set when
===== ========== ============================================================
0     CMPL       a completion entry is written
1     JOB_ERR    a completion entry with its error bit is written
2     CWERR      a completion write is answered SLVERR or DECERR
3     IDLE       QUIESCED becomes set
===== ========== ============================================================

``irq`` is high while any bit is set in both IRQ_STATUS and IRQ_ENABLE. CMPL,
JOB_ERR and CWERR are set two cycles after the B handshake of the completion
write that raises them, and ``irq`` rises in the same cycle. A write of one
clears its bit in the cycle in which the write's BVALID rises, and ``irq``
falls with it. A cause whose B handshake is no earlier than two cycles before
that cycle stays set.

Rings
-----

A ring of 2^n entries (n = DRING_SIZE or CRING_SIZE, 1 to 15) is addressed by
free-running 16-bit indices. Index i lives in slot i mod 2^n. The descriptor
ring holds HEAD - TAIL (mod 2^16) descriptors. Descriptor slot k is at
DRING_BASE + 64 k. Completion slot k is at CRING_BASE + 32 k.

- The engine fetches descriptors while CTRL.ENABLE is set and CTRL.QUIESCE is
  clear, in index order, and advances DRING_TAIL as it takes each one. It may
  read a descriptor at any time after HEAD passes it, so software must write
  a descriptor before the HEAD write that covers it. A HEAD write while the
  engine reads is safe. The engine reads every index up to HEAD, so software
  keeps HEAD - TAIL (mod 2^16) at or below 2^n and writes the slot of index i
  only once TAIL has passed i - 2^n. With more descriptors than that the
  engine still reads each index in order from its slot, takes whatever the
  slot holds at that time, which may be an old or a newer descriptor, and
  writes a completion entry for every index.
- The engine writes completion entries in descriptor order and advances
  CRING_PROD after the entry's write response. It issues the entry of index i
  only while i - CRING_CONS (mod 2^16) is less than 2^n, otherwise it waits.
  Entries in flight count, so the ring never holds more than 2^n entries that
  software has not released. A CRING_CONS write takes effect in the cycle in
  which its BVALID rises.
- A completion entry is written only after every output and partial-state
  write of its job has been acknowledged, so those writes are visible to a
  reader that has seen the entry.

The engine trusts the ring registers as software writes them. These settings
have the following outcomes:

============================= =================================================
setting                       outcome
============================= =================================================
DRING_SIZE 0 (or 16)          No descriptor is fetched. HEAD writes are kept,
                              and fetching starts from TAIL once a size of 1 to
                              15 is written.
CRING_SIZE 0 (or 16)          No descriptor is fetched, because a job could
                              not write its completion entry. The engine stays
                              idle, so CRING_SIZE can be written again, and
                              fetching starts from TAIL once a size of 1 to 15
                              is written.
CRING_CONS ahead of the next  With CONS 1 to 2^16 - 2^n ahead of the next
entry's index                 entry's index, the difference wraps to 2^n or
                              more and the ring reads as full. The engine
                              writes no entry, and the watchdog does not
                              charge, until CONS is written back.
ring size changed while idle  DRING_HEAD, DRING_TAIL, CRING_PROD and CRING_CONS
                              keep their values. The next descriptor is read
                              from slot TAIL mod 2^n and the next entry
                              written to slot PROD mod 2^n of the new size, so
                              software places descriptors from there. Only
                              reset returns the indices to 0.
============================= =================================================

Descriptor
----------

A descriptor is 64 bytes, little-endian, read as one burst of two 32-byte
beats.

====== ======= ============ ==================================================
word   bits    field        meaning
====== ======= ============ ==================================================
0      3:0     OPCODE       1 decode, 2 prefill, 3 partition, 4 merge
0      5:4     DTYPE        cache element type: 0 BF16, 1 FP8 E4M3, 2 INT8,
                            3 FP4 E2M1
0      7:6     SCALE_MODE   0 none, 1 per KV head, 2 per token
0      9:8     HEAD_DIM     0 d = 64, 1 d = 128, 2 d = 256
0      11:10   PAGE_SIZE    0 16, 1 32, 2 64 tokens
0      12      FENCE        start only after every earlier job has completed
0      14:13   BLOCK_FMT    FP4 block format: 0 MX, 1 NV
0      15      reserved     zero
0      19:16   GROUP        G, query heads per KV head, 1 to 8
0      23:20   TOKENS       T, query tokens, 1 to floor(8 / G)
0      30:24   KV_HEADS     KV heads of the job, 1 to 64
0      31      reserved     zero
1      23:0    LENGTH       sequence length in tokens
1      25:24   ROPE_MODE    key rotation: 0 none, 1 interleaved pairs, 2 half
                            pairs
1      27:26   ROPE_DIM     rotated width R: 0 R = d, 1 R = d / 2, 2 R = d / 4
1      31:28   reserved     zero
2      23:0    QPOS         position of the first query token (prefill)
2      31:24   ROPE_INDEX   frequency record of a RoPE job
3      23:0    WINDOW       sliding window in tokens, 0 is none
3      31:24   LOGIT_INDEX  logit record of a logit job
4      15:0    PART_PAGES   partition size in block-table entries
4      31:16   PART_COUNT   partitions of this job
5      15:0    PART_FIRST   first partition of this job
5      31:16   USER_TAG     copied to the completion entry
6      31:0    SM_SCALE     softmax scale, FP32
7      5:0     KV_FIRST     absolute index of the job's first KV head
7      6       SOFTCAP      cap the scores (see Soft cap and ALiBi)
7      7       ALIBI        add the position bias (see Soft cap and ALiBi)
7      14:8    TREE_SIZE    N, draft tokens of a tree job, 0 is none
7      15      reserved     zero
7      31:16   TREE_INDEX   tree-mask record of a tree job
8, 9   63:0    BT_ADDR      block table of the sequence
10, 11 63:0    Q_ADDR       queries
12, 13 63:0    OUT_ADDR     outputs, or partial states of a partition job
14, 15 63:0    AUX_ADDR     per-head scale table, or partial states read by a
                            merge job
====== ======= ============ ==================================================

The fields a job type uses:

=========== ====================================================================
job type    fields used
=========== ====================================================================
decode      all but QPOS, TREE_INDEX and the partition fields, T = 1. QPOS
            and the partition fields must be 0 (checks 10 and 11).
prefill     all but the partition fields, which must be 0 (check 11)
partition   all but QPOS and TREE_INDEX, T = 1, or all fields for a tree job.
            QPOS of a job that is not a tree job must be 0 (check 10).
merge       GROUP, TOKENS, KV_HEADS, HEAD_DIM, PART_COUNT, PART_FIRST,
            OUT_ADDR, AUX_ADDR, FENCE, USER_TAG, TREE_SIZE, ROPE_MODE,
            SOFTCAP, ALIBI. DTYPE, BLOCK_FMT, SCALE_MODE, PAGE_SIZE, LENGTH,
            QPOS, WINDOW, PART_PAGES, SM_SCALE, KV_FIRST, TREE_INDEX, ROPE_DIM,
            ROPE_INDEX, LOGIT_INDEX, Q_ADDR and BT_ADDR are ignored and not
            checked.
=========== ====================================================================

Only the fields that the table and the paragraphs below call ignored and
not checked may hold any value. A tree job is a prefill or partition job with TREE_SIZE not
0. TREE_INDEX is used only by a tree job and is otherwise ignored and not
checked.

A RoPE job is a decode, prefill or partition job with ROPE_MODE 1 or 2, tree
jobs included. ROPE_DIM and ROPE_INDEX are used only by a RoPE job and are
otherwise ignored and not checked. A merge job reads no key, so its ROPE_MODE
must be 0.

A logit job is a decode, prefill or partition job with SOFTCAP or ALIBI set,
tree, RoPE and FP4 jobs included. LOGIT_INDEX is used only by a logit job and
is otherwise ignored and not checked. A merge job reads no key, so its SOFTCAP
and ALIBI must be 0.

An FP4 job is a decode, prefill or partition job with DTYPE 3. BLOCK_FMT is
used only by an FP4 job and is otherwise ignored and not checked.

AUX_ADDR of a decode, prefill or partition job is used only with SCALE_MODE 1.
Otherwise it is ignored and not checked.

A merge job is always fenced, because it reads what earlier jobs wrote.

Parse checks
------------

Every descriptor is checked before any read is issued for it. A descriptor
that fails a check is rejected: no read is issued for the job, nothing is
written but its completion entry, and the entry carries code
``DESC_MALFORMED`` with the sub-code of the first failing check in this
order.

==== =================== ========================================================
sub  name                the descriptor is rejected when
==== =================== ========================================================
1    OPCODE              OPCODE is not 1 to 4
2    DTYPE               DTYPE is 3 and BLOCK_FMT is 2 or 3
3    SCALE_MODE          SCALE_MODE is 3, or BF16 with a mode other than 0, or
                         FP8 or INT8 with mode 0, or FP4 with mode 2
4    HEAD_DIM            HEAD_DIM is 3
5    PAGE_SIZE           PAGE_SIZE is 3
6    GROUP               GROUP is 0 or above 8
7    TOKENS              TOKENS is 0 or above floor(8 / GROUP), or not 1 for a
                         decode job or a partition job that is not a tree job
8    KV_HEADS            KV_HEADS is 0 or above 64, or KV_FIRST + KV_HEADS is
                         above 64
9    LENGTH              a prefill job has LENGTH 0
10   POSITION            prefill and tree jobs: QPOS + TOKENS is above LENGTH;
                         decode, and partition jobs that are not tree jobs:
                         QPOS is not 0
11   PARTITION           decode and prefill: any partition field is not 0;
                         partition: PART_PAGES or PART_COUNT is 0; merge:
                         PART_COUNT is 0; partition and merge: PART_FIRST +
                         PART_COUNT is above 65,536
12   ALIGN               BT_ADDR or AUX_ADDR is not a multiple of 32, Q_ADDR or
                         OUT_ADDR is not a multiple of 512 (a partition job's
                         OUT_ADDR: 32)
13   ADDR_RANGE          a used address has a bit above 47 set, or a region
                         the job uses ends at or above 2^48 (see below)
14   SLICE_STRIDE        (KV_FIRST + KV_HEADS) x page size x d x element bytes
                         is above PAGE_STRIDE
15   SCALE_STRIDE        per-token scales: (KV_FIRST + KV_HEADS) x page size x 4
                         is above SCALE_STRIDE; FP4, in either scale mode:
                         (KV_FIRST + KV_HEADS) x page size x B is above
                         SCALE_STRIDE
16   RESERVED            a reserved bit is set
17   TREE_SIZE           TREE_SIZE is above 64
18   TREE_JOB            TREE_SIZE is not 0 on a decode or merge job
19   TREE_LENGTH         a tree job's TREE_SIZE is above LENGTH
20   TREE_POSITION       a tree job's QPOS + TREE_SIZE is below LENGTH (QPOS
                         below PREFIX)
21   TREE_WINDOW         a tree job's WINDOW is 1 to 64
22   TREE_RANGE          a tree job's record ends at or above 2^48, that is
                         MASK_BASE + 512 x (TREE_INDEX + 1) is above 2^48
23   ROPE_MODE           ROPE_MODE is 3
24   ROPE_DIM            a RoPE job's ROPE_DIM is 3
25   ROPE_JOB            ROPE_MODE is not 0 on a merge job
26   ROPE_RANGE          a RoPE job's frequency record ends at or above 2^48,
                         that is ROPE_BASE + 1024 x (ROPE_INDEX + 1) is above
                         2^48
27   LOGIT_JOB           SOFTCAP or ALIBI is set on a merge job
28   LOGIT_RANGE         a logit job's record ends at or above 2^48, that is
                         LOGIT_BASE + 4096 x (LOGIT_INDEX + 1) is above 2^48
==== =================== ========================================================

Element bytes are 2 for BF16, 1 for FP8 and INT8, and 1 / 2 for FP4. B is the
number of block-scale bytes of a token, d / 32 with MX and d / 16 with NV (see
Block scales). Checks 14 and 15 do not apply to merge jobs. A check on a
field that is ignored and not checked is skipped. Check 15 holds for every FP4
job, so an FP4 job with SCALE_STRIDE 0 is rejected, and no two pages or KV
heads share block-scale bytes.

Checks 24 and 26 apply only to RoPE jobs. A merge job with ROPE_MODE 1 or 2
therefore fails check 25 whatever its ROPE_DIM and ROPE_INDEX hold. The sum of
check 26 is below 2^48 + 2^18 and is compared without a wrap.

Check 28 applies only to logit jobs. A merge job with SOFTCAP or ALIBI
therefore fails check 27 whatever its LOGIT_INDEX holds. The sum of check 28
is below 2^48 + 2^20 and is compared without a wrap.

Check 13 takes these regions, each from its base address, with P =
(PART_FIRST + PART_COUNT) x KV_HEADS x 8 partial-state records:

============ ================================== ==============================
address      used by                            bytes
============ ================================== ==============================
BT_ADDR      decode, prefill, partition         4 x ceil(LENGTH / page size)
Q_ADDR       decode, prefill, partition         KV_HEADS x T x G x 2 d
OUT_ADDR     decode, prefill, merge             KV_HEADS x T x G x 2 d
OUT_ADDR     partition                          P x (32 + 4 d)
AUX_ADDR     merge                              P x (32 + 4 d)
AUX_ADDR     SCALE_MODE 1                       512
============ ================================== ==============================

Completion entry
----------------

One 32-byte entry per descriptor, in descriptor order.

====== ======= ============ ==================================================
word   bits    field        meaning
====== ======= ============ ==================================================
0      15:0    USER_TAG     from the descriptor (0 if it could not be read)
0      16      ERROR        the job ended with an error code
0      17      NONFINITE    at least one output row was poisoned
0      23:18   reserved     zero
0      31:24   CODE         error code, 0 when ERROR is clear
1      7:0     SUBCODE      parse check, 0 unless CODE is DESC_MALFORMED
1      15:8    reserved     zero
1      31:16   DINDEX       descriptor ring index of the job
2 to 7         reserved     zero
====== ======= ============ ==================================================

Error codes
-----------

==== ================ ==============================================================
code name             cause
==== ================ ==============================================================
0x01 DESC_MALFORMED   a parse check failed
0x02 DESC_READ        the descriptor read was answered SLVERR or DECERR
0x03 BT_OUT_OF_POOL   a block-table entry the job needs is at or above POOL_PAGES
0x04 BT_READ          a block-table read was answered with an error
0x05 K_READ           a K page, K per-token scale or K block-scale read was
                      answered with an error
0x06 V_READ           a V page, V per-token scale or V block-scale read was
                      answered with an error
0x07 Q_READ           a query or scale-table read was answered with an error
0x08 PS_READ          a merge job's partial-state read was answered with an error
0x09 OUT_WRITE        an output or partial-state write was answered with an error
0x0A WATCHDOG         the job ran past WDOG_LIMIT
0x0B MASK_READ        a tree-mask record read was answered with an error
0x0C ROPE_READ        a frequency-record read was answered with an error
0x0D LOGIT_READ       a logit-record read was answered with an error
==== ================ ==============================================================

A job keeps the first code it gets. When faults of one job are detected in the
same cycle, the lowest code is kept. At the ports, a job whose first faults are
errors on a K beat and a V beat taken in the same cycle ends with K_READ.

Memory layouts
--------------

Block table
  An array of 32-bit page numbers at BT_ADDR. Entry i (page i of the sequence)
  is at BT_ADDR + 4 i and holds the tokens i x PS to i x PS + PS - 1, where PS
  is the page size. An entry at or above POOL_PAGES is out of the pool.

K and V pages
  The two pools share the page numbering. Page p of a pool starts at
  POOL_BASE + p x PAGE_STRIDE. It holds one slice per KV head, and the slice of
  absolute KV head h starts at h x SLICE bytes into the page, where
  SLICE = PS x d x element bytes. Token t of the slice starts at t x d x
  element bytes into it, elements in order, little-endian. An FP4 token holds
  two elements per byte: element 2 i in bits 3:0 of byte i and element 2 i + 1
  in bits 7:4. An FP4 key is 32, 64 or 128 bytes at d = 64, 128 and 256, so a
  128-byte beat holds four, two or one keys.

Per-token scales
  With SCALE_MODE 2 every token of every KV head has one FP32 K scale and one
  FP32 V scale. The K scale of page p, KV head h, token t is at KSCALE_BASE +
  p x SCALE_STRIDE + (h x PS + t) x 4, and the V scale likewise from
  VSCALE_BASE. They are kept apart from the pages so that every page slice is a
  power of two in size and aligned to it. The scale run of one page and KV head
  (PS x 4 bytes) never crosses 4 KB, because SCALE_STRIDE is a multiple of 256.

Block scales
  An FP4 job takes its block scales from the same arrays, in every scale mode.
  Each token of each KV head has B bytes of K scales and B of V scales, one
  per block of its elements: B = d / 32 with MX, whose block b holds elements
  32 b to 32 b + 31 and has an E8M0 scale, and B = d / 16 with NV, whose block
  b holds elements 16 b to 16 b + 15 and has an FP8 E4M3 scale. B is 2 to 16.
  The K scale of block b of page p, KV head h, token t is the byte at
  KSCALE_BASE + p x SCALE_STRIDE + (h x PS + t) x B + b, and the V scale
  likewise from VSCALE_BASE. The run of one page and KV head is PS x B bytes
  (32 bytes to 1 KB), begins on a 32-byte boundary and may cross a 4 KB
  boundary.

Per-head scales
  With SCALE_MODE 1 the table at AUX_ADDR holds one pair per absolute KV head
  h: the K scale (FP32) at AUX_ADDR + 8 h and the V scale at AUX_ADDR + 8 h + 4.
  Every pass with at least one key reads the 32-byte beat that holds the pair
  of its own KV head, once, as a burst of one beat on ID 2. It does not read
  the whole table.

Queries and outputs
  BF16, d elements per row, in the order [KV head index k][token t][group
  member g]. Index k counts from 0 at KV_FIRST. The query of token t, member g
  of KV head index k is at Q_ADDR + ((k x T + t) x G + g) x 2 d, and its output
  at OUT_ADDR with the same offset.

Partial states
  A partition job writes, and a merge job reads, one record per row. The record
  is a 32-byte header followed by d FP32 output words, 32 + 4 d bytes in all.
  The header holds s (FP32) in bits 31:0, ln w in bits 63:32 in the format of
  the arithmetic specification, the empty flag in bit 64 and the poison flag in
  bit 65, with every other bit zero. The record of absolute partition p, KV head
  index k and row r (r = t x G + g, 0 to 7) is at BASE + ((p x KV_HEADS + k) x 8
  + r) x (32 + 4 d), with BASE = OUT_ADDR for a partition job and AUX_ADDR for
  a merge job. Only rows below T x G are written.

Tree-mask records
  The tree-mask table at MASK_BASE holds records of 512 bytes, and record i is
  at MASK_BASE + 512 i. A tree job uses record TREE_INDEX. Node n's bitmap (n
  from 0 to 63) is the little-endian 64-bit word at byte 8 n of the record.
  Bit m set means that node n attends tree token m. Bits at or above the job's
  TREE_SIZE are ignored, and so are the words of nodes at or above TREE_SIZE.
  A RoPE tree job takes the position of every tree token from its node's word
  (see Key rotation). Any other tree job ignores the words of nodes that no row
  of the job holds.

Frequency records
  The frequency table at ROPE_BASE holds records of 1,024 bytes, and record i
  is at ROPE_BASE + 1024 i. A RoPE job uses record ROPE_INDEX. Pair i's word
  (i from 0 to 127) is the little-endian 64-bit word at byte 8 i of the
  record. Its bits 47:0 hold F_i, the phase step of the pair per position, as
  an unsigned count of 2^-48 turns, and bits 63:48 are ignored. A job with
  rotated width R uses words 0 to R / 2 - 1, all 128 of them only at d = 256
  and R = d.

Logit records
  The logit table at LOGIT_BASE holds records of 4,096 bytes, and record i is
  at LOGIT_BASE + 4096 i. A logit job uses record LOGIT_INDEX. Bytes 0 to 3
  hold CAP, an FP32 value, and bytes 4 to 31 are ignored. The slope of query
  head q is the FP32 value at byte 32 + 4 q, where q = (KV_FIRST + k) x G + g
  for member g of KV head index k. The query heads of one KV head are thus
  consecutive, and q is below 512, so a record uses at most its first 2,080
  bytes. Every value is little-endian.

Rows, positions and masks
-------------------------

A row group is the query rows of one KV head. With group size G and T tokens,
row r (0 to 7) is active when r < T x G, and it is token t = r / G of query
head g = r mod G. Inactive rows read and write nothing.

Outside tree jobs, a query sits at position p: p = LENGTH - 1 for decode and
partition jobs, and p = QPOS + t for prefill. It attends keys lo to hi, both included, with
lo = max(0, p - W + 1) when WINDOW W is not 0 (lo = 0 otherwise) and
hi = min(p, LENGTH - 1). A row with lo > hi, or a job with LENGTH 0, has no
key. Such a row writes zeros (all d elements 0x0000), or a partial state with
the empty flag set.

A tree job checks a tree of N = TREE_SIZE draft tokens. The draft tokens are
the last N keys of the sequence, at positions PREFIX = LENGTH - N to LENGTH -
1, and key PREFIX + m is tree token m. The job's T query tokens are nodes c =
QPOS - PREFIX to QPOS - PREFIX + T - 1, so token t of the job is node c + t,
and each row takes the bitmap of its node. Every active row of a tree job has
the same bounds, lo = max(0, PREFIX - W + 1) when W is not 0 (lo = 0
otherwise) and hi = LENGTH - 1. Row r has, besides, its own lower bound lo_r =
max(0, PREFIX + c_r - W) when W is not 0 (lo_r = 0 otherwise), where c_r is the
number of set bits of its bitmap below N, or 1 when none is set. Row r attends
key j when all of these hold:

- lo <= j <= hi and j >= lo_r,
- j < PREFIX, or bit j - PREFIX of the row's bitmap is set.

A tree job's window is 0 or above 64, so the window never cuts a tree key. A
chain tree, in which node n's bitmap has bits 0 to n set, attends exactly the
keys of a prefill job with the same QPOS. Its outputs are also bit-identical to
that job's when both passes begin at the same key, as they do without a
window. With a window the tree pass begins at PREFIX - W + 1 and the prefill
pass at QPOS - W + 1, so keys can fall in other substreams and the outputs
then differ within the accuracy of the arithmetic. A row of a tree job that attends no
key writes zeros, or a partial state with the empty flag set, like any other
row with no key.

A partition job covers partitions PART_FIRST to PART_FIRST + PART_COUNT - 1.
Partition q covers block-table entries q x PART_PAGES to (q + 1) x PART_PAGES -
1, so its keys are those tokens within each row's own bounds. A partition
holding none of a row's keys writes an empty state for the row. A merge job
combines, for every active row of every KV head, partitions PART_FIRST to
PART_FIRST + PART_COUNT - 1 in that order, by the merge of the arithmetic
specification, and writes the BF16 output. A merge job takes T from 1 to
floor(8 / G) like a prefill job, so the partial states of a tree job with T
above 1 are merged by a merge job with the same G and T.

The keys of a pass run from the smallest lo to the largest hi of its active
rows, cut to its partition in a partition job. Each of them is a key item of
the pass whether or not a row attends it, and the arithmetic specification
counts them from 0 at the first. A tree pass therefore runs from lo to hi
whatever its rows' own lower bounds and bitmaps name.

The engine reads the pages of a pass entry by entry. A block-table entry is
needed when its page holds a key of at least one active row of the pass, and
the KV head's slice of that page, with its per-token or block scales, is read
once for every needed entry. A page that one job's block table names in two
entries is therefore read twice, once for the tokens of each entry, because
the engine does not compare entries. Otherwise every page a job needs is read once per
job. The engine reads no page or scale that no row needs.

Of a needed page the engine reads the 128-byte beats of the slice that hold
the pass's keys in that page, from the first to the last, and the 32-byte
beats of the per-token scales or block scales that hold their scales, again
from the first to the last, K and V alike. Such a beat can carry a token that
the pass does not need (at d = 64 a beat holds two tokens with one-byte
elements and four with FP4, a per-token scale beat holds eight, and a
block-scale beat 32 / B), and a read error on any beat that is read ends the
job with its code. Scale beats are read on ID 4 in bursts of at most eight
beats (256 bytes) that never cross a 4 KB boundary, so a run of more than
256 bytes takes two bursts or more. Where a run is cut is not specified.

Block-table entries are read in aligned 32-byte beats, once per pass, so an
entry outside the pass's range is read when it shares a beat with one inside
it. Such an entry is never checked or used.

The bitmaps arrive with the queries, after the walk of the pass has begun, so
the entries that a tree pass needs are taken from the bounds lo and hi alone.
A tree pass needs every entry that holds a key from lo to LENGTH - 1 (within
its partition), whatever its bitmaps name. Each of those pages is read once
per job, and an entry among them that is out of the pool ends the job with
BT_OUT_OF_POOL even when no bitmap names a key of its page.

The queries of every active row are read for a pass that has at least one key.
A pass with no key reads no query. A tree pass with at least one key also
reads the bitmap words of its T nodes, bytes MASK_BASE + 512 x TREE_INDEX + 8
x (QPOS - PREFIX) to that address + 8 T - 1, as one burst of the 32-byte beats
that hold them (one to three beats) on ID 2. The burst never crosses a 4 KB
boundary, because the record is 512-byte aligned. Its order against the
pass's query and scale-table reads is not specified. A tree pass with no key
reads no bitmap. A RoPE tree pass, and a tree pass with ALIBI, reads the words
of all N nodes instead (see Key rotation and Soft cap and ALiBi).

Key rotation
------------

A RoPE job applies rotary position embedding to its keys as they load. Every
key is rotated at its own position with the frequencies of the job's record
before its scores are taken. The host writes the queries already rotated, with
the same record and formula, and the engine reads them as they are. V is not
rotated.

The first R elements of a key are rotated as R / 2 pairs, and the elements from
R to d - 1 pass unchanged. Pair i, for i from 0 to R / 2 - 1, is made of these
two elements:

========= ====================== ====================
ROPE_MODE first element x        second element y
========= ====================== ====================
1         2 i                    2 i + 1
2         i                      i + R / 2
========= ====================== ====================

A key at position p turns pair i by the phase (p x F_i) mod 2^48, in units of
2^-48 of a turn, where F_i is bits 47:0 of word i of the job's frequency
record. The pair (x, y) becomes (x cos - y sin, x sin + y cos) at that angle.
The phase is exact for every key, whatever key came before it in the pass, and
the arithmetic specification defines the rotation bit for bit.

Key j sits at p = j, its absolute position in the sequence, in every pass,
partition and window, so a merge job combines the partial states of RoPE
partitions as it combines any others. In a tree job this holds for the prefix
keys (j < PREFIX). Tree key j = PREFIX + m sits at the depth of node m
instead, p = PREFIX + c_m - 1, where c_m is the number of set bits below N of
node m's bitmap, or 1 when none is set (the count that gives a row its own
lower bound). In a chain tree c_m = m + 1, so every key sits at p = j and the
job rotates its keys exactly as the prefill job with the same QPOS. A tree
key's position is at most LENGTH - 1, so every position lies from 0 to
2^24 - 2.

The host rotates each query at the position that its token has as a key, so
that a score depends on the distance between query and key. This is
LENGTH - 1 for decode jobs and for partition jobs that are not tree jobs,
QPOS + t for token t of a prefill job, and PREFIX + c_n - 1 for token t of a
tree job, where n = c + t is its node.

A key is flagged as non-finite from its elements before rotation, and the
rotation raises no flag of its own. A pair of zeros stays zero.

Every pass of a RoPE job with at least one key reads the first R / 2 words of
the job's record, bytes ROPE_BASE + 1024 x ROPE_INDEX to that address +
4 R - 1, as one burst of R / 8 beats of 32 bytes (2 to 32) on ID 2. The burst
never crosses a 4 KB boundary, because the record is 1,024-byte aligned. A
RoPE tree pass with at least one key reads the bitmap words of all N nodes,
bytes MASK_BASE + 512 x TREE_INDEX to that address + 8 N - 1, as one burst of
ceil(N / 4) beats (1 to 16) on ID 2, in place of the words of its T nodes,
because it takes the positions of its tree keys from them. A pass with no key
reads neither burst. The order of these bursts against the pass's other M
reads is given under Requests that meet.

Soft cap and ALiBi
------------------

A logit job changes the score of every row and key before the weights are
taken. With SOFTCAP set the score u becomes CAP x T(u), where T is the
engine's tanh and CAP is read from the job's logit record. With ALIBI set
the bias m_r x (p_k - p_q) is added to the score, capped or not, where m_r is
the slope of row r's query head. The cap comes first when both bits are set.
The arithmetic specification defines T, the products and the sum bit for bit.
Every finite CAP is used as given, zero, negative and subnormal included.

The engine has no divider, so software folds the cap into the scale. SM_SCALE
of a SOFTCAP job holds the softmax scale divided by CAP.

Row r of the row group of KV head index k takes the slope of query head
q = (KV_FIRST + k) x G + r mod G. The bias takes its positions from Key
rotation, in RoPE jobs and others alike. p_k is the position at which key j
is rotated, and p_q is the position at which the host rotates the query of
row r's token. The distance p_k - p_q is exact, and its magnitude is below
2^24. Every partition of a row uses the same p_q, so a merge job combines the
partial states of logit partitions as it combines any others. A chain tree
places its keys and queries exactly as the prefill job with the same QPOS, so
a chain tree with SOFTCAP or ALIBI is bit-identical to the prefill job with
the same bits when both passes begin at the same key (see Rows, positions and
masks).

A non-finite CAP flags the query of every row of a SOFTCAP pass, and a
non-finite slope flags the query of its own row in an ALIBI pass. Such a row
is poisoned as any row whose query is flagged (see Results). The cap and the
bias raise no flag of their own. The CAP of a job without SOFTCAP and the
slopes of a job without ALIBI are not read and never flag.

Every pass of a logit job with at least one key reads its record beats with
its queries, on ID 2. With SOFTCAP it reads beat 0, bytes LOGIT_BASE + 4096 x
LOGIT_INDEX to that address + 31, as a burst of one beat. With ALIBI it reads
the beats that hold the G slopes of its row group, beats 1 + floor(q0 / 8) to
1 + floor((q0 + G - 1) / 8) of the record with q0 = (KV_FIRST + k) x G, as
one burst of one or two beats. A pass with both bits reads both bursts. A tree
pass with ALIBI reads the bitmap words of all N nodes, in place of the words of
its T nodes, as a RoPE tree pass does (see Key rotation), because the bias
takes the positions of its tree keys from them. No
burst crosses a 4 KB boundary, because the record is 4 KB aligned. The pass
takes its first key only once these beats have been answered, as for its
queries. A pass with no key reads no record beat. A record read answered
SLVERR or DECERR ends the job with LOGIT_READ. The order of these bursts
against the pass's other M reads is given under Requests that meet.

Results
-------

The output of a row is its FP32 result rounded to BF16, to nearest even, with
saturation to the largest finite value. The arithmetic specification defines
the FP32 result.

A non-finite element (NaN or infinity in BF16, NaN in FP8 E4M3) or a
non-finite scale poisons rows as follows. A key is flagged when an element of
its K or V or one of its scales is non-finite. FP4 elements are always finite,
but an FP4 key is flagged when one of its K or V block scales is non-finite
(MX code 255, NV code S.1111.111), or when an element of its K or V, with its
block scale applied, has a magnitude of 2^128 or more (only MX codes 253 and
254 reach it). The arithmetic specification gives the exact rule. A row's
query is flagged when one of its elements is non-finite, and every row's query
is flagged when SM_SCALE is non-finite. A logit job adds the flags of its CAP
and slopes (see Soft cap and ALiBi). A row is poisoned when it attends a
flagged key, or when its own query is flagged and it attends at least one key.
A row of a tree job attends the keys of the rule above, so a flagged tree key
poisons exactly the rows whose bitmaps name it.
A poisoned row writes 0x7FC0 in every element, or a partial state with the
poison flag. The job completes normally and its completion entry has NONFINITE
set. A partition job that writes a partial state with the poison flag sets
NONFINITE too. A merge job poisons a row when any of its partial states for
that row is poisoned and sets NONFINITE. The NONFINITE bit of a job that ends
with an error code is not specified.

Faults and aborts
-----------------

A fault of the table below ends the job that caused it, and nothing else.

================== ==========================================================
fault              outcome
================== ==========================================================
parse check        no read for the job, completion with DESC_MALFORMED
descriptor read    completion with DESC_READ, USER_TAG 0
block-table entry  no read is ever issued to the page or to any later page
out of pool        of the job, completion with BT_OUT_OF_POOL
block-table read   as for an entry out of the pool, at the first entry of the
error              erroring beat that the job needs, completion with BT_READ
other read error   no read of the job is presented more than 24 cycles after
                   the error beat, completion with its code
write error        no further write for the job, completion with OUT_WRITE
watchdog           no further read or write for the job, completion with
                   WATCHDOG
================== ==========================================================

A read is presented in the first cycle in which its ARVALID is high, and the 24
cycles count from the handshake of the error beat. Cycles in which the port of
the read holds ARVALID high with ARREADY low are not counted, because a request
that was queued before the error waits through them. The engine takes
block-table entries in order, so it acts on a block-table read error only when
it reaches the entry named in the table above. Until then the job goes on
reading, as it does ahead of an entry out of the pool.

After a fault the job's outputs are unspecified: some rows may have been
written and others not. Reads and writes already issued are not cancelled. The
engine waits for every response of the job before it writes the job's
completion entry, and STATUS.DRAINING is set meanwhile. Jobs behind it keep
running. A response that never arrives leaves the engine draining, with the
outstanding counts in OUTST_K, OUTST_V and OUTST_M. Only reset recovers.

A completion write answered SLVERR or DECERR does not stop the engine.
IRQ_STATUS.CWERR is set, CWERR_COUNT counts it, CRING_PROD still advances, and
the next job goes on. The ring index and first two words of the first such
entry are latched in CWERR_INDEX, CWERR_WORD0 and CWERR_WORD1 and held until
software clears IRQ_STATUS.CWERR, so a second error before that does not hide
the first. After the clear the three registers keep that entry until the next
error replaces it. An error whose B handshake is no earlier than two cycles
before the clear takes effect is latched as the first of the next round.
IRQ_STATUS.CMPL and JOBS_DONE count such an entry as written.

Watchdog
--------

With WDOG_LIMIT = L above 0, a job is aborted with code WATCHDOG once it has
been charged L cycles. Only the oldest job in flight is charged, and its count
starts at 0.

- Charging starts in the cycle after the job becomes the oldest job in flight,
  that is when it has been dispatched and every earlier job's completion entry
  has been acknowledged. At the ports the first cycle charged is five cycles
  after the handshake of the descriptor's last R beat or two cycles after the
  B handshake of the previous completion entry, whichever is later (three for
  a fenced job, unless its descriptor is rejected).
- It pauses in every cycle in which the completion ring has no room, that is
  while CRING_PROD - CRING_CONS (mod 2^16) is 2^n or more or CRING_SIZE is 0.
- It stops once every read and write of the job has been answered and any
  fault of the job has been recorded. The completion entry's own write is not
  charged, because an aborted job would have to write its entry too. Neither
  is the wait for room before it.

A job that waits behind a long predecessor, on its fence, or as a descriptor
read ahead is therefore not charged, and neither is a job whose reads and
writes are all answered. The counter sees the last response and the ring's
room a few cycles after the bus does, so a test keeps a margin of a few tens
of cycles around L.

A job that already carries an error code, such as a rejected job or one that
drains after a fault, is charged in the same way but keeps its first code. The
watchdog therefore never ends a drain.

Jobs in flight and fences
-------------------------

Up to four jobs are in flight between dispatch and completion, and up to six
more descriptors may be read ahead of them and wait. DRING_TAIL counts every
descriptor read, so DRING_TAIL - CRING_PROD can reach 10. The reads of jobs in
flight may overlap. A job with FENCE set, and every merge job, issues its first
read only after every earlier job's completion entry has been acknowledged (its
write response received).

Where two jobs in flight write the same address, the order of those writes is
not specified. Software that needs an order sets FENCE on the later job.

Quiesce and enable
------------------

Clearing CTRL.ENABLE stops descriptor fetches. Jobs already fetched run to
completion. Setting CTRL.QUIESCE also stops fetches. Once no job is in flight
and nothing is outstanding on any port, STATUS.QUIESCED and IRQ_STATUS.IDLE
are set. Clearing QUIESCE resumes fetching if ENABLE is set.

Requests that meet
------------------

================================ =============================================
case                             outcome
================================ =============================================
HEAD written while the engine    safe, the engine sees the old or the new value
reads descriptors                and fetches up to it
completion ring full             the engine waits, and the watchdog does not
                                 count
CONS written while the engine    the write takes effect as BVALID rises, and the
writes an entry                  entry in progress is not affected
two jobs write one address       order not specified, unless the later job is
                                 fenced
a pass's query, scale-table,     the pass reads the values from before those
bitmap, frequency or logit       writes, and the writes land over them
record read meets an output or
partial-state write of the same
pass or a later pass of its job
one of those reads meets a write order not specified. Each beat read holds the
of an earlier pass of the same   value from before the write or the written
job                              value, and the later pass computes with the
                                 values it read.
one of those reads meets a write the value from before the write, with or
of a later job                   without FENCE
one of those reads meets a write order not specified unless the reading job is
of an earlier job in flight      fenced. Each beat read holds the value from
                                 before the write or the written value. A
                                 fenced job reads the written value.
a block-table, K/V, per-token    the value read is not specified, unless the
scale or block-scale read meets  reading job is fenced
a write of an earlier job in
flight
merge job reads partial states   it is fenced, so every earlier job's writes
                                 are acknowledged before its first read
query and scale-table reads,     issued in an order that is not specified
bitmap burst, frequency burst
and logit-record bursts of one
pass
two of those reads answered with the completion carries Q_READ, MASK_READ,
an error                         ROPE_READ or LOGIT_READ, whichever error is
                                 seen first
K and V page reads and the       issued in an order that is not specified, and
scale reads of one page          a scale beat may be read before or after the
                                 page's K and V beats
K and V scale arrays overlap     each array is read on its own, so a shared
(KSCALE_BASE and VSCALE_BASE     beat is read once for K and once for V. A
close together)                  read error on it ends the job with K_READ or
                                 V_READ, whichever response comes first
scale beat shared by needed and  the beat is read once per job, and a read
unneeded tokens of one page      error on it ends the job with K_READ (K
                                 array) or V_READ (V array), even when the
                                 erroring bytes belong to unneeded tokens
page named in two block-table    its scale beats are read once for each entry,
entries of one job               as its K and V beats are
two jobs in flight read the      each job reads them once, as it reads its
same scale beats                 pages
software writes a scale array    the scales read, and so the job's outputs, are
while a job that uses it is in   not specified
flight
software writes a tree-mask,     the words read, and so the job's outputs, are
frequency or logit record while  not specified. Every pass of the job reads the
a job that uses it is in flight  record, so software writes it before the HEAD
                                 write that covers the job and keeps it until
                                 the job's completion entry.
register write to an idle-only   ignored, SLVERR
register while not idle
AXI-Lite read and write in one   both complete, and the read returns the value
cycle to the same register       before the write
access in the first cycle after  completes normally
reset
================================ =============================================

The rows on reads that meet writes follow from the order of passes. A pass
takes its first key only after its query, scale-table, bitmap, frequency and
logit-record reads have all been answered, passes run one at a time in ring
order, and a pass issues its output or partial-state writes only once it has
ended. The reads of a pass can be issued while an earlier pass, of its own job
or of an earlier one, is still running or writing, so they can meet that
pass's writes in either order. Every write is a whole 32-byte beat, and we assume that the
memory reads and writes a beat whole, so a beat read never mixes the two
values. The beats of one burst can differ, and so can the values that two
passes read from one beat.
