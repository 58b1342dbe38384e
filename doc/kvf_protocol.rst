K/V read protocol model
=======================

The K and V ports of ``hh_kvf`` keep up to 32 bursts in flight each, with
returns in any order and interleaved between IDs, while keys leave in stream
order and jobs may be aborted with reads outstanding. We checked this protocol
in Murphi before writing the reorder buffer and the ID logic. The read model
is ``model/kvf_read.m``. A second model, ``model/kvf_rob.m``, covers the reuse
of reorder-buffer slots that the early hand-back brought in. ``make model``
runs both with Rumur.

What the model holds
--------------------

The read model is one port at the smallest size at which requests collide:

- three jobs on two tags, so that job 2 reuses the tag of job 0;
- three bursts of two beats, one per job, and two IDs;
- a reorder buffer of three beats, so that a reservation waits for space that
  an earlier burst frees.

Its rules follow the RTL step by step:

============== ==============================================================
rule           action
============== ==============================================================
dispatch       a job starts once no uncompleted job holds its tag
abort          any live job's tag may be aborted at any time
plan burst     the next burst reserves all its beats, in stream order
issue          the oldest reserved burst takes the lowest free ID, or, when
               its job is aborted, is skipped and its beats marked arrived
return beat    memory sends the next beat of any outstanding ID, OKAY or
               (once) an error, which aborts the job
consume beat   the consumer takes the next beat in stream order once it has
               arrived, checks its owner and index, and frees the slot
job end        taken only when the job has nothing outstanding, and checked
               to come in submission order
============== ==============================================================

A beat that the receiving side does not expect is an error: a beat on an idle
ID, charged to another burst, out of order within its burst, written over a
resident beat or into a free slot, or arriving after its job's completion.
The invariants check that no ID serves two bursts, that the reservation count
matches the pointers, and that a completed job has nothing outstanding.
Deadlock detection is on, and every run must end with all three jobs
completed. ``make model`` explores 3,256 states of it in well under a second.

What it leaves out
------------------

- Scale reads on the M port. They use one ID, so their responses return in
  order, and they are reserved and consumed like the K and V beats.
- The second port. K and V are planned alike and share the reservation
  pointer, and each has its own IDs. The slot-reuse model holds both.
- The banked RAM and its write queue, which change when a beat becomes
  resident but not which slot it goes to. The slot-reuse model holds the
  write queue.
- Reset, the entry gate's credits and release, keys of more than one beat and
  all cycle timing.

Decisions it forced
-------------------

- A burst already issued when its job is aborted keeps its reservation until
  every beat has returned. Its beats are stored like any other, and the
  consumer passes them in order and drops their keys. With the
  constant ``WAIT_ABORTED`` set to false the consumer skips such beats at
  once, and the checker finds a late beat written into a slot that is free
  again and may be reserved by the next job (dispatch, plan, issue, abort,
  consume, return).
- A burst not yet issued when the abort comes is never issued. Its beats are
  marked resident one per cycle, so the consumer needs no second path.
- Because every beat of a job is resident before the consumer passes it, a
  job's end marker can never overtake one of its own reads. ``hh_kvf`` still
  holds JOB_END on its per-tag counts of K, V and scale bursts, and the bound
  checker asserts that they are zero when it leaves.
- A tag is reused only after the job's completion, so a late response cannot
  be charged to the tag's next job.
- The read model frees a slot when the consumer reads it. The early reuse of
  slots is the subject of the reservation model below.

Slot reuse
----------

In ``hh_kvf`` the planner reserves a slot again as soon as its K beat has been
read, although the V beat of the slot is read up to ``V_DELAY`` + ``ROPE_LAT``
+ ``LOGIT_LAT`` + 1 cycles later. It may also take back a span of 16 slots up
to 64 slots ahead of the gate, once every K and V beat of the span is
resident. The hand-back is used only inside the
gate's current pass and only while the last sampled latency of both ports is
at least 128 cycles, because a faster memory would otherwise find RREADY low.
A beat that returns into a slot whose previous beat is still unread waits in
the port's write queue, and RREADY drops while that queue is nearly full. A
pass with per-token or block scales uses the hand-back too. Its gate may wait
for a scale beat while the write queue is full, but the scales return on the M
port, whose RREADY never drops, so the wait always ends.

``model/kvf_rob.m`` follows this with both ports:

- six bursts of two beats through eight slots, so that slots are reserved
  again while their beats are unread;
- spans of two slots, handed back up to four slots ahead of the gate;
- a write queue of two entries per port;
- a V line that may hold up to four K reads whose V read is still pending.

============== ==============================================================
rule           action
============== ==============================================================
plan burst     the next burst reserves its beats once they fit
issue          each port issues the planned bursts in order
return beat    any issued burst returns its next beat while the port's queue
               has room, and the beat is stored, or queued when its slot
               still holds an unread beat
write queue    a queued beat is stored once its slot is free
read key       the gate reads the next slot once its K and V beats are
               resident, clears K and hands the slot back unless it was
               handed back early
read value     the V line reads and clears the oldest pending slot
hand back span a span at the hand-back pointer whose K and V beats are all
               resident is handed back, within the hand-back limit
============== ==============================================================

A beat stored over an unread beat, a beat returned for a slot that another
burst has reserved since, a K or V read of a beat of another burst, a slot
reserved or handed back twice, and a span handed back before the beats of its
newest reservation have arrived are all errors. The invariants check the
reservation count against the pointers and the held slots, and that the
hand-back pointer is the gate's pointer plus the slots handed back early.
Deadlock detection is on, and every run must end with every key read on both
ports. ``make model`` explores 3,580,042 states of this model in 125 seconds.

What it leaves out
^^^^^^^^^^^^^^^^^^

- Aborts and skipped bursts, IDs and error responses, which the read model
  holds. A skipped beat waits for its slot as a returned one does.
- Pass boundaries, per-token and block scales and the latency samples. The
  model hands a span back whenever the RTL could, which includes every case
  that the pass and latency conditions allow.
- Cycle timing, the banks and the capture and input registers of each port.
  The model counts the V line's lag in K reads instead of cycles.

Decisions it forced
^^^^^^^^^^^^^^^^^^^

- The early hand-back is safe only while the V line is shorter than the
  distance between a slot's K read and its next hand-back. With a V line of
  five pending reads (``V_LAG`` set to 5, one more than ``ROB_BEATS`` less
  ``AHEAD_BEATS``) the checker finds a span whose V beat of the previous round
  is still unread. The span counts as resident, it is handed back and reserved
  again, and the late V beat of the round in between returns into a slot that
  a newer burst owns. In ``hh_kvf`` at most ``V_DELAY`` + ``ROPE_LAT`` +
  ``LOGIT_LAT`` + 2 K reads (51, in a RoPE or tree-ALiBi pass with a soft cap
  or ALiBi) are ahead of the V line and a slot is handed back at least 448
  reads after it was read, so the shipped sizes hold this with room.
  ``hh_kvf_slot_chk`` checks the rule for the longest lag when it is
  elaborated, and checks at every hand-back that both beats of the slot's
  newest reservation are in.
- A full write queue never stalls the gate for good, because a queued beat
  waits for its own slot only. Every slot that the gate reads before that one
  was handed back resident or has been read already, and the model finds no
  deadlock with queues of one or two entries.

Counterexamples and their tests
-------------------------------

=================================== ====================================
counterexample                      test in the ``hh_kvf`` unit bench
=================================== ====================================
aborted beats skipped without       ``abort_late``: an aborted job's reads
waiting: a late beat lands in the   return after the next job's bursts
next job's slot                     were issued, and the next job's keys
                                    are checked
a span handed back with a stale V   ``latency_drop``: with 64-byte keys,
beat when the V line is longer      two to a beat, memory latency falls
than the buffer less the hand-back  four times from 200 to 400 cycles to
limit                               1 to 16 while spans are handed back,
                                    so new K and V beats return into
                                    slots whose old beats are unread,
                                    and rises again
=================================== ====================================

The shipped sizes keep the second counterexample out of reach, so its test
drives the nearest case that the RTL allows, and ``hh_kvf_slot_chk`` checks the
hand-back rule in every test.

The abort test also raises an abort with all 32 K IDs outstanding and runs
further jobs on the same tags afterwards.
