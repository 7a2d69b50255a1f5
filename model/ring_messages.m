-- Log ring messages: the DMA engine's data bursts into the host ring, their
-- responses, the error halt and restart, and the producer pointer
-- write-back. The merger is reduced to a producer of numbered records.

const
  LogDepth: 3;
  RingSize: 3;
  MaxOutstanding: 3;
  MaxRecords: 6;
  NumErrors: 2;

type
  record_t: 0..MaxRecords;
  slot_t: 0..RingSize-1;
  message_kind_t: enum { DataBurst, WriteBack };
  message_t: record
    kind: message_kind_t;
    value: record_t;
  end;
  response_t: enum { Okay, SlaveError };

var
  logged: record_t;
  acked: record_t;
  issued: record_t;
  writeback_sent: record_t;
  writeback_acked: record_t;
  halted: boolean;
  errors_left: 0..NumErrors;
  requests: array [0..MaxOutstanding-1] of message_t;
  request_count: 0..MaxOutstanding;
  pending: array [0..MaxOutstanding-1] of message_t;
  pending_count: 0..MaxOutstanding;
  responses: array [0..MaxOutstanding-1] of response_t;
  response_count: 0..MaxOutstanding;
  ring: array [slot_t] of record_t;
  host_writeback: record_t;
  host_read: record_t;

procedure send_request(kind: message_kind_t; value: record_t);
begin
  requests[request_count].kind := kind;
  requests[request_count].value := value;
  request_count := request_count + 1;
  pending[pending_count] := requests[request_count - 1];
  pending_count := pending_count + 1;
end;

startstate
begin
  logged := 0;
  acked := 0;
  issued := 0;
  writeback_sent := 0;
  writeback_acked := 0;
  halted := false;
  errors_left := NumErrors;
  undefine requests;
  request_count := 0;
  undefine pending;
  pending_count := 0;
  undefine responses;
  response_count := 0;
  undefine ring;
  host_writeback := 0;
  host_read := 0;
end;

-- The merger writes the next record while the log buffer has room
rule "record logged"
  logged < MaxRecords & logged - acked < LogDepth
==>
  logged := logged + 1;
endrule;

-- DMA engine

rule "data burst issued"
  !halted & issued < logged & issued - host_read < RingSize &
  request_count < MaxOutstanding & pending_count < MaxOutstanding
==>
  send_request(DataBurst, issued);
  issued := issued + 1;
endrule;

rule "producer pointer written back"
  !halted & acked > writeback_sent &
  request_count < MaxOutstanding & pending_count < MaxOutstanding
==>
  send_request(WriteBack, acked);
  writeback_sent := acked;
endrule;

rule "response taken"
  response_count > 0
==>
var burst: message_t;
begin
  if pending_count = 0 then
    error "response with no burst outstanding";
  endif;
  burst := pending[0];
  for i: 0..MaxOutstanding-2 do
    if i + 1 < pending_count then
      pending[i] := pending[i+1];
    else
      undefine pending[i];
    endif;
  endfor;
  undefine pending[MaxOutstanding-1];
  pending_count := pending_count - 1;
  if responses[0] = SlaveError then
    if !halted then
      halted := true;
      if burst.kind = WriteBack then
        writeback_sent := writeback_acked;
      endif;
    endif;
  elsif !halted then
    if burst.kind = DataBurst then
      if burst.value != acked then
        error "data response out of order";
      endif;
      acked := acked + 1;
    else
      writeback_acked := burst.value;
    endif;
  endif;
  for i: 0..MaxOutstanding-2 do
    if i + 1 < response_count then
      responses[i] := responses[i+1];
    else
      undefine responses[i];
    endif;
  endfor;
  undefine responses[MaxOutstanding-1];
  response_count := response_count - 1;
endrule;

rule "host restarts the channel"
  halted & pending_count = 0
==>
  halted := false;
  issued := acked;
endrule;

-- Host memory

ruleset fail: boolean do
  rule "host memory answers"
    request_count > 0 & response_count < MaxOutstanding & (!fail | errors_left > 0)
  ==>
  var request: message_t;
  begin
    request := requests[0];
    for i: 0..MaxOutstanding-2 do
      if i + 1 < request_count then
        requests[i] := requests[i+1];
      else
        undefine requests[i];
      endif;
    endfor;
    undefine requests[MaxOutstanding-1];
    request_count := request_count - 1;
    if fail then
      errors_left := errors_left - 1;
      responses[response_count] := SlaveError;
    else
      if request.kind = DataBurst then
        if request.value < host_read then
          error "burst overwrites a record the host has read";
        endif;
        ring[request.value % RingSize] := request.value;
      else
        if request.value < host_writeback then
          error "producer pointer went backwards";
        endif;
        for r: record_t do
          if r >= host_read & r < request.value then
            if isundefined(ring[r % RingSize]) then
              error "producer pointer passes a record not yet written";
            elsif ring[r % RingSize] != r then
              error "producer pointer passes stale ring data";
            endif;
          endif;
        endfor;
        host_writeback := request.value;
      endif;
      responses[response_count] := Okay;
    endif;
    response_count := response_count + 1;
  endrule;
endruleset;

rule "host reads a record"
  host_read < host_writeback
==>
  if isundefined(ring[host_read % RingSize]) then
    error "host reads an empty slot";
  elsif ring[host_read % RingSize] != host_read then
    error "host reads the wrong record";
  endif;
  undefine ring[host_read % RingSize];
  host_read := host_read + 1;
endrule;

-- Quiescent state: every record has reached the host once
rule "quiescent"
  logged = MaxRecords & host_read = MaxRecords & !halted & pending_count = 0 &
  request_count = 0 & response_count = 0
==>
  if acked != MaxRecords | host_writeback != MaxRecords then
    error "records left behind";
  endif;
endrule;
