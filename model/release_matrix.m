-- Merger release pipeline, one rule firing per core cycle. Two streams, two
-- events each, FIFO depth two. Each stream has a successor slot read from
-- its FIFO a cycle ahead, a head register and a frontier. A registered
-- precedence matrix names the smaller head of every pair, and the smallest
-- head is released when it is not above the frontier of any gating stream.
-- Stream 1 starts excluded and is acquired at a cycle of the model's choice.

const
  NumStreams: 2;
  NumEvents: 2;
  FifoDepth: 2;
  MaxTime: 3;

  -- Cycles between a frontier or gating change and the release check
  FrontierDelay: 1;
  -- A new head is compared with the new values of the other heads, also
  -- when two heads change in the same cycle
  CompareNewHeads: true;
  -- An acquired stream's frontier holds release from its first cycle
  GateAtAcquire: true;
  -- Release stalls while the gate's view trails an acquisition
  AcquireStallsRelease: true;

type
  stream_t: 0..NumStreams-1;
  time_t: 0..MaxTime;
  count_t: 0..NumEvents;
  delay_t: 0..FrontierDelay;
  action_t: enum { Idle, Advance, Event, Watermark };

  entry_t: record
    is_event: boolean;
    key: time_t;
  end;

  slot_t: record
    valid: boolean;
    key: time_t;
  end;

  stage_t: record
    gating: boolean;
    valid: boolean;
    key: time_t;
  end;

var
  -- Writer side
  now: array [stream_t] of time_t;
  written: array [stream_t] of count_t;
  fifo: array [stream_t] of array [0..FifoDepth-1] of entry_t;
  fill: array [stream_t] of 0..FifoDepth;

  -- Read side
  succ: array [stream_t] of slot_t;
  head: array [stream_t] of slot_t;
  frontier: array [stream_t] of slot_t;
  acquired: array [stream_t] of boolean;
  gating: array [stream_t] of boolean;
  before: array [stream_t] of array [stream_t] of boolean;
  stage: array [delay_t] of array [stream_t] of stage_t;

  released: array [stream_t] of count_t;
  released_any: boolean;
  last_released: time_t;
  acquire_stall: delay_t;

function smaller(a: time_t; i: stream_t; b: time_t; j: stream_t): boolean;
begin
  return a < b | (a = b & i < j);
end;

-- What the release check sees of stream s
function gate(s: stream_t): stage_t;
var view: stage_t;
begin
  if FrontierDelay = 0 then
    view.gating := gating[s];
    view.valid := frontier[s].valid;
    if frontier[s].valid then
      view.key := frontier[s].key;
    endif;
    return view;
  endif;
  return stage[FrontierDelay - 1][s];
end;

startstate
begin
  for s: stream_t do
    now[s] := 0;
    written[s] := 0;
    undefine fifo[s];
    fill[s] := 0;
    succ[s].valid := false;
    undefine succ[s].key;
    head[s].valid := false;
    undefine head[s].key;
    frontier[s].valid := s = 0;
    if s = 0 then
      frontier[s].key := 0;
    else
      undefine frontier[s].key;
    endif;
    acquired[s] := s = 0;
    gating[s] := s = 0;
    released[s] := 0;
    for t: stream_t do
      before[s][t] := false;
    endfor;
  endfor;
  for d: delay_t do
    for s: stream_t do
      stage[d][s].gating := gating[s];
      stage[d][s].valid := frontier[s].valid;
      if frontier[s].valid then
        stage[d][s].key := frontier[s].key;
      else
        undefine stage[d][s].key;
      endif;
    endfor;
  endfor;
  released_any := false;
  last_released := 0;
  acquire_stall := 0;
end;

ruleset a0: action_t; a1: action_t; acquire: boolean do
  rule "cycle"
    (!acquire | !acquired[1])
  ==>
  var action: array [stream_t] of action_t;
  var winner: stream_t;
  var found: boolean;
  var eligible: boolean;
  var popped: array [stream_t] of boolean;
  var new_head: array [stream_t] of slot_t;
  var new_succ: array [stream_t] of slot_t;
  var new_frontier: array [stream_t] of slot_t;
  var new_fill: array [stream_t] of 0..FifoDepth;
  var new_fifo: array [stream_t] of array [0..FifoDepth-1] of entry_t;
  var view: stage_t;
  begin
    action[0] := a0;
    action[1] := a1;

    -- Release: the head whose matrix row is all set, checked against the
    -- frontiers that the gate sees
    found := false;
    for s: stream_t do
      if head[s].valid & !found then
        if forall t: stream_t do t = s | !head[t].valid | before[s][t] endforall then
          winner := s;
          found := true;
        endif;
      endif;
    endfor;
    eligible := false;
    if found & acquire_stall = 0 then
      eligible := true;
      for t: stream_t do
        view := gate(t);
        if view.gating & (!view.valid | view.key < head[winner].key) then
          eligible := false;
        endif;
      endfor;
    endif;
    for s: stream_t do
      popped[s] := false;
    endfor;
    if eligible then
      if released_any & head[winner].key < last_released then
        error "log order: released below the last released record";
      endif;
      for t: stream_t do
        if acquired[t] & (!frontier[t].valid | frontier[t].key < head[winner].key) &
           written[t] < NumEvents & now[t] < head[winner].key then
          -- The stream can still write below this record
          error "released above the frontier of a gating stream";
        endif;
      endfor;
      last_released := head[winner].key;
      released_any := true;
      released[winner] := released[winner] + 1;
      popped[winner] := true;
    endif;

    -- Heads: a popped or empty head takes the successor
    for s: stream_t do
      new_head[s] := head[s];
      new_succ[s] := succ[s];
      if (popped[s] | !head[s].valid) & succ[s].valid then
        new_head[s] := succ[s];
        new_succ[s].valid := false;
        undefine new_succ[s].key;
      elsif popped[s] then
        new_head[s].valid := false;
        undefine new_head[s].key;
      endif;
    endfor;

    -- Matrix rows of the heads that changed
    for s: stream_t do
      if new_head[s].valid & (!head[s].valid | popped[s]) then
        for t: stream_t do
          if t != s then
            if CompareNewHeads then
              if new_head[t].valid then
                before[s][t] := smaller(new_head[s].key, s, new_head[t].key, t);
                before[t][s] := !before[s][t];
              endif;
            elsif head[t].valid then
              before[s][t] := smaller(new_head[s].key, s, head[t].key, t);
              before[t][s] := !before[s][t];
            endif;
          endif;
        endfor;
      endif;
    endfor;

    -- Successor slots read from the FIFOs, frontiers follow what is taken
    for s: stream_t do
      new_frontier[s] := frontier[s];
      new_fill[s] := fill[s];
      new_fifo[s] := fifo[s];
      if fill[s] > 0 & (!fifo[s][0].is_event | !new_succ[s].valid) then
        new_frontier[s].valid := true;
        new_frontier[s].key := fifo[s][0].key;
        if fifo[s][0].is_event then
          new_succ[s].valid := true;
          new_succ[s].key := fifo[s][0].key;
        endif;
        if FifoDepth > 1 & fill[s] > 1 then
          new_fifo[s][0] := fifo[s][1];
        else
          undefine new_fifo[s][0];
        endif;
        undefine new_fifo[s][FifoDepth - 1];
        new_fill[s] := fill[s] - 1;
      endif;
    endfor;

    -- Writers: stream 1 writes nothing until it is acquired
    for s: stream_t do
      if acquired[s] then
        switch action[s]
        case Advance:
          if now[s] < MaxTime then
            now[s] := now[s] + 1;
          endif;
        case Event:
          if written[s] < NumEvents & new_fill[s] < FifoDepth then
            new_fifo[s][new_fill[s]].is_event := true;
            new_fifo[s][new_fill[s]].key := now[s];
            new_fill[s] := new_fill[s] + 1;
            written[s] := written[s] + 1;
          endif;
        case Watermark:
          if fill[s] = 0 & new_fill[s] = 0 then
            new_fifo[s][0].is_event := false;
            new_fifo[s][0].key := now[s];
            new_fill[s] := 1;
          endif;
        endswitch;
      endif;
    endfor;

    -- The gate's view trails by the stated delay
    for d: delay_t do
      if FrontierDelay > 0 & d = FrontierDelay - 1 & d > 0 then
        stage[d] := stage[d - 1];
      endif;
    endfor;
    for s: stream_t do
      if FrontierDelay > 0 then
        stage[0][s].gating := gating[s];
        stage[0][s].valid := frontier[s].valid;
        if frontier[s].valid then
          stage[0][s].key := frontier[s].key;
        else
          undefine stage[0][s].key;
        endif;
      endif;
    endfor;

    -- Acquisition: the frontier holds release at the last released record
    if acquire_stall > 0 then
      acquire_stall := acquire_stall - 1;
    endif;
    if acquire then
      if AcquireStallsRelease then
        acquire_stall := FrontierDelay;
      endif;
      acquired[1] := true;
      now[1] := last_released;
      if GateAtAcquire then
        gating[1] := true;
        new_frontier[1].valid := true;
        new_frontier[1].key := last_released;
      endif;
    elsif acquired[1] & !gating[1] & new_frontier[1].valid then
      -- Without the rule, the stream gates once its first entry is taken
      gating[1] := true;
    endif;

    for s: stream_t do
      head[s] := new_head[s];
      succ[s] := new_succ[s];
      frontier[s] := new_frontier[s];
      fill[s] := new_fill[s];
      fifo[s] := new_fifo[s];
    endfor;
  endrule;
endruleset;

-- Every event written has been released once and nothing is held
rule "quiescent"
  forall s: stream_t do
    (written[s] = NumEvents | (s = 1 & !acquired[s])) & fill[s] = 0 &
    !succ[s].valid & !head[s].valid
  endforall
==>
  for s: stream_t do
    if released[s] != written[s] then
      error "an event was released twice or never";
    endif;
  endfor;
endrule;
