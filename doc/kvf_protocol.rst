K/V read protocol model
=======================

The K and V ports of ``hh_kvf`` keep up to 32 bursts in flight each, with
returns in any order and interleaved between IDs, while keys leave in stream
order and jobs may be aborted with reads outstanding. We checked this protocol
in Murphi before writing the reorder buffer and the ID logic. The model is
``model/kvf_read.m`` and ``make model`` runs it with Rumur.

What the model holds
--------------------

The model is one port at the smallest size at which requests collide:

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
completed. The model explores 3,256 states in well under a second.

What it leaves out
------------------

- Scale reads on the M port. They use one ID, so their responses return in
  order, and they are reserved and consumed like the K and V beats.
- The second port. K and V are planned alike and share the reservation
  pointer, and each has its own IDs.
- The banked RAM and its write queue, which change when a beat becomes
  resident but not which slot it goes to.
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
- The model frees a slot when the consumer reads it. In ``hh_kvf`` the
  planner reserves a slot again as soon as its K beat has been read, although
  the V beat of the slot is read ``V_DELAY`` cycles later. A new V beat for
  that slot, or a skipped beat, therefore waits in the write queue until the
  old one has been read. The model leaves this out, and the port bench
  ``tb_kvf_port.sv`` and the ``short`` test cover it.
- The planner may also take back a span of 16 slots up to 64 slots ahead of
  the consumer, once every K and V beat of the span is resident. A beat that a
  new burst returns into such a slot before the consumer has read it waits in
  the write queue, as above, so nothing is overwritten. The hand-back is used
  only inside the consumer's current pass, and only while the last sampled
  latency of both ports is at least 128 cycles, because a faster memory would
  otherwise find RREADY low. A pass with per-token scales uses it too. Its gate
  may wait for a scale beat while the write queue is full, but the scales
  return on the M port, whose RREADY never drops, so the wait always ends. The
  model leaves this out. ``hh_kvf_ahead_chk`` holds its pointers and counts in
  every test, and the ``kvf_*`` unit tests run it against short and long
  latencies.

Counterexamples and their tests
-------------------------------

=================================== ====================================
counterexample                      test in the ``hh_kvf`` unit bench
=================================== ====================================
aborted beats skipped without       ``abort_late``: an aborted job's reads
waiting: a late beat lands in the   return after the next job's bursts
next job's slot                     were issued, and the next job's keys
                                    are checked
=================================== ====================================

The abort test also raises an abort with all 32 K IDs outstanding and runs
further jobs on the same tags afterwards.
