-- Job flow from descriptor fetch to completion record, at message level.
--
-- Two rings share three job slots (one owned by each ring, one shared) and
-- two SAs. Every unit talks through a one-entry channel, and a message that
-- arrives at a slot in the wrong state is an error. The host posts a bounded
-- number of descriptors per ring, drains its completion queues when it likes
-- and issues ring_stop, ring_reset and ring_start at any time.

const
  NUM_RINGS : 2;
  NUM_SLOTS : 3;
  NUM_SAS : 2;
  DESC_BUDGET : 2;
  CQ_SIZE_MAX : 2;

type
  ring_t : 0..NUM_RINGS-1;
  slot_t : 0..NUM_SLOTS-1;
  sa_t : 0..NUM_SAS-1;
  desc_t : 0..DESC_BUDGET;
  cq_count_t : 0..CQ_SIZE_MAX;

  slot_state_t : enum {
    SLOT_FREE,
    SLOT_FETCHING,
    SLOT_FETCHED,
    SLOT_RUNNING,
    SLOT_WAIT_COMMIT,
    SLOT_COMMITTING,
    SLOT_DONE,
    SLOT_WRITING
  };

  status_t : enum {
    STATUS_SUCCESS,
    STATUS_BUS_ERROR
  };

  job_t : record
    state : slot_state_t;
    ring : ring_t;
    desc : desc_t;
    sa : sa_t;
    inbound : boolean;
    status : status_t;
    prev : slot_t;
  end;

  ring_state_t : record
    started : boolean;
    resetting : boolean;
    halted : boolean;
    posted_total : desc_t;
    tail : desc_t;
    fetch_ptr : desc_t;
    retire_ptr : desc_t;
    acked : desc_t;
    delivered : desc_t;
    cq_reserved : cq_count_t;
    cq_unread : cq_count_t;
    error_index : desc_t;
  end;

  slot_msg_t : record
    valid : boolean;
    slot : slot_t;
  end;

  done_msg_t : record
    valid : boolean;
    slot : slot_t;
    status : status_t;
  end;

  ack_msg_t : record
    valid : boolean;
    slot : slot_t;
    failed : boolean;
  end;

var
  jobs : array [slot_t] of job_t;
  rings : array [ring_t] of ring_state_t;
  sa_last : array [sa_t] of slot_t;
  older : array [slot_t] of array [slot_t] of boolean;

  fetch_chan : slot_msg_t;
  done_chan : done_msg_t;
  commit_chan : slot_msg_t;
  cq_write_chan : slot_msg_t;
  cq_ack_chan : ack_msg_t;

-- Helpers

-- Ring 0 has a one-entry completion queue, so its reservation limits fetch.
-- Ring 1 has two entries and keeps two jobs in flight for the reorder.
function cq_size(r : ring_t) : cq_count_t;
begin
  if r = 0 then
    return 1;
  endif;
  return CQ_SIZE_MAX;
end;

function slot_allowed(r : ring_t; s : slot_t) : boolean;
begin
  return s = r | s >= NUM_RINGS;
end;

function occupied(s : slot_t) : boolean;
begin
  return jobs[s].state != SLOT_FREE;
end;

function dispatched(s : slot_t) : boolean;
begin
  return jobs[s].state != SLOT_FREE
    & jobs[s].state != SLOT_FETCHING
    & jobs[s].state != SLOT_FETCHED;
end;

function before_commit(s : slot_t) : boolean;
begin
  return jobs[s].state = SLOT_RUNNING | jobs[s].state = SLOT_WAIT_COMMIT;
end;

function ring_jobs(r : ring_t) : 0..NUM_SLOTS;
var
  count : 0..NUM_SLOTS;
begin
  count := 0;
  for s : slot_t do
    if occupied(s) & jobs[s].ring = r then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

procedure clear_msg(var msg : slot_msg_t);
begin
  msg.valid := false;
  undefine msg.slot;
end;

procedure free_slot(s : slot_t);
begin
  jobs[s].state := SLOT_FREE;
  undefine jobs[s].ring;
  undefine jobs[s].desc;
  undefine jobs[s].sa;
  undefine jobs[s].inbound;
  undefine jobs[s].status;
  undefine jobs[s].prev;
  for t : slot_t do
    undefine older[s][t];
    undefine older[t][s];
  endfor;
end;

procedure clear_ring(r : ring_t);
begin
  rings[r].started := false;
  rings[r].resetting := false;
  rings[r].halted := false;
  rings[r].tail := 0;
  rings[r].fetch_ptr := 0;
  rings[r].retire_ptr := 0;
  rings[r].acked := 0;
  rings[r].delivered := 0;
  rings[r].cq_reserved := 0;
  rings[r].cq_unread := 0;
  undefine rings[r].error_index;
end;

-- Guards, shared by the rules and the progress check

function can_fetch(r : ring_t; s : slot_t) : boolean;
begin
  return rings[r].started
    & !rings[r].halted
    & !rings[r].resetting
    & rings[r].fetch_ptr < rings[r].tail
    & rings[r].cq_reserved + rings[r].cq_unread < cq_size(r)
    & slot_allowed(r, s)
    & !occupied(s)
    & !fetch_chan.valid;
end;

function can_dispatch(s : slot_t) : boolean;
begin
  if jobs[s].state != SLOT_FETCHED then
    return false;
  endif;
  for t : slot_t do
    if jobs[t].state = SLOT_FETCHED
      & jobs[t].ring = jobs[s].ring
      & jobs[t].desc < jobs[s].desc then
      return false;
    endif;
  endfor;
  return true;
end;

function can_engine_finish(s : slot_t) : boolean;
begin
  return jobs[s].state = SLOT_RUNNING & !done_chan.valid;
end;

function can_commit(s : slot_t) : boolean;
begin
  return jobs[s].state = SLOT_WAIT_COMMIT
    & isundefined(jobs[s].prev)
    & !commit_chan.valid;
end;

function can_retire(r : ring_t; s : slot_t) : boolean;
begin
  return !rings[r].halted
    & jobs[s].state = SLOT_DONE
    & jobs[s].ring = r
    & jobs[s].desc = rings[r].retire_ptr
    & !cq_write_chan.valid;
end;

function can_memory_accept() : boolean;
begin
  return cq_write_chan.valid & !cq_ack_chan.valid;
end;

-- A halted ring cannot deliver records, so its reset waits only for the
-- engines and the commit of its jobs and for completion writes already sent.
-- Jobs parked in SLOT_DONE are dropped.
function can_reset_done(r : ring_t) : boolean;
begin
  if !rings[r].resetting then
    return false;
  endif;
  for s : slot_t do
    if occupied(s) & jobs[s].ring = r then
      if !rings[r].halted then
        return false;
      endif;
      if jobs[s].state != SLOT_DONE then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

function internal_progress() : boolean;
begin
  if fetch_chan.valid | done_chan.valid | commit_chan.valid | cq_ack_chan.valid then
    return true;
  endif;
  if can_memory_accept() then
    return true;
  endif;
  for r : ring_t do
    if can_reset_done(r) then
      return true;
    endif;
    for s : slot_t do
      if can_fetch(r, s) | can_retire(r, s) then
        return true;
      endif;
    endfor;
  endfor;
  for s : slot_t do
    if can_dispatch(s) | can_engine_finish(s) | can_commit(s) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Jobs of a halted ring wait in SLOT_DONE for the host to reset the ring.
function parked() : boolean;
begin
  if fetch_chan.valid | done_chan.valid | commit_chan.valid
    | cq_write_chan.valid | cq_ack_chan.valid then
    return false;
  endif;
  for s : slot_t do
    if occupied(s) then
      if jobs[s].state != SLOT_DONE | !rings[jobs[s].ring].halted then
        return false;
      endif;
    endif;
  endfor;
  return true;
end;

-- Start

startstate "reset"
begin
  for s : slot_t do
    free_slot(s);
  endfor;
  for r : ring_t do
    clear_ring(r);
    rings[r].posted_total := 0;
  endfor;
  for a : sa_t do
    undefine sa_last[a];
  endfor;
  clear_msg(fetch_chan);
  clear_msg(commit_chan);
  clear_msg(cq_write_chan);
  done_chan.valid := false;
  undefine done_chan.slot;
  undefine done_chan.status;
  cq_ack_chan.valid := false;
  undefine cq_ack_chan.slot;
  undefine cq_ack_chan.failed;
end;

-- Host

ruleset r : ring_t do

  rule "host posts a descriptor"
    rings[r].posted_total < DESC_BUDGET
  ==>
  begin
    rings[r].posted_total := rings[r].posted_total + 1;
    rings[r].tail := rings[r].tail + 1;
  end;

  rule "ring_start"
    !rings[r].started & !rings[r].resetting & !rings[r].halted
  ==>
  begin
    rings[r].started := true;
  end;

  rule "ring_stop"
    rings[r].started
  ==>
  begin
    rings[r].started := false;
  end;

  rule "ring_reset"
    !rings[r].resetting
  ==>
  begin
    rings[r].started := false;
    rings[r].resetting := true;
  end;

  rule "host reads a record"
    rings[r].cq_unread > 0
  ==>
  begin
    rings[r].cq_unread := rings[r].cq_unread - 1;
  end;

end;

-- Descriptor fetch

ruleset r : ring_t; s : slot_t do
  rule "fetch issue"
    can_fetch(r, s)
  ==>
  begin
    jobs[s].state := SLOT_FETCHING;
    jobs[s].ring := r;
    jobs[s].desc := rings[r].fetch_ptr;
    rings[r].fetch_ptr := rings[r].fetch_ptr + 1;
    rings[r].cq_reserved := rings[r].cq_reserved + 1;
    fetch_chan.valid := true;
    fetch_chan.slot := s;
  end;
end;

procedure fetch_response(inbound : boolean; a : sa_t);
var
  s : slot_t;
begin
  s := fetch_chan.slot;
  if jobs[s].state != SLOT_FETCHING then
    error "fetch response for a slot that is not fetching";
  endif;
  jobs[s].state := SLOT_FETCHED;
  jobs[s].inbound := inbound;
  if inbound then
    jobs[s].sa := a;
  endif;
  clear_msg(fetch_chan);
end;

rule "fetch response, outbound"
  fetch_chan.valid
==>
begin
  fetch_response(false, 0);
end;

ruleset a : sa_t do
  rule "fetch response, inbound"
    fetch_chan.valid
  ==>
  begin
    fetch_response(true, a);
  end;
end;

-- Dispatch in ring order, linking inbound jobs to the SA's previous one

ruleset s : slot_t do
  rule "dispatch"
    can_dispatch(s)
  ==>
  var
    a : sa_t;
  begin
    jobs[s].state := SLOT_RUNNING;
    if jobs[s].inbound then
      a := jobs[s].sa;
      for t : slot_t do
        if t != s & dispatched(t) then
          if jobs[t].inbound & jobs[t].sa = a then
            older[t][s] := true;
            older[s][t] := false;
          endif;
        endif;
      endfor;
      if !isundefined(sa_last[a]) then
        jobs[s].prev := sa_last[a];
      endif;
      sa_last[a] := s;
    endif;
  end;
end;

-- Engines finish in any order, after the job's last write response

ruleset s : slot_t; status : status_t do
  rule "engine done"
    can_engine_finish(s)
  ==>
  begin
    done_chan.valid := true;
    done_chan.slot := s;
    done_chan.status := status;
  end;
end;

rule "done received"
  done_chan.valid
==>
var
  s : slot_t;
begin
  s := done_chan.slot;
  if jobs[s].state != SLOT_RUNNING then
    error "engine done for a slot that is not running";
  endif;
  if jobs[s].inbound then
    jobs[s].status := done_chan.status;
    jobs[s].state := SLOT_WAIT_COMMIT;
  else
    jobs[s].state := SLOT_DONE;
  endif;
  done_chan.valid := false;
  undefine done_chan.slot;
  undefine done_chan.status;
end;

-- Per-SA commit. A job with a bus error passes without touching the window
-- and still releases its successor.

ruleset s : slot_t do
  rule "commit"
    can_commit(s)
  ==>
  var
    a : sa_t;
  begin
    a := jobs[s].sa;
    for t : slot_t do
      if t != s & dispatched(t) then
        if jobs[t].inbound & before_commit(t) then
          if jobs[t].sa = a & older[t][s] then
            error "commit overtakes an older job of its SA";
          endif;
        endif;
      endif;
    endfor;
    for t : slot_t do
      if occupied(t) & !isundefined(jobs[t].prev) then
        if jobs[t].prev = s then
          undefine jobs[t].prev;
        endif;
      endif;
    endfor;
    if !isundefined(sa_last[a]) then
      if sa_last[a] = s then
        undefine sa_last[a];
      endif;
    endif;
    jobs[s].state := SLOT_COMMITTING;
    commit_chan.valid := true;
    commit_chan.slot := s;
  end;
end;

rule "commit received"
  commit_chan.valid
==>
var
  s : slot_t;
begin
  s := commit_chan.slot;
  if jobs[s].state != SLOT_COMMITTING then
    error "commit for a slot that is not committing";
  endif;
  jobs[s].state := SLOT_DONE;
  undefine jobs[s].status;
  clear_msg(commit_chan);
end;

-- Per-ring reorder and the completion-queue write

ruleset r : ring_t; s : slot_t do
  rule "retire"
    can_retire(r, s)
  ==>
  begin
    jobs[s].state := SLOT_WRITING;
    rings[r].retire_ptr := rings[r].retire_ptr + 1;
    cq_write_chan.valid := true;
    cq_write_chan.slot := s;
  end;
end;

ruleset failed : boolean do
  rule "memory takes a completion write"
    can_memory_accept()
  ==>
  var
    s : slot_t;
  begin
    s := cq_write_chan.slot;
    if jobs[s].state != SLOT_WRITING then
      error "completion write lands for a slot that is not writing";
    endif;
    cq_ack_chan.valid := true;
    cq_ack_chan.slot := s;
    cq_ack_chan.failed := failed;
    clear_msg(cq_write_chan);
  end;
end;

rule "completion write acknowledged"
  cq_ack_chan.valid
==>
var
  s : slot_t;
  r : ring_t;
begin
  s := cq_ack_chan.slot;
  if jobs[s].state != SLOT_WRITING then
    error "completion acknowledgement for a slot that is not writing";
  endif;
  r := jobs[s].ring;
  rings[r].acked := rings[r].acked + 1;
  rings[r].cq_reserved := rings[r].cq_reserved - 1;
  if cq_ack_chan.failed then
    if !rings[r].halted then
      rings[r].halted := true;
      rings[r].error_index := jobs[s].desc;
    endif;
  elsif !rings[r].halted then
    if jobs[s].desc != rings[r].delivered then
      error "record delivered out of order";
    endif;
    rings[r].delivered := rings[r].delivered + 1;
    rings[r].cq_unread := rings[r].cq_unread + 1;
  endif;
  free_slot(s);
  cq_ack_chan.valid := false;
  undefine cq_ack_chan.slot;
  undefine cq_ack_chan.failed;
end;

-- Ring reset completes

ruleset r : ring_t do
  rule "ring reset done"
    can_reset_done(r)
  ==>
  begin
    if rings[r].halted then
      if rings[r].error_index != rings[r].delivered then
        error "halted ring keeps the wrong first undelivered index";
      endif;
    endif;
    for s : slot_t do
      if occupied(s) & jobs[s].ring = r then
        free_slot(s);
      endif;
    endfor;
    clear_ring(r);
  end;
end;

-- Properties

invariant "owned slot used only by its ring"
  forall s : slot_t do
    (occupied(s) & s < NUM_RINGS) -> jobs[s].ring = s
  endforall;

invariant "every fetched job is acknowledged or holds a slot"
  forall r : ring_t do
    rings[r].acked + ring_jobs(r) = rings[r].fetch_ptr
  endforall;

invariant "records delivered only up to the first failed write"
  forall r : ring_t do
    (rings[r].halted -> rings[r].delivered = rings[r].error_index)
    & (!rings[r].halted -> rings[r].delivered = rings[r].acked)
  endforall;

invariant "one slot per descriptor"
  forall s : slot_t do
    forall t : slot_t do
      (s != t & occupied(s) & occupied(t) & jobs[s].ring = jobs[t].ring)
        -> jobs[s].desc != jobs[t].desc
    endforall
  endforall;

invariant "completion entries reserved for every job"
  forall r : ring_t do
    rings[r].cq_reserved = ring_jobs(r)
  endforall;

invariant "completion queue never overfills"
  forall r : ring_t do
    rings[r].cq_reserved + rings[r].cq_unread <= cq_size(r)
  endforall;

invariant "a job waits only on an older job of its SA"
  forall s : slot_t do
    (occupied(s) & !isundefined(jobs[s].prev))
      -> (occupied(jobs[s].prev)
          & jobs[s].prev != s
          & older[jobs[s].prev][s]
          & jobs[jobs[s].prev].inbound
          & jobs[jobs[s].prev].sa = jobs[s].sa
          & before_commit(jobs[s].prev))
  endforall;

invariant "SA chain tail is an uncommitted inbound job"
  forall a : sa_t do
    !isundefined(sa_last[a])
      -> (occupied(sa_last[a])
          & jobs[sa_last[a]].inbound
          & jobs[sa_last[a]].sa = a
          & before_commit(sa_last[a]))
  endforall;

invariant "some internal step is enabled unless the block is idle"
  parked() | internal_progress();
