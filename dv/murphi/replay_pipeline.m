-- Inbound anti-replay commit pipeline, one rule firing per clock cycle.
--
-- Dispatch infers the ESN high word and pre-checks the committed window. The
-- crypto result of each job arrives in any order. The commit takes each SA's
-- jobs in dispatch order through a two-stage read-modify-write of the window
-- table, forwarding the stage-two result to a back-to-back commit of the same
-- SA. A sequential judge, one packet at a time, runs beside it and every
-- commit is compared with it.

const
  WINDOW : 4;
  LOW_SPAN : 8;
  SEQ_MAX : 15;
  NUM_SAS : 2;
  QUEUE_DEPTH : 2;
  PACKET_BUDGET : 2;
  BYSTANDER_BUDGET : 1;
  HARD_LIMIT : 2;
  -- packet choices: idle, forged (one per low word), genuine, genuine with
  -- bad padding, and the next in-order packet of the bystander SA
  FORGED_FIRST : 1;
  GENUINE_FIRST : FORGED_FIRST + LOW_SPAN;
  BAD_PADDING_FIRST : GENUINE_FIRST + SEQ_MAX;
  BYSTANDER_CHOICE : BAD_PADDING_FIRST + SEQ_MAX;
  FINISH_NONE : NUM_SAS * QUEUE_DEPTH;

type
  sa_t : 0..NUM_SAS-1;
  low_t : 0..LOW_SPAN-1;
  high_t : 0..1;
  seq_t : 0..SEQ_MAX;
  full_t : -LOW_SPAN..SEQ_MAX+LOW_SPAN;
  wide_t : -2*(SEQ_MAX+1)..2*LOW_SPAN+SEQ_MAX;
  bit_t : 0..WINDOW-1;
  count_t : 0..HARD_LIMIT;
  queue_index_t : 0..QUEUE_DEPTH-1;
  queue_count_t : 0..QUEUE_DEPTH;
  budget_t : 0..PACKET_BUDGET;
  choice_t : 0..BYSTANDER_CHOICE;
  finish_t : 0..FINISH_NONE;

  status_t : enum {
    STATUS_SUCCESS,
    STATUS_ICV_MISMATCH,
    STATUS_REPLAY,
    STATUS_BAD_PADDING,
    STATUS_LIFETIME
  };

  -- window with a circular bitmap, indexed by sequence number modulo WINDOW
  window_t : record
    top : seq_t;
    bits : array [bit_t] of boolean;
    count : count_t;
  end;

  -- reference window as a shift register, bit i stands for top - i
  ref_window_t : record
    top : seq_t;
    seen : array [bit_t] of boolean;
    count : count_t;
  end;

  packet_t : record
    low : low_t;
    genuine : boolean;
    true_seq : seq_t;
    bad_padding : boolean;
  end;

  job_t : record
    packet : packet_t;
    dispatch_full : full_t;
    pre_rejected : boolean;
    crypto_done : boolean;
  end;

  table_t : array [sa_t] of window_t;

  stage_t : record
    valid : boolean;
    sa : sa_t;
    job : job_t;
    read : window_t;
  end;

var
  table : table_t;
  reference : array [sa_t] of ref_window_t;
  queue : array [sa_t] of array [queue_index_t] of job_t;
  queue_count : array [sa_t] of queue_count_t;
  commit_read : stage_t;
  commit_judge : stage_t;
  packets_sent : budget_t;
  bystander_next : 1..BYSTANDER_BUDGET+1;
  phase : 0..2;
  input_choice : choice_t;
  input_finish : finish_t;

-- Sequence number helpers

function modulo(value : wide_t; base : 1..LOW_SPAN) : 0..LOW_SPAN-1;
var
  shifted : 0..4*LOW_SPAN+2*SEQ_MAX;
begin
  shifted := value + 2 * (SEQ_MAX + 1);
  return shifted % base;
end;

-- RFC 4303 Appendix A: choose the high word that places the number inside
-- [top - WINDOW + 1, top - WINDOW + LOW_SPAN]
function infer_full(top : seq_t; low : low_t) : full_t;
var
  top_low : low_t;
  top_high : high_t;
begin
  top_low := top % LOW_SPAN;
  top_high := top / LOW_SPAN;
  if top_low >= WINDOW - 1 then
    if low >= top_low - WINDOW + 1 then
      return top_high * LOW_SPAN + low;
    else
      return (top_high + 1) * LOW_SPAN + low;
    endif;
  else
    if low >= modulo(top_low - WINDOW + 1, LOW_SPAN) then
      return (top_high - 1) * LOW_SPAN + low;
    else
      return top_high * LOW_SPAN + low;
    endif;
  endif;
end;

function table_replayed(window : window_t; full : full_t) : boolean;
begin
  if full > window.top then
    return false;
  endif;
  if full <= window.top - WINDOW then
    return true;
  endif;
  return window.bits[modulo(full, WINDOW)];
end;

function reference_replayed(window : ref_window_t; full : full_t) : boolean;
begin
  if full > window.top then
    return false;
  endif;
  if full <= window.top - WINDOW then
    return true;
  endif;
  return window.seen[window.top - full];
end;

-- Window updates

-- Range-mask clear of the numbers skipped by the new top, then set the bit
procedure table_accept(var window : window_t; full : seq_t);
begin
  if full > window.top then
    for i : bit_t do
      if full - window.top >= WINDOW then
        window.bits[i] := false;
      elsif modulo(i - window.top - 1, WINDOW) < full - window.top then
        window.bits[i] := false;
      endif;
    endfor;
    window.top := full;
  endif;
  window.bits[modulo(full, WINDOW)] := true;
  window.count := window.count + 1;
end;

procedure reference_accept(var window : ref_window_t; full : seq_t);
var
  old_seen : array [bit_t] of boolean;
  shift : 0..SEQ_MAX;
begin
  if full > window.top then
    shift := full - window.top;
    old_seen := window.seen;
    for i : bit_t do
      if i >= shift then
        window.seen[i] := old_seen[i - shift];
      else
        window.seen[i] := false;
      endif;
    endfor;
    window.top := full;
  endif;
  window.seen[window.top - full] := true;
  window.count := window.count + 1;
end;

-- Sequential judgment of one packet. A packet whose number, inferred against
-- the top seen at dispatch, differs from the one inferred at its turn fails
-- the ICV check, because the pipeline computed its ICV with the other high
-- word. Sequential processing would have accepted such a packet if it is
-- genuine, and the specification states this exception.
function reference_status(window : ref_window_t; packet : packet_t;
                          dispatch_full : full_t) : status_t;
var
  full : full_t;
begin
  full := infer_full(window.top, packet.low);
  if window.count >= HARD_LIMIT then
    return STATUS_LIFETIME;
  endif;
  if reference_replayed(window, full) then
    return STATUS_REPLAY;
  endif;
  if full != dispatch_full then
    return STATUS_ICV_MISMATCH;
  endif;
  if !packet.genuine | full != packet.true_seq then
    return STATUS_ICV_MISMATCH;
  endif;
  if packet.bad_padding then
    return STATUS_BAD_PADDING;
  endif;
  return STATUS_SUCCESS;
end;

-- Commit judgment. The high-word comparison comes after the lifetime and
-- replay checks so that those statuses match the sequential order.
function commit_status(window : window_t; job : job_t) : status_t;
var
  full : full_t;
begin
  full := infer_full(window.top, job.packet.low);
  if window.count >= HARD_LIMIT then
    return STATUS_LIFETIME;
  endif;
  if table_replayed(window, full) then
    return STATUS_REPLAY;
  endif;
  if full != job.dispatch_full then
    return STATUS_ICV_MISMATCH;
  endif;
  if job.pre_rejected then
    error "pre-rejected job passed the commit checks";
  endif;
  if !job.packet.genuine then
    return STATUS_ICV_MISMATCH;
  endif;
  if job.dispatch_full != job.packet.true_seq then
    return STATUS_ICV_MISMATCH;
  endif;
  if job.packet.bad_padding then
    return STATUS_BAD_PADDING;
  endif;
  return STATUS_SUCCESS;
end;

function windows_match(window : window_t; ref : ref_window_t) : boolean;
begin
  if window.top != ref.top | window.count != ref.count then
    return false;
  endif;
  for i : bit_t do
    if window.bits[modulo(window.top - i, WINDOW)] != ref.seen[i] then
      return false;
    endif;
  endfor;
  return true;
end;

procedure clear_stage(var stage : stage_t);
begin
  stage.valid := false;
  undefine stage.sa;
  undefine stage.job;
  undefine stage.read;
end;

function head_ready(a : sa_t) : boolean;
begin
  return queue_count[a] > 0 & queue[a][0].crypto_done;
end;

function finish_allowed(finish : finish_t) : boolean;
var
  a : sa_t;
  q : queue_index_t;
begin
  a := finish / QUEUE_DEPTH;
  q := finish % QUEUE_DEPTH;
  return q < queue_count[a] & !queue[a][q].crypto_done;
end;

function any_head_ready() : boolean;
begin
  return exists a : sa_t do head_ready(a) endexists;
end;

-- SA 0 starts from any committed window whose top is 0, 3 or 6, with any
-- history below the top and up to one packet left before its hard limit.
-- The history is ignored for top 0, so those start states coincide.
-- That lets two packets reach the range-mask clear, the low-word rollover
-- and the hard limit.
ruleset start_top : 0..2; start_history : 0..7; start_count : 0..HARD_LIMIT-1 do
  startstate "reset"
    for a : sa_t do
      table[a].top := 0;
      table[a].count := 0;
      for i : bit_t do
        table[a].bits[i] := false;
      endfor;
      for q : queue_index_t do
        undefine queue[a][q];
      endfor;
      queue_count[a] := 0;
    endfor;

    -- committed SA 0 window
    table[0].top := 3 * start_top;
    table[0].count := start_count;
    if start_top != 0 then
      table[0].bits[modulo(table[0].top, WINDOW)] := true;
      for i := 1 to WINDOW - 1 do
        table[0].bits[modulo(table[0].top - i, WINDOW)] := (start_history / (1 << (i - 1))) % 2 = 1;
      endfor;
    endif;

    -- the sequential judge starts from the same history
    for a : sa_t do
      reference[a].top := table[a].top;
      reference[a].count := table[a].count;
      for i : bit_t do
        reference[a].seen[i] := table[a].bits[modulo(table[a].top - i, WINDOW)];
      endfor;
    endfor;

    clear_stage(commit_read);
    clear_stage(commit_judge);
    packets_sent := 0;
    bystander_next := 1;
    phase := 0;
    undefine input_choice;
    undefine input_finish;
  end;
end;

-- One clock cycle takes three rule firings. The first two latch this cycle's
-- inputs: the packet dispatched (if any) and the job whose crypto result
-- arrives (if any). The clock rule then picks the SA whose ready queue head
-- enters the commit and moves every stage. SA 0 takes any packet. SA 1 takes
-- genuine packets in sequence order, which is enough to exercise the
-- forwarding select.

ruleset choice : choice_t do
  rule "dispatch input"
    phase = 0
    & (choice >= FORGED_FIRST & choice < BYSTANDER_CHOICE
       -> (packets_sent < PACKET_BUDGET & queue_count[0] < QUEUE_DEPTH))
    & (choice = BYSTANDER_CHOICE
       -> (bystander_next <= BYSTANDER_BUDGET & queue_count[1] < QUEUE_DEPTH))
  ==>
  begin
    input_choice := choice;
    phase := 1;
  end;
end;

ruleset finish : finish_t do
  rule "crypto input"
    phase = 1
    & (finish < FINISH_NONE -> finish_allowed(finish))
  ==>
  begin
    input_finish := finish;
    phase := 2;
  end;
end;

ruleset commit_pick : 0..NUM_SAS do
  rule "clock"
    phase = 2
    & (commit_pick = NUM_SAS -> !any_head_ready())
    & (commit_pick < NUM_SAS -> head_ready(commit_pick))
  ==>
  var
    choice : choice_t;
    finish : finish_t;
    table_start : table_t;
    next_judge : stage_t;
    next_read : stage_t;
    job : job_t;
    status : status_t;
    expected : status_t;
    full : full_t;
    window : window_t;
    a : sa_t;
  begin
    choice := input_choice;
    finish := input_finish;
    undefine input_choice;
    undefine input_finish;
    phase := 0;

    -- the table RAM reads the old word when it is written in the same cycle
    table_start := table;

    -- stage two: judge, compare, write back
    if commit_judge.valid then
      a := commit_judge.sa;
      job := commit_judge.job;
      window := commit_judge.read;
      status := commit_status(window, job);
      expected := reference_status(reference[a], job.packet, job.dispatch_full);
      if status != expected then
        error "commit status differs from the sequential judgment";
      endif;
      if job.pre_rejected & expected = STATUS_SUCCESS then
        error "dispatch pre-check rejected a packet the sequential judgment accepts";
      endif;
      if status = STATUS_SUCCESS then
        full := infer_full(window.top, job.packet.low);
        if !job.packet.genuine | full != job.packet.true_seq then
          error "unauthenticated packet accepted";
        endif;
        table_accept(window, full);
        reference_accept(reference[a], full);
      endif;
      if window.top < commit_judge.read.top then
        error "window moved backward";
      endif;
      if status != STATUS_SUCCESS & window != commit_judge.read then
        error "failed packet changed the window";
      endif;
      table[a] := window;
      if !windows_match(table[a], reference[a]) then
        error "committed window differs from the sequential window";
      endif;
    endif;

    -- stage one to stage two, forwarding a back-to-back result
    next_judge := commit_read;
    if commit_read.valid then
      next_judge.read := table_start[commit_read.sa];
      if commit_judge.valid then
        if commit_read.sa = commit_judge.sa then
          next_judge.read := table[commit_judge.sa];
        endif;
      endif;
    endif;

    -- crypto result, computed with the dispatch high word
    if finish < FINISH_NONE then
      queue[finish / QUEUE_DEPTH][finish % QUEUE_DEPTH].crypto_done := true;
    endif;

    -- commit issue: the ready queue head enters stage one
    clear_stage(next_read);
    if commit_pick < NUM_SAS then
      a := commit_pick;
      next_read.valid := true;
      next_read.sa := a;
      next_read.job := queue[a][0];
      for q : queue_index_t do
        if q + 1 < queue_count[a] then
          queue[a][q] := queue[a][q + 1];
        else
          undefine queue[a][q];
        endif;
      endfor;
      queue_count[a] := queue_count[a] - 1;
    endif;

    -- dispatch: infer and pre-check against the committed table
    if choice != 0 then
      undefine job;
      job.packet.genuine := choice >= GENUINE_FIRST;
      job.packet.bad_padding := choice >= BAD_PADDING_FIRST & choice < BYSTANDER_CHOICE;
      if choice = BYSTANDER_CHOICE then
        a := 1;
        job.packet.true_seq := bystander_next;
        job.packet.low := bystander_next % LOW_SPAN;
        bystander_next := bystander_next + 1;
      else
        a := 0;
        packets_sent := packets_sent + 1;
        if choice < GENUINE_FIRST then
          job.packet.low := choice - FORGED_FIRST;
        elsif choice < BAD_PADDING_FIRST then
          job.packet.true_seq := choice - GENUINE_FIRST + 1;
          job.packet.low := job.packet.true_seq % LOW_SPAN;
        else
          job.packet.true_seq := choice - BAD_PADDING_FIRST + 1;
          job.packet.low := job.packet.true_seq % LOW_SPAN;
        endif;
      endif;
      job.dispatch_full := infer_full(table_start[a].top, job.packet.low);
      job.pre_rejected := table_start[a].count >= HARD_LIMIT
        | table_replayed(table_start[a], job.dispatch_full);
      job.crypto_done := job.pre_rejected;
      queue[a][queue_count[a]] := job;
      queue_count[a] := queue_count[a] + 1;
    endif;

    commit_judge := next_judge;
    commit_read := next_read;
  end;
end;

invariant "committed window equals the sequential window"
  forall a : sa_t do
    windows_match(table[a], reference[a])
  endforall;

invariant "queue entries past the count are empty"
  forall a : sa_t do
    forall q : queue_index_t do
      q >= queue_count[a] -> isundefined(queue[a][q].dispatch_full)
    endforall
  endforall;
