-- Read reassembly: burst slots, the ID-order table, per-stream drain, abort.

const
  SLOTS : 3;          -- reassembly slots
  BEATS : 2;          -- beats per burst
  IDS : 2;            -- AXI IDs
  BURSTS : 2;         -- bursts each stream asks for
  STREAMS : 3;        -- stream 0 is a credit stream, the others decoder columns

type
  slot_t : 0..SLOTS-1;
  id_t : 0..IDS-1;
  stream_t : 0..STREAMS-1;
  beat_t : 0..BEATS;
  burst_t : 0..BURSTS;
  depth_t : 0..SLOTS;
  line_t : 0..BURSTS*BEATS;

  slot_rec : record
    busy : boolean;
    stream : stream_t;
    burst : 0..BURSTS-1;
    written : beat_t;     -- beats arrived
    drained : beat_t;     -- beats delivered
    discard : boolean;
  end;

var
  slots : array [slot_t] of slot_rec;
  id_fifo : array [id_t] of array [slot_t] of slot_t;
  id_count : array [id_t] of depth_t;
  stream_fifo : array [stream_t] of array [slot_t] of slot_t;
  stream_count : array [stream_t] of depth_t;
  issued : array [stream_t] of burst_t;
  delivered : array [stream_t] of line_t;
  aborted : array [stream_t] of boolean;
  consumer_ready : array [stream_t] of boolean;  -- decoder columns stall freely

function free_slots() : depth_t;
var n : depth_t;
begin
  n := 0;
  for s : slot_t do if !slots[s].busy then n := n + 1; endif; endfor;
  return n;
end;

function held(st : stream_t) : depth_t;
var n : depth_t;
begin
  n := 0;
  for s : slot_t do
    if slots[s].busy & slots[s].stream = st then n := n + 1; endif;
  endfor;
  return n;
end;

-- Decoder columns in use share the slots left after stream 0's, evenly.
function cap() : depth_t;
var n : 0..STREAMS;
begin
  n := 0;
  for st : stream_t do
    if st != 0 & !aborted[st] & (issued[st] < BURSTS | held(st) > 0) then n := n + 1; endif;
  endfor;
  if n = 0 then return SLOTS - 1; endif;
  return (SLOTS - 1) / n;
end;

procedure pop_stream(st : stream_t);
begin
  for i : slot_t do
    if i + 1 < stream_count[st] then stream_fifo[st][i] := stream_fifo[st][i+1]; endif;
  endfor;
  undefine stream_fifo[st][stream_count[st]-1];
  stream_count[st] := stream_count[st] - 1;
end;

procedure pop_id(id : id_t);
begin
  for i : slot_t do
    if i + 1 < id_count[id] then id_fifo[id][i] := id_fifo[id][i+1]; endif;
  endfor;
  undefine id_fifo[id][id_count[id]-1];
  id_count[id] := id_count[id] - 1;
end;

procedure release(s : slot_t);
begin
  undefine slots[s];
  slots[s].busy := false;
end;

startstate
begin
  for s : slot_t do undefine slots[s]; slots[s].busy := false; endfor;
  for id : id_t do undefine id_fifo[id]; id_count[id] := 0; endfor;
  for st : stream_t do
    undefine stream_fifo[st];
    stream_count[st] := 0;
    issued[st] := 0;
    delivered[st] := 0;
    aborted[st] := false;
  endfor;
  for st : stream_t do consumer_ready[st] := true; endfor;
end;

-- ISSUE
-- A decoder stream may take a slot only under its share and never the last
-- free one, which stays for the credit stream.
ruleset st : stream_t; s : slot_t; id : id_t do
  rule "issue a burst"
    issued[st] < BURSTS & !aborted[st] & !slots[s].busy &
    (st = 0 | (held(st) < cap() & free_slots() > 1))
  ==>
  begin
    slots[s].busy := true;
    slots[s].stream := st;
    slots[s].burst := issued[st];
    slots[s].written := 0;
    slots[s].drained := 0;
    slots[s].discard := false;
    id_fifo[id][id_count[id]] := s;
    id_count[id] := id_count[id] + 1;
    stream_fifo[st][stream_count[st]] := s;
    stream_count[st] := stream_count[st] + 1;
    issued[st] := issued[st] + 1;
  end;
endruleset;

-- RETURN
-- Order holds within one ID only, so any ID with an outstanding burst may
-- return its head burst's next beat.
ruleset id : id_t do
  rule "a beat returns"
    id_count[id] > 0
  ==>
  var s : slot_t;
  begin
    s := id_fifo[id][0];
    assert slots[s].busy "beat for a free slot";
    assert slots[s].written < BEATS "beat past the burst";
    slots[s].written := slots[s].written + 1;
    if slots[s].written = BEATS then
      pop_id(id);
      if slots[s].discard then release(s); endif;
    endif;
  end;
endruleset;

-- DRAIN
ruleset st : stream_t do
  rule "drain one line"
    stream_count[st] > 0 & (st = 0 | consumer_ready[st])
  ==>
  var s : slot_t;
  begin
    s := stream_fifo[st][0];
    if !slots[s].discard & slots[s].drained < slots[s].written then
      assert delivered[st] = slots[s].burst * BEATS + slots[s].drained
        "line delivered out of order";
      delivered[st] := delivered[st] + 1;
      slots[s].drained := slots[s].drained + 1;
      if slots[s].drained = BEATS then
        pop_stream(st);
        release(s);
      endif;
    endif;
  end;

  -- Abort marks the stream's slots discard; each is freed on its last beat.
  rule "abort the stream's job"
    !aborted[st] & st != 0
  ==>
  begin
    aborted[st] := true;
    for s : slot_t do
      if slots[s].busy & slots[s].stream = st then
        slots[s].discard := true;
        if slots[s].written = BEATS then release(s); endif;
      endif;
    endfor;
    undefine stream_fifo[st];
    stream_count[st] := 0;
  end;
endruleset;

ruleset st : stream_t do
  rule "decoder column stalls or resumes"
    st != 0
  ==>
  begin
    consumer_ready[st] := !consumer_ready[st];
  end;
endruleset;

rule "all work finished"
  forall st : stream_t do
    (issued[st] = BURSTS | aborted[st]) & stream_count[st] = 0
  endforall &
  forall s : slot_t do !slots[s].busy endforall
==>
begin
  for st : stream_t do
    assert aborted[st] | delivered[st] = BURSTS * BEATS "a line was lost";
  endfor;
end;

rule "nothing outstanding"
  forall id : id_t do id_count[id] = 0 endforall &
  forall st : stream_t do
    (issued[st] = BURSTS | aborted[st]) & stream_count[st] = 0
  endforall
==>
begin
  for s : slot_t do
    assert !slots[s].busy "a slot leaked";
  endfor;
end;

invariant "no line delivered twice"
  forall st : stream_t do delivered[st] <= BURSTS * BEATS endforall;

invariant "a credit stream can always get a slot"
  (issued[0] < BURSTS & held(0) = 0) -> free_slots() > 0;
