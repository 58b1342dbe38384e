const
  -- Six bursts of two beats through eight slots, so that slots are reserved
  -- again, with spans of two slots handed back up to four slots ahead of the
  -- gate.
  NUM_BURSTS: 6;
  BURST_BEATS: 2;
  ROB_BEATS: 8;
  SPAN_BEATS: 2;
  AHEAD_BEATS: 4;
  -- K reads whose V read is still pending. The RTL reads V exactly V_DELAY
  -- cycles after K, so at most V_DELAY + 1 K reads are ahead of V. The
  -- hand-back is safe up to ROB_BEATS - AHEAD_BEATS, and 5 here fails.
  V_LAG: 4;
  -- Entries of each port's write queue. RREADY is low while it is full.
  WQ_DEPTH: 2;

type
  burst_t: 0..NUM_BURSTS-1;
  beat_t: 0..BURST_BEATS-1;
  count_t: 0..BURST_BEATS;
  slot_t: 0..ROB_BEATS-1;
  fill_t: 0..ROB_BEATS;
  port_t: 0..1;  -- 0 is K, 1 is V
  ahead_t: 0..AHEAD_BEATS;
  lag_t: 0..V_LAG;
  wq_t: 0..WQ_DEPTH;
  next_t: 0..NUM_BURSTS;

  beat_ref_t: record
    valid: boolean;
    burst: burst_t;
    beat: beat_t;
  end;

var
  -- planner and reservation ledger
  planned: next_t;
  boff: array [burst_t] of slot_t;
  alloc_ptr: slot_t;
  free_ptr: slot_t;
  used: fill_t;
  held: array [slot_t] of boolean;
  last_rsv: array [slot_t] of beat_ref_t;  -- newest reservation of each slot

  -- read ports
  issued: array [port_t] of next_t;
  sent: array [port_t] of array [burst_t] of count_t;
  resident: array [port_t] of array [slot_t] of beat_ref_t;
  wq: array [port_t] of array [0..WQ_DEPTH-1] of beat_ref_t;

  -- gate, V line and early free
  read_burst: next_t;
  read_beat: beat_t;
  v_burst: burst_t;
  v_beat: beat_t;
  v_pending: lag_t;
  read_ptr: slot_t;
  ahead_ptr: slot_t;
  ahead_count: ahead_t;

function slot_add(s: slot_t; n: 0..ROB_BEATS): slot_t;
begin
  return (s + n) % ROB_BEATS;
end;

function wq_fill(p: port_t): wq_t;
var n: wq_t;
begin
  n := 0;
  for e: 0..WQ_DEPTH-1 do
    if wq[p][e].valid then n := n + 1; end;
  end;
  return n;
end;

function held_count(): fill_t;
var n: fill_t;
begin
  n := 0;
  for s: slot_t do
    if held[s] then n := n + 1; end;
  end;
  return n;
end;

procedure hand_back(n: 0..ROB_BEATS);
begin
  for k: 0..ROB_BEATS-1 do
    if k < n then
      assert held[slot_add(free_ptr, k)] "slot handed back twice";
      held[slot_add(free_ptr, k)] := false;
    end;
  end;
  free_ptr := slot_add(free_ptr, n);
  used := used - n;
end;

procedure store(p: port_t; b: burst_t; k: beat_t);
var s: slot_t;
begin
  s := slot_add(boff[b], k);
  assert !resident[p][s].valid "beat stored over an unread beat";
  resident[p][s].valid := true;
  resident[p][s].burst := b;
  resident[p][s].beat := k;
end;

-- Planning: a burst reserves all its beats when they fit.
rule "plan burst"
  planned < NUM_BURSTS & used + BURST_BEATS <= ROB_BEATS
==>
begin
  boff[planned] := alloc_ptr;
  for k: beat_t do
    assert !held[slot_add(alloc_ptr, k)] "slot reserved twice";
    held[slot_add(alloc_ptr, k)] := true;
    last_rsv[slot_add(alloc_ptr, k)].valid := true;
    last_rsv[slot_add(alloc_ptr, k)].burst := planned;
    last_rsv[slot_add(alloc_ptr, k)].beat := k;
  end;
  alloc_ptr := slot_add(alloc_ptr, BURST_BEATS);
  used := used + BURST_BEATS;
  planned := planned + 1;
end;

-- Each port issues the planned bursts in order, with IDs to spare.
ruleset p: port_t do
  rule "issue"
    issued[p] < planned
  ==>
  begin
    issued[p] := issued[p] + 1;
  end;
end;

-- Memory: any issued burst returns its next beat while RREADY is high. A beat
-- whose slot still holds an unread beat waits in the write queue.
ruleset p: port_t; b: burst_t do
  rule "return beat"
    b < issued[p] & sent[p][b] < BURST_BEATS & wq_fill(p) < WQ_DEPTH
  ==>
  var k: beat_t;
  var s: slot_t;
  var parked: boolean;
  begin
    k := sent[p][b];
    sent[p][b] := k + 1;
    s := slot_add(boff[b], k);
    assert last_rsv[s].valid & last_rsv[s].burst = b & last_rsv[s].beat = k
      "beat returned for a slot reserved by another burst";
    if resident[p][s].valid then
      parked := false;
      for e: 0..WQ_DEPTH-1 do
        if !parked & !wq[p][e].valid then
          wq[p][e].valid := true;
          wq[p][e].burst := b;
          wq[p][e].beat := k;
          parked := true;
        end;
      end;
    else
      store(p, b, k);
    end;
  end;
end;

ruleset p: port_t; e: 0..WQ_DEPTH-1 do
  rule "write from queue"
    wq[p][e].valid & !resident[p][slot_add(boff[wq[p][e].burst], wq[p][e].beat)].valid
  ==>
  begin
    store(p, wq[p][e].burst, wq[p][e].beat);
    wq[p][e].valid := false;
    undefine wq[p][e].burst;
    undefine wq[p][e].beat;
  end;
end;

-- Gate: the next key once K and V of its slot are resident. K is read and
-- cleared now, V later by the V line. A slot not handed back early is
-- handed back as K reads it.
rule "read key"
  read_burst < planned & v_pending < V_LAG
  & resident[0][read_ptr].valid & resident[1][read_ptr].valid
==>
begin
  assert read_ptr = slot_add(boff[read_burst], read_beat) "gate out of slot order";
  assert resident[0][read_ptr].burst = read_burst & resident[0][read_ptr].beat = read_beat
    "K beat of another burst read";
  resident[0][read_ptr].valid := false;
  undefine resident[0][read_ptr].burst;
  undefine resident[0][read_ptr].beat;
  if ahead_count = 0 then
    assert free_ptr = read_ptr "hand-back pointer lost";
    hand_back(1);
    ahead_ptr := slot_add(ahead_ptr, 1);
  else
    ahead_count := ahead_count - 1;
  end;
  read_ptr := slot_add(read_ptr, 1);
  v_pending := v_pending + 1;
  if read_beat = BURST_BEATS - 1 then
    read_beat := 0;
    read_burst := read_burst + 1;
  else
    read_beat := read_beat + 1;
  end;
end;

rule "read value"
  v_pending > 0
==>
var s: slot_t;
begin
  s := slot_add(boff[v_burst], v_beat);
  assert resident[1][s].valid "V line reads a beat that has not arrived";
  assert resident[1][s].burst = v_burst & resident[1][s].beat = v_beat
    "V beat of another burst read";
  resident[1][s].valid := false;
  undefine resident[1][s].burst;
  undefine resident[1][s].beat;
  v_pending := v_pending - 1;
  if v_beat = BURST_BEATS - 1 then
    v_beat := 0;
    if v_burst < NUM_BURSTS - 1 then v_burst := v_burst + 1; end;
  else
    v_beat := v_beat + 1;
  end;
end;

-- Early free: a span whose K and V beats are all resident, at the hand-back
-- pointer, while the memory looks slow (any time here).
rule "hand back span"
  ahead_ptr % SPAN_BEATS = 0 & ahead_count + SPAN_BEATS <= AHEAD_BEATS
  & forall k: 0..SPAN_BEATS-1 do
      resident[0][slot_add(ahead_ptr, k)].valid & resident[1][slot_add(ahead_ptr, k)].valid
    end
==>
begin
  assert free_ptr = ahead_ptr "hand-back pointer lost";
  for k: 0..SPAN_BEATS-1 do
    assert last_rsv[slot_add(ahead_ptr, k)].valid
      & resident[0][slot_add(ahead_ptr, k)].burst = last_rsv[slot_add(ahead_ptr, k)].burst
      & resident[1][slot_add(ahead_ptr, k)].burst = last_rsv[slot_add(ahead_ptr, k)].burst
      & resident[0][slot_add(ahead_ptr, k)].beat = last_rsv[slot_add(ahead_ptr, k)].beat
      & resident[1][slot_add(ahead_ptr, k)].beat = last_rsv[slot_add(ahead_ptr, k)].beat
      "span handed back before the beats of its last reservation arrived";
  end;
  hand_back(SPAN_BEATS);
  ahead_ptr := slot_add(ahead_ptr, SPAN_BEATS);
  ahead_count := ahead_count + SPAN_BEATS;
end;

-- Every run ends with every key read on both ports.
rule "idle"
  read_burst = NUM_BURSTS & v_pending = 0
==>
begin
end;

startstate
begin
  planned := 0;
  for b: burst_t do
    undefine boff[b];
  end;
  alloc_ptr := 0;
  free_ptr := 0;
  used := 0;
  for s: slot_t do
    held[s] := false;
    last_rsv[s].valid := false;
    undefine last_rsv[s].burst;
    undefine last_rsv[s].beat;
  end;
  for p: port_t do
    issued[p] := 0;
    for b: burst_t do
      sent[p][b] := 0;
    end;
    for s: slot_t do
      resident[p][s].valid := false;
      undefine resident[p][s].burst;
      undefine resident[p][s].beat;
    end;
    for e: 0..WQ_DEPTH-1 do
      wq[p][e].valid := false;
      undefine wq[p][e].burst;
      undefine wq[p][e].beat;
    end;
  end;
  read_burst := 0;
  read_beat := 0;
  v_burst := 0;
  v_beat := 0;
  v_pending := 0;
  read_ptr := 0;
  ahead_ptr := 0;
  ahead_count := 0;
end;

invariant "reservations within the buffer"
  used = (alloc_ptr + ROB_BEATS - free_ptr) % ROB_BEATS
  | (used = ROB_BEATS & alloc_ptr = free_ptr);

invariant "held slots are counted"
  used = held_count();

invariant "hand-back pointer ahead of the gate"
  ahead_ptr = slot_add(read_ptr, ahead_count);

invariant "finished means drained"
  (read_burst = NUM_BURSTS & v_pending = 0)
  -> (forall p: port_t do forall s: slot_t do !resident[p][s].valid end end);
