const
  -- Three jobs on two tags, so job 2 reuses the tag of job 0.
  NUM_BURSTS: 3;
  NUM_JOBS: 3;
  NUM_TAGS: 2;
  NUM_IDS: 2;
  BURST_BEATS: 2;
  ROB_BEATS: 3;
  -- Set to false to let the consumer pass an aborted burst without waiting
  -- for its beats, which the checker then refutes.
  WAIT_ABORTED: true;

type
  burst_t: 0..NUM_BURSTS-1;
  job_t: 0..NUM_JOBS-1;
  tag_t: 0..NUM_TAGS-1;
  id_t: 0..NUM_IDS-1;
  beat_t: 0..BURST_BEATS-1;
  count_t: 0..BURST_BEATS;
  slot_t: 0..ROB_BEATS-1;
  fill_t: 0..ROB_BEATS;
  item_t: 0..2*NUM_BURSTS;

  -- Burst b belongs to job b, and the stream is b0, end0, b1, end1, b2, end2.
  burst_state_t: enum {B_IDLE, B_RESERVED, B_ISSUED, B_DONE, B_SKIPPED};
  slot_data_t: record
    valid: boolean;
    owner: burst_t;
    beat: beat_t;
    discarded: boolean;
  end;
  id_entry_t: record
    busy: boolean;
    burst: burst_t;
    count: count_t;
  end;
  mem_entry_t: record
    pending: boolean;
    burst: burst_t;
    sent: count_t;
  end;

var
  bstate: array [burst_t] of burst_state_t;
  boff: array [burst_t] of slot_t;
  bid: array [burst_t] of id_t;
  rob: array [slot_t] of slot_data_t;
  rob_owned: array [slot_t] of boolean;
  alloc_ptr: slot_t;
  free_ptr: slot_t;
  used: fill_t;
  plan_item: item_t;
  consume_item: item_t;
  consume_beat: beat_t;
  ids: array [id_t] of id_entry_t;
  mem: array [id_t] of mem_entry_t;
  dispatched: array [job_t] of boolean;
  completed: array [job_t] of boolean;
  abort: array [tag_t] of boolean;
  outstanding: array [job_t] of 0..1;
  next_completion: 0..NUM_JOBS;
  errors_left: 0..1;

function tag_of(j: job_t): tag_t;
begin
  return j % NUM_TAGS;
end;

function slot_add(s: slot_t; n: 0..ROB_BEATS): slot_t;
begin
  return (s + n) % ROB_BEATS;
end;

-- A job is dispatched only when no uncompleted job holds its tag.
ruleset j: job_t do
  rule "dispatch"
    !dispatched[j] & (j < NUM_TAGS | completed[j - NUM_TAGS])
  ==>
  begin
    dispatched[j] := true;
  end;
end;

-- The tag's abort bit stays set until the completion is written.
ruleset j: job_t do
  rule "abort"
    dispatched[j] & !completed[j] & !abort[tag_of(j)]
  ==>
  begin
    abort[tag_of(j)] := true;
  end;
end;

-- Planning: reserve the whole burst before anything is issued.
rule "plan burst"
  plan_item < 2*NUM_BURSTS & plan_item % 2 = 0 & dispatched[plan_item / 2]
  & used + BURST_BEATS <= ROB_BEATS
==>
var b: burst_t;
begin
  b := plan_item / 2;
  assert bstate[b] = B_IDLE "planned twice";
  boff[b] := alloc_ptr;
  for k: beat_t do
    assert !rob_owned[slot_add(alloc_ptr, k)] "slot reserved twice";
    rob_owned[slot_add(alloc_ptr, k)] := true;
  end;
  alloc_ptr := slot_add(alloc_ptr, BURST_BEATS);
  used := used + BURST_BEATS;
  bstate[b] := B_RESERVED;
  plan_item := plan_item + 1;
end;

rule "plan end marker"
  plan_item < 2*NUM_BURSTS & plan_item % 2 = 1
==>
begin
  plan_item := plan_item + 1;
end;

-- Issue in stream order: take a free ID, or skip the burst of an aborted job.
ruleset i: id_t do
  rule "issue"
    exists b: burst_t do bstate[b] = B_RESERVED
      & forall c: burst_t do c < b -> bstate[c] != B_RESERVED end end
  ==>
  var b: burst_t;
  begin
    for c: burst_t do
      if bstate[c] = B_RESERVED & (forall e: burst_t do e < c -> bstate[e] != B_RESERVED end) then
        b := c;
      end;
    end;
    if abort[tag_of(b)] then
      -- Every reserved beat is marked arrived and discarded.
      for k: beat_t do
        rob[slot_add(boff[b], k)].valid := true;
        rob[slot_add(boff[b], k)].owner := b;
        rob[slot_add(boff[b], k)].beat := k;
        rob[slot_add(boff[b], k)].discarded := true;
      end;
      bstate[b] := B_SKIPPED;
    elsif !ids[i].busy & (forall h: id_t do h < i -> ids[h].busy end) then
      ids[i].busy := true;
      ids[i].burst := b;
      ids[i].count := 0;
      bid[b] := i;
      outstanding[b] := 1;
      assert !mem[i].pending "ID reused while outstanding";
      mem[i].pending := true;
      mem[i].burst := b;
      mem[i].sent := 0;
      bstate[b] := B_ISSUED;
    end;
  end;
end;

-- Memory: any outstanding ID returns its next beat, OKAY or one error.
ruleset i: id_t; bad: boolean do
  rule "return beat"
    mem[i].pending & (!bad | errors_left > 0)
  ==>
  var b: burst_t;
  var k: beat_t;
  var s: slot_t;
  var last: boolean;
  begin
    b := mem[i].burst;
    k := mem[i].sent;
    last := (k = BURST_BEATS - 1);
    if last then
      mem[i].pending := false;
      undefine mem[i].burst;
      mem[i].sent := 0;
    else
      mem[i].sent := k + 1;
    end;
    if bad then
      errors_left := errors_left - 1;
    end;

    -- Receive side: a beat the state does not expect is an error.
    assert ids[i].busy "R beat on an idle ID";
    assert ids[i].burst = b "R beat charged to the wrong burst";
    assert ids[i].count = k "R beat out of order within its burst";
    assert !completed[b] "response after the job's completion";
    s := slot_add(boff[b], k);
    assert rob_owned[s] "beat written to a free slot";
    assert !rob[s].valid "beat overwrites a resident beat";
    rob[s].valid := true;
    rob[s].owner := b;
    rob[s].beat := k;
    rob[s].discarded := abort[tag_of(b)] | bad;
    if bad then
      abort[tag_of(b)] := true;
    end;
    if last then
      ids[i].busy := false;
      undefine ids[i].burst;
      ids[i].count := 0;
      outstanding[b] := 0;
      bstate[b] := B_DONE;
    else
      ids[i].count := k + 1;
    end;
  end;
end;

-- Consumer: beats in stream order, each checked against its owner.
rule "consume beat"
  consume_item < plan_item & consume_item % 2 = 0
  & (rob[slot_add(boff[consume_item / 2], consume_beat)].valid
     | (!WAIT_ABORTED & abort[tag_of(consume_item / 2)]))
==>
var b: burst_t;
var s: slot_t;
begin
  b := consume_item / 2;
  s := slot_add(boff[b], consume_beat);
  assert s = free_ptr "consumer out of order";
  if rob[s].valid then
    assert rob[s].owner = b "slot holds another burst";
    assert rob[s].beat = consume_beat "beats reordered";
    if !abort[tag_of(b)] then
      assert !rob[s].discarded "discarded beat used as data";
    end;
  end;
  rob[s].valid := false;
  undefine rob[s].owner;
  undefine rob[s].beat;
  rob[s].discarded := false;
  rob_owned[s] := false;
  free_ptr := slot_add(free_ptr, 1);
  used := used - 1;
  if consume_beat = BURST_BEATS - 1 then
    consume_beat := 0;
    consume_item := consume_item + 1;
  else
    consume_beat := consume_beat + 1;
  end;
end;

-- Job end: held until the job has nothing outstanding, then completed in order.
rule "job end"
  consume_item < plan_item & consume_item % 2 = 1
  & outstanding[consume_item / 2] = 0
==>
var j: job_t;
begin
  j := consume_item / 2;
  assert next_completion = j "completion out of order";
  assert !completed[j] "second completion";
  completed[j] := true;
  abort[tag_of(j)] := false;
  next_completion := next_completion + 1;
  consume_item := consume_item + 1;
end;

startstate
begin
  for b: burst_t do
    bstate[b] := B_IDLE;
    undefine boff[b];
    undefine bid[b];
  end;
  for s: slot_t do
    rob[s].valid := false;
    undefine rob[s].owner;
    undefine rob[s].beat;
    rob[s].discarded := false;
    rob_owned[s] := false;
  end;
  for i: id_t do
    ids[i].busy := false;
    undefine ids[i].burst;
    ids[i].count := 0;
    mem[i].pending := false;
    undefine mem[i].burst;
    mem[i].sent := 0;
  end;
  for j: job_t do
    dispatched[j] := false;
    completed[j] := false;
    outstanding[j] := 0;
  end;
  for t: tag_t do
    abort[t] := false;
  end;
  alloc_ptr := 0;
  free_ptr := 0;
  used := 0;
  plan_item := 0;
  consume_item := 0;
  consume_beat := 0;
  next_completion := 0;
  errors_left := 1;
end;

-- Every run ends with every job completed and the port idle.
rule "idle"
  next_completion = NUM_JOBS
==>
begin
end;

invariant "no ID on two bursts"
  forall b: burst_t do forall c: burst_t do
    (b != c & bstate[b] = B_ISSUED & bstate[c] = B_ISSUED) -> bid[b] != bid[c]
  end end;

invariant "reservations match the fill"
  used = (alloc_ptr + ROB_BEATS - free_ptr) % ROB_BEATS
  | (used = ROB_BEATS & alloc_ptr = free_ptr);

invariant "completed jobs have nothing outstanding"
  forall j: job_t do completed[j] -> outstanding[j] = 0 end;

invariant "finished means idle"
  next_completion = NUM_JOBS -> (forall i: id_t do !ids[i].busy & !mem[i].pending end);
