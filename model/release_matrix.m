-- Merger release, one rule firing per core cycle. Two ports, each with a TX
-- and an RX stream, and every FIFO holds one entry. The two FIFOs of a port
-- share one read port that returns the row requested in the cycle before. Port 0 writes one event
-- on each stream, port 1 one TX event, and its RX stream only moves its
-- frontier. A port keeps one time. TX stamps one step ahead of it (the egress
-- latency) and RX at it (the ingress latency, taken as zero). A stream keeps
-- a head and a frontier. The pre-merge moves the smaller stream head of a
-- port into the port's successor slot once it is not above the other
-- stream's next possible time. A registered precedence matrix over the port
-- heads releases the smallest once it is not above the gate's view of the
-- frontier of every gating port. Port 1 starts excluded and is acquired at a
-- cycle and a time of the model's choice, possibly below the last released
-- record.

const
  NumPorts: 2;
  NumStreams: 2;
  NumEvents: 1;
  MaxTime: 3;

  -- Cycles between a port frontier and the release check that uses it
  FrontierDelay: 2;
  -- A stream's next possible time is its head when it has one, else its
  -- frontier
  NextIsHead: true;
  -- A new port head is compared with the new values of the other heads, also
  -- when two heads change in the same cycle
  CompareNewHeads: true;
  -- Release stalls while the gate's view trails an acquisition
  AcquireStallsRelease: true;
  -- A successor below the last released record is dropped before it can
  -- become a head
  DropBelowLast: true;
  -- The two streams of a port share one read port, whose data comes the
  -- cycle after the request, and only the entry read is used
  SharedReadPort: true;
  -- With no stream needing a head, the read port fetches ahead for the
  -- stream that the pre-merge takes first
  FetchFirstStream: true;

type
  port_t: 0..NumPorts-1;
  stream_t: 0..NumStreams-1;
  time_t: 0..MaxTime;
  count_t: 0..NumEvents;
  delay_t: 0..FrontierDelay-1;
  action_t: enum { Idle, Advance, TxEvent, RxEvent };

  slot_t: record
    valid: boolean;
    key: time_t;
    must: boolean;
  end;

  entry_t: record
    valid: boolean;
    is_event: boolean;
    key: time_t;
    must: boolean;
  end;

  view_t: record
    gating: boolean;
    valid: boolean;
    key: time_t;
  end;

  fetch_t: record
    valid: boolean;
    stream: stream_t;
  end;

var
  -- Writers
  now: array [port_t] of time_t;
  written: array [port_t] of array [stream_t] of count_t;
  fifo: array [port_t] of array [stream_t] of entry_t;
  fetched: array [port_t] of fetch_t;
  turn: array [port_t] of boolean;

  -- Streams
  head: array [port_t] of array [stream_t] of slot_t;
  frontier: array [port_t] of array [stream_t] of slot_t;

  -- Port sources and the matrix
  succ: array [port_t] of slot_t;
  phead: array [port_t] of slot_t;
  before: array [port_t] of array [port_t] of boolean;
  acquired: array [port_t] of boolean;
  view: array [delay_t] of array [port_t] of view_t;
  hold: 0..FrontierDelay;

  released: array [port_t] of 0..NumStreams*NumEvents;
  dropped: array [port_t] of 0..NumStreams*NumEvents;
  released_any: boolean;
  last_released: time_t;

-- Events each stream writes
function quota(p: port_t; s: stream_t): count_t;
begin
  if p = 1 & s = 1 then
    return 0;
  endif;
  return NumEvents;
end;

-- Time a stream stamps at
function stamp(p: port_t; s: stream_t): time_t;
begin
  if s = 0 & now[p] < MaxTime then
    return now[p] + 1;
  endif;
  return now[p];
end;

function smaller(a: time_t; i: port_t; b: time_t; j: port_t): boolean;
begin
  return a < b | (a = b & i < j);
end;

-- Port 1's RX stream carries watermarks only, so the model gives the shared
-- read port to port 0 alone and lets port 1 read both its FIFOs at once
function shared(p: port_t): boolean;
begin
  return SharedReadPort & p = 0;
end;

-- Next possible time of a stream
function next_valid(p: port_t; s: stream_t): boolean;
begin
  return (NextIsHead & head[p][s].valid) | frontier[p][s].valid;
end;

function next_key(p: port_t; s: stream_t): time_t;
begin
  if NextIsHead & head[p][s].valid then
    return head[p][s].key;
  endif;
  return frontier[p][s].key;
end;

-- TX goes first on equal times
function tx_first(p: port_t): boolean;
begin
  if !next_valid(p, 1) then
    return true;
  endif;
  if !next_valid(p, 0) then
    return false;
  endif;
  return !(next_key(p, 1) < next_key(p, 0));
end;

startstate
begin
  for p: port_t do
    now[p] := 0;
    for s: stream_t do
      written[p][s] := 0;
      fifo[p][s].valid := false;
      undefine fifo[p][s].is_event;
      undefine fifo[p][s].key;
      undefine fifo[p][s].must;
      head[p][s].valid := false;
      undefine head[p][s].key;
      undefine head[p][s].must;
      frontier[p][s].valid := p = 0;
      if p = 0 then
        frontier[p][s].key := 0;
      else
        undefine frontier[p][s].key;
      endif;
      undefine frontier[p][s].must;
    endfor;
    fetched[p].valid := false;
    undefine fetched[p].stream;
    turn[p] := false;
    succ[p].valid := false;
    undefine succ[p].key;
    undefine succ[p].must;
    phead[p].valid := false;
    undefine phead[p].key;
    undefine phead[p].must;
    acquired[p] := p = 0;
    for q: port_t do
      before[p][q] := false;
    endfor;
    released[p] := 0;
    dropped[p] := 0;
  endfor;
  for d: delay_t do
    for p: port_t do
      view[d][p].gating := p = 0;
      view[d][p].valid := p = 0;
      if p = 0 then
        view[d][p].key := 0;
      else
        undefine view[d][p].key;
      endif;
    endfor;
  endfor;
  hold := 0;
  released_any := false;
  last_released := 0;
end;

ruleset a0: action_t; a1: action_t; acquire: boolean; start: time_t do
  rule "cycle"
    (!acquire | !acquired[1]) & (acquire | start = 0) & a1 != RxEvent
  ==>
  var action: array [port_t] of action_t;
  var winner: port_t;
  var found: boolean;
  var eligible: boolean;
  var pop: array [port_t] of boolean;
  var below: array [port_t] of boolean;
  var free: array [port_t] of boolean;
  var first: boolean;
  var go: array [stream_t] of boolean;
  var taken: array [port_t] of array [stream_t] of boolean;
  var new_phead: array [port_t] of slot_t;
  var new_succ: array [port_t] of slot_t;
  var new_head: array [port_t] of array [stream_t] of slot_t;
  var new_view: array [port_t] of view_t;
  var last_seen: time_t;
  var s0: stream_t;
  var seen_any: boolean;
  var useful: array [stream_t] of boolean;
  var needy: array [stream_t] of boolean;
  begin
    action[0] := a0;
    action[1] := a1;
    last_seen := last_released;
    seen_any := released_any;

    -- Port frontiers as the gate will see them: the lower stream time, the
    -- successor left out
    for p: port_t do
      new_view[p].gating := acquired[p];
      new_view[p].valid := next_valid(p, 0) & next_valid(p, 1);
      if new_view[p].valid then
        if tx_first(p) then
          new_view[p].key := next_key(p, 0);
        else
          new_view[p].key := next_key(p, 1);
        endif;
      else
        undefine new_view[p].key;
      endif;
    endfor;

    -- Release: the head whose matrix row is all set, against the gate's view
    found := false;
    for p: port_t do
      if phead[p].valid & !found then
        if forall q: port_t do q = p | !phead[q].valid | before[p][q] endforall then
          winner := p;
          found := true;
        endif;
      endif;
    endfor;
    eligible := false;
    if found & hold = 0 then
      eligible := true;
      for q: port_t do
        if view[FrontierDelay - 1][q].gating &
           (!view[FrontierDelay - 1][q].valid |
            view[FrontierDelay - 1][q].key < phead[winner].key) then
          eligible := false;
        endif;
      endfor;
    endif;
    for p: port_t do
      pop[p] := false;
    endfor;
    if eligible then
      if released_any & phead[winner].key < last_released then
        error "log order: released below the last released record";
      endif;
      last_released := phead[winner].key;
      released_any := true;
      released[winner] := released[winner] + 1;
      pop[winner] := true;
    endif;

    -- Successors below the last release seen are dropped, a popped or empty
    -- head takes an offered successor
    for p: port_t do
      below[p] := DropBelowLast & succ[p].valid & seen_any & succ[p].key < last_seen;
      free[p] := !succ[p].valid | pop[p] | !phead[p].valid;
      new_phead[p] := phead[p];
      new_succ[p] := succ[p];
      if below[p] then
        if succ[p].must then
          error "an event of a gating port was dropped";
        endif;
        dropped[p] := dropped[p] + 1;
        new_succ[p].valid := false;
        undefine new_succ[p].key;
        undefine new_succ[p].must;
      elsif (pop[p] | !phead[p].valid) & succ[p].valid then
        new_phead[p] := succ[p];
        new_succ[p].valid := false;
        undefine new_succ[p].key;
        undefine new_succ[p].must;
      elsif pop[p] then
        new_phead[p].valid := false;
        undefine new_phead[p].key;
        undefine new_phead[p].must;
      endif;
    endfor;

    -- Matrix rows of the heads that changed
    for p: port_t do
      if new_phead[p].valid & (!phead[p].valid | pop[p]) then
        for q: port_t do
          if q != p then
            if CompareNewHeads then
              if new_phead[q].valid then
                before[p][q] := smaller(new_phead[p].key, p, new_phead[q].key, q);
                before[q][p] := !before[p][q];
              endif;
            elsif phead[q].valid then
              before[p][q] := smaller(new_phead[p].key, p, phead[q].key, q);
              before[q][p] := !before[p][q];
            endif;
          endif;
        endfor;
      endif;
    endfor;

    -- Pre-merge: the smaller stream head moves into a free successor slot
    for p: port_t do
      first := tx_first(p);
      go[0] := head[p][0].valid & first & next_valid(p, 1);
      go[1] := head[p][1].valid & !first & next_valid(p, 0);
      for s: stream_t do
        taken[p][s] := false;
        new_head[p][s] := head[p][s];
        if acquired[p] & free[p] & go[s] then
          taken[p][s] := true;
          new_succ[p] := head[p][s];
          new_head[p][s].valid := false;
          undefine new_head[p][s].key;
          undefine new_head[p][s].must;
        endif;
      endfor;
    endfor;

    -- Streams: the entry on the read data is used, a mark moving the
    -- frontier and an event filling a free head. With the shared read port
    -- only the stream read in the last cycle has its entry on the read data.
    for p: port_t do
      for s: stream_t do
        if fifo[p][s].valid &
           (!shared(p) | (fetched[p].valid & fetched[p].stream = s)) then
          if !fifo[p][s].is_event then
            frontier[p][s].valid := true;
            frontier[p][s].key := fifo[p][s].key;
            fifo[p][s].valid := false;
          elsif !head[p][s].valid | taken[p][s] then
            new_head[p][s].valid := true;
            new_head[p][s].key := fifo[p][s].key;
            new_head[p][s].must := fifo[p][s].must;
            frontier[p][s].valid := true;
            frontier[p][s].key := fifo[p][s].key;
            fifo[p][s].valid := false;
          endif;
          if !fifo[p][s].valid then
            undefine fifo[p][s].is_event;
            undefine fifo[p][s].key;
            undefine fifo[p][s].must;
          endif;
        endif;
      endfor;
    endfor;

    -- Row requests for the next cycle: a stream whose head will be empty
    -- first, the two taking turns, else the stream the pre-merge takes first.
    -- Only entries already in a FIFO can be requested.
    for p: port_t do
      if shared(p) then
        for s: stream_t do
          useful[s] := fifo[p][s].valid;
          needy[s] := useful[s] & !new_head[p][s].valid;
        endfor;
        fetched[p].valid := useful[0] | useful[1];
        if needy[0] & needy[1] then
          fetched[p].stream := (turn[p] ? 1 : 0);
          turn[p] := !turn[p];
        elsif needy[0] | needy[1] then
          fetched[p].stream := (needy[1] ? 1 : 0);
        elsif useful[1] & (!useful[0] | (FetchFirstStream & !tx_first(p))) then
          fetched[p].stream := 1;
        else
          fetched[p].stream := 0;
        endif;
        if !fetched[p].valid then
          undefine fetched[p].stream;
        endif;
      endif;
    endfor;

    -- Writers of acquired ports. An event is owed to the log when its port
    -- gates and it is not below the last released record.
    for p: port_t do
      if acquired[p] then
        switch action[p]
        case Advance:
          -- Time moves, and a stream with an empty FIFO writes it as a
          -- watermark, whatever the read side still holds
          if now[p] < MaxTime then
            now[p] := now[p] + 1;
            for s: stream_t do
              if !fifo[p][s].valid then
                fifo[p][s].valid := true;
                fifo[p][s].is_event := false;
                fifo[p][s].key := stamp(p, s);
                undefine fifo[p][s].must;
              endif;
            endfor;
          endif;
        case TxEvent, RxEvent:
          s0 := (action[p] = TxEvent ? 0 : 1);
          if written[p][s0] < quota(p, s0) & !fifo[p][s0].valid then
            fifo[p][s0].valid := true;
            fifo[p][s0].is_event := true;
            fifo[p][s0].key := stamp(p, s0);
            fifo[p][s0].must := !released_any | stamp(p, s0) >= last_released;
            written[p][s0] := written[p][s0] + 1;
          endif;
        endswitch;
      endif;
    endfor;

    -- The gate's view trails by the stated delay
    for d := FrontierDelay - 1 to 1 by -1 do
      view[d] := view[d - 1];
    endfor;
    for p: port_t do
      view[0][p] := new_view[p];
    endfor;

    -- Acquisition: port 1 starts to gate at once, from a time of its own
    if hold > 0 then
      hold := hold - 1;
    endif;
    if acquire then
      if AcquireStallsRelease then
        hold := FrontierDelay;
      endif;
      acquired[1] := true;
      now[1] := start;
      for s: stream_t do
        frontier[1][s].valid := true;
        frontier[1][s].key := stamp(1, s);
      endfor;
    endif;

    for p: port_t do
      phead[p] := new_phead[p];
      succ[p] := new_succ[p];
      for s: stream_t do
        head[p][s] := new_head[p][s];
      endfor;
    endfor;
  endrule;
endruleset;

-- Every event written has been released once or dropped, and nothing is held
rule "quiescent"
  forall p: port_t do
    (acquired[p] | p = 1) &
    forall s: stream_t do
      (written[p][s] = quota(p, s) | !acquired[p]) & !fifo[p][s].valid & !head[p][s].valid
    endforall &
    !succ[p].valid & !phead[p].valid
  endforall
==>
  for p: port_t do
    if acquired[p] & released[p] + dropped[p] != quota(p, 0) + quota(p, 1) then
      error "an event was released twice or never";
    endif;
  endfor;
endrule;
