-- Audit log messages: port writers, event FIFOs, the merger's ordered
-- release with gaps, exclusion and inclusion, and one scheduled step. Two
-- ports, two events each, FIFO depth two. The DMA engine is reduced to a
-- drain that frees log buffer space in order, and has a model of its own.

const
  NumPorts: 2;
  NumEvents: 2;
  FifoDepth: 2;
  MaxTime: 1;
  LogDepth: 1;

  -- Rules under check; each alternative gives a counterexample
  GapAtLastReleased: true;
  InclusionAtLastReleased: true;
  AcquireRestartsOnStep: true;
  AcquireWaitsForStep: true;
  -- A port comes back only on an acquisition that starts after its
  -- exclusion. The other way, an acquired flag that stayed set through the
  -- timeout lets the port back in at once, clock still stopped.
  AcquireAfterExclusion: true;

type
  port_t: 0..NumPorts-1;
  time_t: 0..MaxTime;
  epoch_t: 0..1;
  event_id_t: 0..NumPorts*NumEvents-1;
  count_t: 0..NumEvents;

  key_t: record
    epoch: epoch_t;
    time: time_t;
  end;

  entry_kind_t: enum { EventEntry, WatermarkEntry, LossEntry };
  entry_t: record
    kind: entry_kind_t;
    key: key_t;
    acquired: boolean;
    id: event_id_t;
    count: count_t;
  end;

  fifo_t: record
    items: array [0..FifoDepth-1] of entry_t;
    count: 0..FifoDepth;
  end;

  event_state_t: enum { NotSent, Sent, Dropped, Released, Lost, Counted };
  stream_state_t: enum { Included, Draining, ExclusionHead, Excluded, Acquiring };

  writer_t: record
    running: boolean;
    stopped_once: boolean;
    acquired: boolean;
    key: key_t;
    sent: count_t;
    unreported: count_t;
    watermark_due: boolean;
  end;

  stream_t: record
    state: stream_state_t;
    has_head: boolean;
    head: entry_t;
    frontier: key_t;
    step_applied: boolean;
  end;

var
  writer: array [port_t] of writer_t;
  fifo: array [port_t] of fifo_t;
  stream: array [port_t] of stream_t;
  event_state: array [event_id_t] of event_state_t;

  phc_epoch: epoch_t;
  step_pending: boolean;
  step_done: boolean;

  last_key: key_t;
  lost_pending: 0..2*NumPorts*NumEvents;
  first_lost: key_t;
  log_fill: 0..LogDepth;
  write_ok: boolean;


function key_le(a: key_t; b: key_t): boolean;
begin
  return a.epoch < b.epoch | (a.epoch = b.epoch & a.time <= b.time);
end;

function key_lt(a: key_t; b: key_t): boolean;
begin
  return !key_le(b, a);
end;

function candidate(p: port_t): boolean;
begin
  return stream[p].has_head | stream[p].state = ExclusionHead;
end;

function head_key(p: port_t): key_t;
begin
  if stream[p].has_head then
    return stream[p].head.key;
  endif;
  return stream[p].frontier;
end;

function holds_release(p: port_t): boolean;
begin
  return stream[p].state != Excluded;
end;

procedure count_lost(key: key_t);
begin
  if lost_pending = 0 & !GapAtLastReleased then
    first_lost := key;
  endif;
  lost_pending := lost_pending + 1;
end;

-- Log buffer write: every record must keep the log in (epoch, time) order
procedure log_write(key: key_t);
begin
  if key_lt(key, last_key) then
    error "log order: a record is older than the one before it";
  endif;
  if log_fill = LogDepth then
    -- Buffer full: the record is counted in the next gap record
    count_lost(key);
    write_ok := false;
  else
    log_fill := log_fill + 1;
    write_ok := true;
  endif;
end;

-- Gap record ahead of the next record, when there is room for it
procedure write_gap();
var gap_key: key_t;
var lost_events: 0..NumPorts*NumEvents;
begin
  if lost_pending > 0 & log_fill < LogDepth then
    gap_key := last_key;
    if !GapAtLastReleased & key_lt(last_key, first_lost) then
      gap_key := first_lost;
    endif;
    lost_events := 0;
    for e: event_id_t do
      if event_state[e] = Lost then
        lost_events := lost_events + 1;
      endif;
    endfor;
    if lost_events > lost_pending then
      error "gap record counts fewer records than were lost";
    endif;
    log_write(gap_key);
    last_key := gap_key;
    lost_pending := 0;
    undefine first_lost;
    for e: event_id_t do
      if event_state[e] = Lost then
        event_state[e] := Counted;
      endif;
    endfor;
  endif;
end;

procedure take_loss(p: port_t; entry: entry_t);
var left: count_t;
begin
  left := entry.count;
  for i: 0..NumEvents-1 do
    if left > 0 & event_state[p * NumEvents + i] = Dropped then
      event_state[p * NumEvents + i] := Lost;
      left := left - 1;
    endif;
  endfor;
  for i: 1..NumEvents do
    if i <= entry.count then
      count_lost(entry.key);
    endif;
  endfor;
end;

procedure push(p: port_t; kind: entry_kind_t; id: event_id_t; count: count_t);
var n: 0..FifoDepth;
begin
  n := fifo[p].count;
  fifo[p].items[n].kind := kind;
  fifo[p].items[n].key := writer[p].key;
  fifo[p].items[n].acquired := writer[p].acquired;
  if kind = EventEntry then
    fifo[p].items[n].id := id;
  endif;
  if kind = LossEntry then
    fifo[p].items[n].count := count;
  endif;
  fifo[p].count := n + 1;
  writer[p].watermark_due := false;
end;

procedure pop(p: port_t);
begin
  for i: 0..FifoDepth-2 do
    if i + 1 < fifo[p].count then
      fifo[p].items[i] := fifo[p].items[i+1];
    else
      undefine fifo[p].items[i];
    endif;
  endfor;
  undefine fifo[p].items[FifoDepth-1];
  fifo[p].count := fifo[p].count - 1;
end;

startstate
begin
  for p: port_t do
    writer[p].running := true;
    writer[p].stopped_once := false;
    writer[p].acquired := true;
    writer[p].key.epoch := 0;
    writer[p].key.time := 0;
    writer[p].sent := 0;
    writer[p].unreported := 0;
    writer[p].watermark_due := true;
    undefine fifo[p].items;
    fifo[p].count := 0;
    stream[p].state := Included;
    stream[p].has_head := false;
    undefine stream[p].head;
    stream[p].frontier.epoch := 0;
    stream[p].frontier.time := 0;
    stream[p].step_applied := false;
  endfor;
  for e: event_id_t do
    event_state[e] := NotSent;
  endfor;
  phc_epoch := 0;
  step_pending := false;
  step_done := false;
  last_key.epoch := 0;
  last_key.time := 0;
  lost_pending := 0;
  undefine first_lost;
  log_fill := 0;
  write_ok := false;
end;

-- Port writers

ruleset p: port_t do

  rule "time advances"
    writer[p].running & writer[p].key.time < MaxTime
  ==>
    writer[p].key.time := writer[p].key.time + 1;
    writer[p].watermark_due := true;
  endrule;

  rule "event written or dropped"
    writer[p].running & writer[p].sent < NumEvents &
    (writer[p].unreported = 0 | fifo[p].count = FifoDepth)
  ==>
  var id: event_id_t;
  begin
    id := p * NumEvents + writer[p].sent;
    writer[p].sent := writer[p].sent + 1;
    if fifo[p].count = FifoDepth then
      writer[p].unreported := writer[p].unreported + 1;
      event_state[id] := Dropped;
    else
      push(p, EventEntry, id, 0);
      event_state[id] := Sent;
    endif;
  endrule;

  rule "loss entry written"
    writer[p].running & writer[p].unreported > 0 & fifo[p].count < FifoDepth
  ==>
    push(p, LossEntry, 0, writer[p].unreported);
    writer[p].unreported := 0;
  endrule;

  -- Watermarks only into an empty FIFO, once the writer's time has moved
  rule "watermark written"
    writer[p].running & fifo[p].count = 0 & writer[p].watermark_due
  ==>
    push(p, WatermarkEntry, 0, 0);
  endrule;

  -- One port's clock stops and restarts; the other port runs throughout
  -- A negative step, to the start of the new epoch
  rule "port applies the step"
    step_pending & writer[p].running & stream[p].state = Included &
    !stream[p].step_applied & writer[p].key.epoch = 0
  ==>
    writer[p].key.epoch := 1;
    writer[p].key.time := 0;
    writer[p].watermark_due := true;
    stream[p].step_applied := true;
  endrule;

  rule "port clock stops"
    p = 0 & writer[p].running & !writer[p].stopped_once
  ==>
    writer[p].running := false;
    writer[p].stopped_once := true;
  endrule;

  rule "port clock restarts"
    !writer[p].running & stream[p].state = Excluded
  ==>
    writer[p].running := true;
    writer[p].acquired := false;
  endrule;

  ruleset t: time_t do
    rule "port acquired"
      writer[p].running & stream[p].state = Excluded &
      (!AcquireWaitsForStep | !step_pending)
    ==>
      writer[p].acquired := true;
      writer[p].key.epoch := phc_epoch;
      writer[p].key.time := t;
      writer[p].watermark_due := true;
      stream[p].state := Acquiring;
      stream[p].frontier := last_key;
    endrule;

  endruleset;

endruleset;

-- Scheduled step

rule "step scheduled"
  !step_pending & !step_done
==>
  step_pending := true;
  for p: port_t do
    stream[p].step_applied := false;
    if stream[p].state = Acquiring & AcquireRestartsOnStep then
      stream[p].state := Excluded;
      writer[p].acquired := false;
    endif;
  endfor;
endrule;

-- The PHC applies the step at the same time T as the ports, and the step
-- completes once every included port has echoed it
rule "step completes"
  step_pending &
  forall p: port_t do stream[p].state != Included | stream[p].step_applied endforall
==>
  phc_epoch := 1;
  step_pending := false;
  step_done := true;
endrule;

-- Merger read side

ruleset p: port_t do

  rule "entry taken"
    !stream[p].has_head & fifo[p].count > 0 & stream[p].state != ExclusionHead
  ==>
  var entry: entry_t;
  begin
    entry := fifo[p].items[0];
    pop(p);
    if stream[p].state = Excluded | !entry.acquired then
      -- Nothing from an unacquired or excluded stream reaches the log
      if entry.kind = EventEntry then
        event_state[entry.id] := Lost;
        count_lost(entry.key);
      elsif entry.kind = LossEntry then
        take_loss(p, entry);
      endif;
    else
      if key_lt(entry.key, stream[p].frontier) & stream[p].state != Acquiring then
        error "stream went backwards";
      endif;
      stream[p].frontier := entry.key;
      if entry.kind = LossEntry then
        take_loss(p, entry);
      elsif entry.kind = EventEntry then
        if key_le(entry.key, last_key) & stream[p].state = Acquiring then
          event_state[entry.id] := Lost;
          count_lost(entry.key);
        elsif key_lt(entry.key, last_key) then
          event_state[entry.id] := Lost;
          count_lost(entry.key);
        else
          stream[p].has_head := true;
          stream[p].head := entry;
        endif;
      endif;
      -- Inclusion once the frontier passes the last released record
      if stream[p].state = Acquiring & key_lt(last_key, stream[p].frontier) then
        write_gap();
        if InclusionAtLastReleased then
          log_write(last_key);
        else
          log_write(stream[p].frontier);
          last_key := stream[p].frontier;
        endif;
        stream[p].state := Included;
      endif;
    endif;
  endrule;

  rule "port timed out"
    !writer[p].running & stream[p].state = Included
  ==>
    stream[p].state := Draining;
    if AcquireAfterExclusion then
      writer[p].acquired := false;
    endif;
  endrule;

  rule "port rejoins on a stale acquired flag"
    !AcquireAfterExclusion & stream[p].state = Excluded & writer[p].acquired &
    !writer[p].running
  ==>
    stream[p].state := Acquiring;
    stream[p].frontier := last_key;
  endrule;

  rule "stream drained"
    stream[p].state = Draining & fifo[p].count = 0 & !stream[p].has_head
  ==>
    stream[p].state := ExclusionHead;
  endrule;

  -- Release of the smallest head once every held stream has passed it
  rule "record released"
    candidate(p) &
    forall q: port_t do
      q = p | !candidate(q) | key_lt(head_key(p), head_key(q)) |
      (key_le(head_key(p), head_key(q)) & p < q)
    endforall &
    forall q: port_t do
      !holds_release(q) | key_le(head_key(p), stream[q].frontier)
    endforall
  ==>
  var key: key_t;
  begin
    key := head_key(p);
    write_gap();
    if key_lt(key, last_key) then
      error "release below the last released record";
    endif;
    log_write(key);
    last_key := key;
    if stream[p].has_head then
      if event_state[stream[p].head.id] = Released then
        error "event released twice";
      endif;
      event_state[stream[p].head.id] := (write_ok ? Released : Lost);
      stream[p].has_head := false;
      undefine stream[p].head;
    else
      stream[p].state := Excluded;
    endif;
  endrule;

endruleset;

rule "gap written"
  lost_pending > 0 & log_fill < LogDepth
==>
  write_gap();
endrule;

-- The DMA engine frees log buffer space in order, at any time
rule "log buffer drains"
  log_fill > 0
==>
  log_fill := log_fill - 1;
endrule;

-- Quiescent state: every event is in the log once or counted in a gap
rule "quiescent"
  forall p: port_t do
    (!writer[p].running | writer[p].sent = NumEvents) & writer[p].unreported = 0 &
    fifo[p].count = 0 & !stream[p].has_head & stream[p].state != Draining &
    stream[p].state != ExclusionHead
  endforall &
  lost_pending = 0 & log_fill = 0
==>
  for e: event_id_t do
    if event_state[e] != NotSent & event_state[e] != Released & event_state[e] != Counted then
      error "event neither logged nor counted";
    endif;
  endfor;
endrule;
