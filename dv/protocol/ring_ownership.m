-- Descriptor ownership between software and the engine for one ring.

const
  DESCS : 2;        -- descriptors in the ring (1 also covers a self-linked chain)
  POSTS : 3;        -- postings software makes in all
  DEPTH : 2;        -- prefetch slots
  GENS : 4;         -- generation counter range
  RESETS : 1;       -- ring resets software makes in all

type
  desc_t : 0..DESCS-1;
  gen_t : 0..GENS-1;
  slot_t : 0..DEPTH-1;
  count_t : 0..DEPTH;

  read_t : record
    busy : boolean;
    desc : desc_t;
    doorbell_after : boolean;   -- a doorbell came after the read was issued
    own : boolean;              -- memory sampled when the read was issued
    gen : gen_t;
    discard : boolean;          -- issued before a ring reset
  end;

  job_t : record
    valid : boolean;
    desc : desc_t;
    gen : gen_t;
  end;

var
  -- host memory and software
  mem_own : array [desc_t] of boolean;
  mem_gen : array [desc_t] of gen_t;
  sw_next : desc_t;
  sw_posts : 0..POSTS;
  sw_waiting_reset : boolean;
  sw_resets : 0..RESETS;
  doorbell_owed : boolean;      -- software rings once after each posting
  ran : array [desc_t] of array [gen_t] of boolean;
  withdrawn : array [desc_t] of array [gen_t] of boolean;

  -- engine fetch
  fetch_ptr : desc_t;
  stalled : boolean;
  reads : array [slot_t] of read_t;
  slots : array [slot_t] of job_t;
  slot_count : count_t;

  -- engine job
  running : job_t;
  data_pending : boolean;       -- data write issued, no B yet
  data_done : boolean;
  status_flight : job_t;        -- status write issued, no B yet
  msi_flight : boolean;
  msi_due : boolean;

  -- ring reset
  reset_busy : boolean;
  enabled : boolean;

function next_desc(d : desc_t) : desc_t;
begin
  if d = DESCS-1 then return 0; else return d+1; endif;
end;

function next_gen(g : gen_t) : gen_t;
begin
  if g = GENS-1 then return 0; else return g+1; endif;
end;

function reads_in_flight() : count_t;
var n : count_t;
begin
  n := 0;
  for r : slot_t do if reads[r].busy then n := n + 1; endif; endfor;
  return n;
end;

-- The engine may not read a descriptor that is running, prefetched, being
-- read, or whose status write has no B response yet.
function fetch_blocked(d : desc_t) : boolean;
begin
  if running.valid & running.desc = d then return true; endif;
  if status_flight.valid & status_flight.desc = d then return true; endif;
  for s : slot_t do
    if s < slot_count & slots[s].desc = d then return true; endif;
  endfor;
  for r : slot_t do
    if reads[r].busy & !reads[r].discard & reads[r].desc = d then return true; endif;
  endfor;
  return false;
end;

procedure push_slot(d : desc_t; g : gen_t);
begin
  slots[slot_count].desc := d;
  slots[slot_count].gen := g;
  slots[slot_count].valid := true;
  slot_count := slot_count + 1;
end;

procedure pop_slot();
begin
  for s : slot_t do
    if s < DEPTH-1 then slots[s] := slots[s+1]; endif;
  endfor;
  undefine slots[DEPTH-1];
  slots[DEPTH-1].valid := false;
  slot_count := slot_count - 1;
end;

startstate
begin
  for d : desc_t do
    mem_own[d] := false;
    mem_gen[d] := 0;
    for g : gen_t do ran[d][g] := false; withdrawn[d][g] := false; endfor;
  endfor;
  sw_next := 0;
  sw_posts := 0;
  sw_waiting_reset := false;
  sw_resets := 0;
  doorbell_owed := false;
  fetch_ptr := 0;
  stalled := false;
  for r : slot_t do
    undefine reads[r];
    reads[r].busy := false;
    undefine slots[r];
    slots[r].valid := false;
  endfor;
  slot_count := 0;
  undefine running;
  running.valid := false;
  data_pending := false;
  data_done := false;
  undefine status_flight;
  status_flight.valid := false;
  msi_flight := false;
  msi_due := false;
  reset_busy := false;
  enabled := true;
end;

-- SOFTWARE
rule "software posts the next descriptor"
  sw_posts < POSTS & !mem_own[sw_next] & !sw_waiting_reset &
  !(status_flight.valid & status_flight.desc = sw_next)
==>
begin
  mem_gen[sw_next] := next_gen(mem_gen[sw_next]);
  mem_own[sw_next] := true;
  ran[sw_next][mem_gen[sw_next]] := false;
  sw_next := next_desc(sw_next);
  sw_posts := sw_posts + 1;
  doorbell_owed := true;
end;

rule "software rings the doorbell"
  doorbell_owed & !reset_busy
==>
begin
  doorbell_owed := false;
  for r : slot_t do
    if reads[r].busy then reads[r].doorbell_after := true; endif;
  endfor;
  stalled := false;
end;

rule "software resets the ring"
  !reset_busy & !sw_waiting_reset & sw_resets < RESETS
==>
begin
  sw_resets := sw_resets + 1;
  doorbell_owed := false;
  reset_busy := true;
  enabled := false;
  sw_waiting_reset := true;
  for r : slot_t do
    if reads[r].busy then reads[r].discard := true; endif;
  endfor;
  while slot_count > 0 do pop_slot(); endwhile;
  if running.valid then
    undefine running;
    running.valid := false;
    data_done := false;
  endif;
  msi_due := false;
  stalled := false;
end;

rule "software reclaims the ring after reset"
  sw_waiting_reset & !reset_busy
==>
begin
  for d : desc_t do
    if mem_own[d] then withdrawn[d][mem_gen[d]] := true; endif;
    mem_own[d] := false;
  endfor;
  sw_next := 0;
  fetch_ptr := 0;
  sw_waiting_reset := false;
  enabled := true;
end;

-- ENGINE FETCH
ruleset r : slot_t do
  rule "engine issues a descriptor read"
    !reads[r].busy & !reset_busy & enabled & !stalled &
    slot_count + reads_in_flight() < DEPTH & !fetch_blocked(fetch_ptr)
  ==>
  begin
    reads[r].busy := true;
    reads[r].desc := fetch_ptr;
    reads[r].doorbell_after := false;
    reads[r].discard := false;
    reads[r].own := mem_own[fetch_ptr];
    reads[r].gen := mem_gen[fetch_ptr];
  end;

  rule "descriptor read returns"
    reads[r].busy
  ==>
  var d : desc_t;
  begin
    d := reads[r].desc;
    if reads[r].discard then
      -- returned after a ring reset: dropped
    elsif reads[r].own then
      push_slot(d, reads[r].gen);
      fetch_ptr := next_desc(d);
    elsif reads[r].doorbell_after then
      -- a doorbell raced the read: the next issue rule reads it again
      stalled := false;
    else
      stalled := true;
    endif;
    undefine reads[r];
    reads[r].busy := false;
  end;
endruleset;

-- ENGINE JOB
rule "engine starts the next prefetched job"
  !running.valid & slot_count > 0 & !reset_busy & enabled
==>
begin
  assert !ran[slots[0].desc][slots[0].gen] "a job runs twice";
  ran[slots[0].desc][slots[0].gen] := true;
  running := slots[0];
  pop_slot();
  data_done := false;
end;

rule "engine issues the job's data write"
  running.valid & !data_pending & !data_done
==>
begin
  data_pending := true;
end;

rule "data write response"
  data_pending
==>
begin
  data_pending := false;
  if running.valid then data_done := true; endif;
end;

rule "engine issues the status write"
  running.valid & data_done & !data_pending & !status_flight.valid
==>
begin
  assert mem_own[running.desc] & mem_gen[running.desc] = running.gen
    "status written to a descriptor the engine does not own";
  status_flight := running;
  undefine running;
  running.valid := false;
  data_done := false;
end;

rule "status write response"
  status_flight.valid
==>
begin
  assert mem_own[status_flight.desc] "status lands on a reclaimed descriptor";
  mem_own[status_flight.desc] := false;
  undefine status_flight;
  status_flight.valid := false;
  if !reset_busy then msi_due := true; endif;
end;

rule "engine sends the MSI"
  msi_due & !msi_flight & !status_flight.valid
==>
begin
  msi_due := false;
  msi_flight := true;
end;

rule "MSI write response"
  msi_flight
==>
begin
  msi_flight := false;
end;

rule "ring reset ends"
  reset_busy & reads_in_flight() = 0 & !data_pending &
  !status_flight.valid & !msi_flight
==>
begin
  reset_busy := false;
  fetch_ptr := 0;
end;

-- Every posting that was not withdrawn by a reset eventually runs: with all
-- postings made and the engine idle, nothing owned may be left behind.
rule "all work finished"
  sw_posts = POSTS & !doorbell_owed & !reset_busy & !sw_waiting_reset &
  !running.valid & slot_count = 0 & reads_in_flight() = 0 &
  !status_flight.valid & !msi_flight & !msi_due & !data_pending & stalled
==>
begin
  for d : desc_t do
    assert !mem_own[d] "a posted job is stranded";
  endfor;
end;

invariant "prefetch never holds a running descriptor"
  forall s : slot_t do
    (s < slot_count & running.valid) -> slots[s].desc != running.desc
  endforall;

invariant "at most one copy of a descriptor in flight"
  forall r1 : slot_t do forall r2 : slot_t do
    (r1 != r2 & reads[r1].busy & reads[r2].busy & !reads[r1].discard &
     !reads[r2].discard) -> reads[r1].desc != reads[r2].desc
  endforall endforall;
