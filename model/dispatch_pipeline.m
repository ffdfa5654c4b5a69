-- Dispatch pipeline cycle by cycle: admission into the table, dispatcher and job register,
-- gather and rate recovery, the mother buffers, two frames with adaptive first passes and
-- their restarts, slot expiry and abort, and the result writer up to the host's hand-off

-- variant dispatch_mixed: ADAPTIVE_SECOND false
-- variant dispatch_release: JOBS 4, RECORDS 6, QUEUE 6, MOTHER_BUFFERS 2, ADAPTIVE_FIRST false, ADAPTIVE_SECOND false

const
  -- jobs 0 and 1 are of slot context 0, job 2 and up of context 1
  JOBS: 3;
  MOTHER_BUFFERS: 3;
  TOP_READS: 2;
  -- adaptive mode of each slot context
  ADAPTIVE_FIRST: true;
  ADAPTIVE_SECOND: true;
  IN_FLIGHT: 3;
  ENTRIES: 2;
  -- records of one run: a result per job and a slot_done per context
  RECORDS: 5;
  QUEUE: 5;

  -- Rules of the design, each can be switched off to see its counterexample
  RELEASE_AFTER_LAST_READ: true;
  ABORT_CHECKS_OWNER: true;
  ENTRY_FREED_AT_HANDOFF: true;
  EXPIRY_DROPS_JOB: true;
  SLOT_DONE_AFTER_ABORT: true;
  HOLD_THROUGH_FIRST_PASS: true;
  RESTART_WITHOUT_OUTCOME: true;
  ABORT_FREES_WAITING: true;

type
  job_t: 0..JOBS-1;
  -- buffers are interchangeable, which the checker uses to merge states
  buffer_t: scalarset(MOTHER_BUFFERS);
  fill_position_t: 0..MOTHER_BUFFERS-1;
  frame_t: 0..1;
  context_t: 0..1;
  flight_count_t: 0..IN_FLIGHT;

  entry_t: 0..ENTRIES-1;
  record_index_t: 0..RECORDS;
  queue_count_t: 0..QUEUE;

  buffer_state_t: enum { BUFFER_FREE, BUFFER_FILLING, BUFFER_FULL };
  entry_state_t: enum { ENTRY_FREE, ENTRY_BUSY, ENTRY_WAITING };
  command_t: enum { COMMAND_OPEN, COMMAND_COMPLETE, COMMAND_LATE, COMMAND_SLOT_DONE };
  record_kind_t: enum { RECORD_RESULT, RECORD_LATE, RECORD_SLOT_DONE };
  frame_state_t: enum { FRAME_IDLE, FRAME_TOP_F, FRAME_MIDDLE, FRAME_TOP_G, FRAME_REST, FRAME_DONE,
                          FRAME_RESTART };

  buffer_rec_t: record
    state: buffer_state_t;
    owner: job_t;
    data: job_t;
    mixed: boolean;
    bound: boolean;
    tables_valid: boolean;
  end;

  frame_rec_t: record
    state: frame_state_t;
    job: job_t;
    buffer: buffer_t;
    reads_left: 0..TOP_READS;
    released: boolean;
    -- an adaptive decode's first pass, and a failed one that still owes its restart
    first_pass: boolean;
    failed: boolean;
  end;

  entry_rec_t: record
    state: entry_state_t;
    job: job_t;
    finished: boolean;
  end;

  -- stage command, queue token and record; job, entry and context are used as the kind needs
  stage_rec_t: record
    valid: boolean;
    command: command_t;
    entry: entry_t;
    job: job_t;
    context: context_t;
  end;

  token_rec_t: record
    kind: record_kind_t;
    entry: entry_t;
    job: job_t;
    context: context_t;
    index: 0..RECORDS-1;
  end;

  record_rec_t: record
    valid: boolean;
    kind: record_kind_t;
    entry: entry_t;
    job: job_t;
    context: context_t;
    index: 0..RECORDS-1;
  end;

  state_t: record
    next_job: 0..JOBS;
    next_admit: 0..JOBS;
    aborted: array [job_t] of boolean;
    finished: array [job_t] of boolean;
    expired: array [context_t] of boolean;
    abort_request: array [context_t] of boolean;
    in_flight: array [context_t] of flight_count_t;
    adaptive: array [context_t] of boolean;

    -- sequencer's job register in front of gather
    job_valid: boolean;
    job_register: job_t;

    gather_valid: boolean;
    gather_job: job_t;
    gather_started: boolean;
    gather_buffer: buffer_t;

    buffers: array [buffer_t] of buffer_rec_t;
    fill_count: 0..MOTHER_BUFFERS;
    fill_order: array [fill_position_t] of buffer_t;

    frames: array [frame_t] of frame_rec_t;
    older: frame_t;

    outcome_valid: boolean;
    outcome_job: job_t;
    last_started: 0..JOBS;

    -- sequencer table and the slot contexts' regions
    entries: array [entry_t] of entry_rec_t;
    slot_open: array [context_t] of boolean;
    slot_completes: array [context_t] of 0..JOBS;
    done_sent: array [context_t] of boolean;
    stage: stage_rec_t;

    -- result writer: staging words, the write-back of a complete, the token queue, the
    -- format step and the record register, then the hand-off register
    words: array [entry_t] of job_t;
    writeback_valid: boolean;
    writeback: token_rec_t;
    queue: array [0..QUEUE-1] of token_rec_t;
    queue_count: queue_count_t;
    format_valid: boolean;
    format: token_rec_t;
    format_word: job_t;
    record_out: record_rec_t;
    handoff_valid: boolean;
    handoff: record_rec_t;

    -- checks: records made and taken in command order, one per job
    records_made: record_index_t;
    records_taken: record_index_t;
    recorded: array [job_t] of boolean;
  end;

var
  st: state_t;

function job_context(j: job_t): context_t;
begin
  return j / 2;
end;

function context_jobs(c: context_t): 0..JOBS;
var count: 0..JOBS;
begin
  count := 0;
  for j: job_t do
    if job_context(j) = c then count := count + 1; endif;
  endfor;
  return count;
end;

function total_in_flight(s: state_t): 0..2 * IN_FLIGHT;
begin
  return s.in_flight[0] + s.in_flight[1];
end;

-- Decodes of a context from the job register to the outcome port, optionally without the
-- aborted ones
function jobs_held(s: state_t; c: context_t; with_aborted: boolean): 0..6;
var count: 0..6;
begin
  count := 0;
  if s.job_valid then
    if job_context(s.job_register) = c & (with_aborted | !s.aborted[s.job_register]) then
      count := count + 1;
    endif;
  endif;
  if s.gather_valid then
    if job_context(s.gather_job) = c & (with_aborted | !s.aborted[s.gather_job]) then
      count := count + 1;
    endif;
  endif;
  for f: frame_t do
    if s.frames[f].state != FRAME_IDLE then
      if job_context(s.frames[f].job) = c & (with_aborted | !s.aborted[s.frames[f].job]) then
        count := count + 1;
      endif;
    endif;
  endfor;
  if s.outcome_valid then
    if job_context(s.outcome_job) = c & (with_aborted | !s.aborted[s.outcome_job]) then
      count := count + 1;
    endif;
  endif;
  for k: buffer_t do
    if s.buffers[k].state = BUFFER_FULL & !s.buffers[k].bound then
      if job_context(s.buffers[k].owner) = c & (with_aborted | !s.aborted[s.buffers[k].owner]) then
        count := count + 1;
      endif;
    endif;
  endfor;
  return count;
end;

-- Bit k of an expiry input is the expiry of context k
function expires(mask: 0..3; c: context_t): boolean;
begin
  if c = 0 then
    return mask % 2 = 1;
  else
    return mask >= 2;
  endif;
end;

procedure reset_state(var s: state_t);
begin
  undefine s;
  s.adaptive[0] := ADAPTIVE_FIRST;
  s.adaptive[1] := ADAPTIVE_SECOND;
  s.next_job := 0;
  s.next_admit := 0;
  for j: job_t do
    s.aborted[j] := false;
    s.finished[j] := false;
  endfor;
  for c: context_t do
    s.expired[c] := false;
    s.abort_request[c] := false;
    s.in_flight[c] := 0;
  endfor;
  s.job_valid := false;
  s.gather_valid := false;
  s.gather_started := false;
  for b: buffer_t do
    s.buffers[b].state := BUFFER_FREE;
    s.buffers[b].bound := false;
    s.buffers[b].tables_valid := false;
  endfor;
  s.fill_count := 0;
  for f: frame_t do
    s.frames[f].state := FRAME_IDLE;
  endfor;
  s.older := 0;
  s.outcome_valid := false;
  s.last_started := JOBS;
  for e: entry_t do
    s.entries[e].state := ENTRY_FREE;
  endfor;
  for c: context_t do
    s.slot_open[c] := true;
    s.slot_completes[c] := 0;
    s.done_sent[c] := false;
  endfor;
  s.stage.valid := false;
  s.writeback_valid := false;
  s.queue_count := 0;
  s.format_valid := false;
  s.record_out.valid := false;
  s.handoff_valid := false;
  s.records_made := 0;
  s.records_taken := 0;
  for j: job_t do
    s.recorded[j] := false;
  endfor;
end;

procedure push_token(var s: state_t; t: token_rec_t);
begin
  assert s.queue_count < QUEUE "record queue overflow";
  s.queue[s.queue_count] := t;
  s.queue_count := s.queue_count + 1;
end;

procedure pop_token(var s: state_t);
begin
  for k: 0..QUEUE-2 do
    if k + 1 < s.queue_count then
      s.queue[k] := s.queue[k + 1];
    endif;
  endfor;
  s.queue_count := s.queue_count - 1;
  undefine s.queue[s.queue_count];
end;

function entry_of(s: state_t; j: job_t): 0..ENTRIES;
var found: 0..ENTRIES;
begin
  found := ENTRIES;
  for e: entry_t do
    if s.entries[e].state = ENTRY_BUSY & s.entries[e].job = j then
      found := e;
    endif;
  endfor;
  return found;
end;

function entry_waits(s: state_t; e: entry_t): boolean;
begin
  if s.writeback_valid then
    if s.writeback.entry = e & s.writeback.kind != RECORD_SLOT_DONE then return true; endif;
  endif;
  for k: 0..QUEUE-1 do
    if k < s.queue_count then
      if s.queue[k].kind = RECORD_RESULT & s.queue[k].entry = e then return true; endif;
    endif;
  endfor;
  if s.format_valid then
    if s.format.kind = RECORD_RESULT & s.format.entry = e then return true; endif;
  endif;
  if s.record_out.valid then
    if s.record_out.kind = RECORD_RESULT & s.record_out.entry = e then return true; endif;
  endif;
  return false;
end;

procedure free_buffer(var s: state_t; b: buffer_t);
begin
  undefine s.buffers[b];
  s.buffers[b].state := BUFFER_FREE;
  s.buffers[b].bound := false;
  s.buffers[b].tables_valid := false;
end;

procedure drop_fill_entry(var s: state_t; b: buffer_t);
var found: boolean;
begin
  found := false;
  for k: fill_position_t do
    if k < s.fill_count then
      if s.fill_order[k] = b then
        found := true;
      endif;
      if found & k + 1 < s.fill_count then
        s.fill_order[k] := s.fill_order[k + 1];
      endif;
    endif;
  endfor;
  if found then
    s.fill_count := s.fill_count - 1;
    undefine s.fill_order[s.fill_count];
  endif;
end;

-- No path alive. A first pass restarts, and without RESTART_WITHOUT_OUTCOME it first hands
-- over a nodci outcome, as the CRC unit of release 1.1 would. Any other pass stops early
-- and gives its buffer back if it still holds it.
procedure stop_early(var s: state_t; f: frame_t);
begin
  if !s.frames[f].first_pass then
    s.frames[f].state := FRAME_DONE;
    if !s.frames[f].released then
      s.frames[f].released := true;
      free_buffer(s, s.frames[f].buffer);
    endif;
  elsif RESTART_WITHOUT_OUTCOME then
    s.frames[f].state := FRAME_RESTART;
  else
    s.frames[f].state := FRAME_DONE;
    s.frames[f].failed := true;
  endif;
  s.frames[f].reads_left := 0;
end;

function can_advance(s: state_t; f: frame_t): boolean;
begin
  return s.frames[f].state = FRAME_MIDDLE | s.frames[f].state = FRAME_REST |
         s.frames[f].state = FRAME_RESTART;
end;

function can_stop(s: state_t; f: frame_t): boolean;
begin
  return s.frames[f].state = FRAME_MIDDLE | s.frames[f].state = FRAME_TOP_G |
         s.frames[f].state = FRAME_REST;
end;

procedure idle_frame(var s: state_t; f: frame_t);
begin
  undefine s.frames[f];
  s.frames[f].state := FRAME_IDLE;
end;

startstate "reset"
begin
  reset_state(st);
end;

-- One clock cycle. Inputs: expiry of each slot context (a bit each), outcome ready,
-- the older frame's use of group A, each frame's move (0 waits, 1 advances, 2 finds no
-- path alive), rate recovery and constructor finishing, the writer's intake and the host
-- taking a record.
ruleset expire: 0..3; outcome_ready: boolean; older_uses_group_a: boolean;
        move0: 0..2; move1: 0..2; recovery_done: boolean; tables_done: boolean;
        stage_ready: boolean; record_ready: boolean do
  -- An input that cannot matter in this state is held false, which only removes repeats.
  -- Each context expires at most once a run, and never once its slot_done has been sent,
  -- because its deadline counter stops then. Both can expire in one cycle.
  rule "cycle"
    (forall k: context_t do expires(expire, k) -> (!st.expired[k] & !st.done_sent[k]) endforall) &
    (!outcome_ready | st.outcome_valid) &
    (!older_uses_group_a | st.frames[st.older].state = FRAME_MIDDLE) &
    (move0 != 1 | can_advance(st, 0)) & (move0 != 2 | can_stop(st, 0)) &
    (move1 != 1 | can_advance(st, 1)) & (move1 != 2 | can_stop(st, 1)) &
    (!recovery_done | (st.gather_valid & st.gather_started)) &
    (!tables_done | exists k: buffer_t do
                      st.buffers[k].state != BUFFER_FREE & !st.buffers[k].tables_valid endexists) &
    (!stage_ready | st.stage.valid) &
    (!record_ready | st.record_out.valid)
  ==>
  var now: state_t;
      nxt: state_t;
      c: context_t;
      advance: boolean;
      stop: boolean;
      group_a_busy: boolean;
      f: frame_t;
      b: buffer_t;
      j: job_t;
      started: boolean;
      free_found: boolean;
      e: 0..ENTRIES;
      token: token_rec_t;
      store_take: boolean;
      fire: 0..2;
  begin
    now := st;
    nxt := st;

    -- Abort of an expired context, one at a time, which clears its in-flight count. Without
    -- EXPIRY_DROPS_JOB it waits while a job of the context is in the job register.
    fire := 2;
    for k: context_t do
      if fire = 2 & now.abort_request[k] then
        if EXPIRY_DROPS_JOB | !now.job_valid then
          fire := k;
        elsif job_context(now.job_register) != k then
          fire := k;
        endif;
      endif;
    endfor;
    if fire < 2 then
      nxt.abort_request[fire] := false;
      nxt.in_flight[fire] := 0;
    endif;

    -- Outcome to the sequencer
    if now.outcome_valid & outcome_ready then
      j := now.outcome_job;
      assert !now.finished[j] "second outcome of a decode";
      if !nxt.aborted[j] then
        assert nxt.in_flight[job_context(j)] > 0 "outcome of a decode not counted in flight";
        nxt.in_flight[job_context(j)] := nxt.in_flight[job_context(j)] - 1;
        e := entry_of(now, j);
        assert e < ENTRIES "outcome of a decode whose entry is not live";
        nxt.entries[e].finished := true;
      endif;
      nxt.finished[j] := true;
      nxt.outcome_valid := false;
      undefine nxt.outcome_job;
    endif;

    -- Expiry, after the outcome, which still counts in this cycle. Every decode of the slot
    -- not yet finished is dropped, and the abort is sent from the next cycle on.
    for x: context_t do
      if expires(expire, x) then
        nxt.expired[x] := true;
        nxt.abort_request[x] := true;
        for k: job_t do
          if job_context(k) = x & !nxt.finished[k] then
            nxt.aborted[k] := true;
          endif;
        endfor;
      endif;
    endfor;

    -- Frames, the older one wins group A. A pass can find no path alive from its first
    -- middle cycle on. A first pass stops then whatever the early-termination bit says
    -- and restarts on its own buffer, and any other pass stops when early termination is on.
    group_a_busy := false;
    for step: 0..1 do
      if step = 0 then f := now.older; else f := 1 - now.older; endif;
      if f = 0 then advance := move0 = 1; stop := move0 = 2;
      else advance := move1 = 1; stop := move1 = 2; endif;

      if now.frames[f].state = FRAME_TOP_F | now.frames[f].state = FRAME_TOP_G then
        if stop then
          stop_early(nxt, f);
        elsif !group_a_busy then
          group_a_busy := true;
          b := now.frames[f].buffer;
          j := now.frames[f].job;
          assert now.buffers[b].state = BUFFER_FULL "top-stage read of a buffer that is not full";
          assert now.buffers[b].owner = j & now.buffers[b].data = j & !now.buffers[b].mixed
            "top-stage read of another decode's LLRs";
          if now.frames[f].state = FRAME_TOP_F then
            nxt.frames[f].state := FRAME_MIDDLE;
          else
            nxt.frames[f].reads_left := now.frames[f].reads_left - 1;
            if !RELEASE_AFTER_LAST_READ & !now.frames[f].released &
               !(HOLD_THROUGH_FIRST_PASS & now.frames[f].first_pass) then
              nxt.frames[f].released := true;
              free_buffer(nxt, b);
            endif;
            if now.frames[f].reads_left = 1 then
              nxt.frames[f].state := FRAME_REST;
              if !now.frames[f].released & !nxt.frames[f].released &
                 !(HOLD_THROUGH_FIRST_PASS & now.frames[f].first_pass) then
                nxt.frames[f].released := true;
                free_buffer(nxt, b);
              endif;
            endif;
          endif;
        endif;
      elsif now.frames[f].state = FRAME_MIDDLE then
        if step = 0 & older_uses_group_a then
          group_a_busy := true;
        endif;
        if stop then
          stop_early(nxt, f);
        elsif advance then
          nxt.frames[f].state := FRAME_TOP_G;
          nxt.frames[f].reads_left := TOP_READS;
        endif;
      elsif now.frames[f].state = FRAME_REST then
        if stop then
          stop_early(nxt, f);
        elsif advance then
          nxt.frames[f].state := FRAME_DONE;
          -- a first pass that passed hands its buffer back here
          if !now.frames[f].released then
            nxt.frames[f].released := true;
            free_buffer(nxt, now.frames[f].buffer);
          endif;
        endif;
      elsif now.frames[f].state = FRAME_RESTART then
        if advance then
          nxt.frames[f].state := FRAME_TOP_F;
          nxt.frames[f].first_pass := false;
          nxt.frames[f].failed := false;
          nxt.frames[f].reads_left := 0;
        endif;
      elsif now.frames[f].state = FRAME_DONE then
        if !now.outcome_valid & !nxt.outcome_valid then
          nxt.outcome_valid := true;
          nxt.outcome_job := now.frames[f].job;
          if now.frames[f].failed then
            nxt.frames[f].state := FRAME_RESTART;
          else
            idle_frame(nxt, f);
          endif;
        endif;
      endif;
    endfor;

    -- Engine start: buffers in the order they were filled, tables valid, a free frame
    if now.fill_count > 0 then
      b := now.fill_order[0];
      if now.buffers[b].tables_valid then
        started := false;
        for g: frame_t do
          if !started & now.frames[g].state = FRAME_IDLE then
            started := true;
            assert now.last_started = JOBS | now.buffers[b].owner > now.last_started
              "decodes start out of dispatch order";
            nxt.last_started := now.buffers[b].owner;
            nxt.frames[g].state := FRAME_TOP_F;
            nxt.frames[g].job := now.buffers[b].owner;
            nxt.frames[g].buffer := b;
            nxt.frames[g].released := false;
            nxt.frames[g].reads_left := 0;
            nxt.frames[g].first_pass := now.adaptive[job_context(now.buffers[b].owner)];
            nxt.frames[g].failed := false;
            nxt.buffers[b].bound := true;
            if now.frames[1 - g].state = FRAME_IDLE then
              nxt.older := g;
            else
              nxt.older := 1 - g;
            endif;
          endif;
        endfor;
        if started then
          drop_fill_entry(nxt, b);
        endif;
      endif;
    endif;

    -- Constructor
    for k: buffer_t do
      if now.buffers[k].state != BUFFER_FREE & !now.buffers[k].tables_valid & tables_done then
        nxt.buffers[k].tables_valid := true;
      endif;
    endfor;

    -- Gather and rate recovery
    if now.gather_valid then
      j := now.gather_job;
      if !now.gather_started then
        free_found := false;
        for k: buffer_t do
          if !free_found & now.buffers[k].state = BUFFER_FREE & nxt.buffers[k].state = BUFFER_FREE then
            free_found := true;
            nxt.gather_started := true;
            nxt.gather_buffer := k;
            nxt.buffers[k].state := BUFFER_FILLING;
            nxt.buffers[k].owner := j;
            nxt.buffers[k].data := j;
            nxt.buffers[k].mixed := false;
            nxt.buffers[k].bound := false;
            nxt.buffers[k].tables_valid := false;
          endif;
        endfor;
      else
        b := now.gather_buffer;
        assert !now.buffers[b].bound & now.buffers[b].state = BUFFER_FILLING
          "rate recovery writes a buffer bound to a frame";
        if nxt.buffers[b].state = BUFFER_FILLING then
          if nxt.buffers[b].data != j then nxt.buffers[b].mixed := true; endif;
          nxt.buffers[b].data := j;
        endif;
        if recovery_done then
          nxt.buffers[b].state := BUFFER_FULL;
          nxt.fill_order[nxt.fill_count] := b;
          nxt.fill_count := nxt.fill_count + 1;
          nxt.gather_valid := false;
          nxt.gather_started := false;
          undefine nxt.gather_job;
          undefine nxt.gather_buffer;
        endif;
      endif;
    endif;

    -- Job register: gather takes it when idle. Otherwise a job of a slot that expires now is
    -- dropped, with EXPIRY_DROPS_JOB.
    if now.job_valid then
      if !now.gather_valid then
        assert now.slot_open[job_context(now.job_register)]
          "gather takes a job of a slot whose region was released";
        nxt.gather_valid := true;
        nxt.gather_job := now.job_register;
        nxt.gather_started := false;
        nxt.job_valid := false;
        undefine nxt.job_register;
      elsif EXPIRY_DROPS_JOB then
        if expires(expire, job_context(now.job_register)) then
          nxt.job_valid := false;
          undefine nxt.job_register;
        endif;
      endif;
    endif;

    -- Dispatcher: the next job in order into an empty job register while fewer than three are
    -- in flight. Jobs of an expired slot are skipped.
    if !now.job_valid & now.next_job < now.next_admit then
      j := now.next_job;
      if nxt.aborted[j] then
        nxt.next_job := now.next_job + 1;
      elsif total_in_flight(now) < IN_FLIGHT then
        assert now.slot_open[job_context(j)] "decode of a slot whose region was released";
        nxt.job_valid := true;
        nxt.job_register := j;
        nxt.in_flight[job_context(j)] := nxt.in_flight[job_context(j)] + 1;
        nxt.next_job := now.next_job + 1;
      endif;
    endif;

    -- Hand-off of the record the host took last cycle: free its entry or end its slot
    if now.handoff_valid then
      if now.handoff.kind = RECORD_RESULT & ENTRY_FREED_AT_HANDOFF then
        e := now.handoff.entry;
        assert now.entries[e].state = ENTRY_WAITING & now.entries[e].job = now.handoff.job
          "hand-off of an entry whose record does not wait";
        undefine nxt.entries[e];
        nxt.entries[e].state := ENTRY_FREE;
      elsif now.handoff.kind = RECORD_SLOT_DONE then
        nxt.slot_open[now.handoff.context] := false;
      endif;
      nxt.handoff_valid := false;
      undefine nxt.handoff;
    endif;

    -- Host takes the record
    if now.record_out.valid & record_ready then
      assert now.record_out.index = now.records_taken "records leave out of command order";
      nxt.records_taken := now.records_taken + 1;
      if now.record_out.kind = RECORD_SLOT_DONE then
        for k: job_t do
          if job_context(k) = now.record_out.context then
            assert now.recorded[k] "slot_done before a record of its slot";
          endif;
        endfor;
      else
        assert !now.recorded[now.record_out.job] "second record of a job";
        nxt.recorded[now.record_out.job] := true;
      endif;
      if now.record_out.kind != RECORD_LATE then
        nxt.handoff_valid := true;
        nxt.handoff := now.record_out;
      endif;
      undefine nxt.record_out;
      nxt.record_out.valid := false;
    endif;

    -- Format step into the record register
    if now.format_valid then
      assert !now.record_out.valid | record_ready "record register overwritten";
      if now.format.kind = RECORD_RESULT then
        assert now.format_word = now.format.job "record formatted from another job's staging word";
      endif;
      nxt.record_out.valid := true;
      nxt.record_out.kind := now.format.kind;
      nxt.record_out.index := now.format.index;
      nxt.record_out.context := now.format.context;
      if now.format.kind = RECORD_SLOT_DONE then
        undefine nxt.record_out.job;
      else
        nxt.record_out.job := now.format.job;
      endif;
      if now.format.kind = RECORD_RESULT then
        nxt.record_out.entry := now.format.entry;
      else
        undefine nxt.record_out.entry;
      endif;
      nxt.format_valid := false;
      undefine nxt.format;
      undefine nxt.format_word;
    endif;

    -- Writer intake, which stalls in a complete's write-back cycle
    store_take := false;
    if now.stage.valid & stage_ready & !now.writeback_valid then
      undefine token;
      token.index := now.records_made;
      token.context := now.stage.context;
      switch now.stage.command
        case COMMAND_OPEN:
          assert !entry_waits(now, now.stage.entry) "open over a staging word whose record waits";
          nxt.words[now.stage.entry] := now.stage.job;
        case COMMAND_COMPLETE:
          store_take := true;
          token.kind := RECORD_RESULT;
          token.entry := now.stage.entry;
          token.job := now.stage.job;
          nxt.writeback_valid := true;
          nxt.writeback := token;
          nxt.records_made := now.records_made + 1;
        case COMMAND_LATE:
          token.kind := RECORD_LATE;
          token.job := now.stage.job;
          push_token(nxt, token);
          nxt.records_made := now.records_made + 1;
        case COMMAND_SLOT_DONE:
          token.kind := RECORD_SLOT_DONE;
          push_token(nxt, token);
          nxt.records_made := now.records_made + 1;
      endswitch;
      undefine nxt.stage;
      nxt.stage.valid := false;
    endif;

    -- Emission: pop the head token and read its staging word, unless a complete has the read port
    if now.queue_count > 0 & !now.format_valid & (!now.record_out.valid | record_ready) & !store_take then
      nxt.format_valid := true;
      nxt.format := now.queue[0];
      if now.queue[0].kind = RECORD_RESULT then
        nxt.format_word := now.words[now.queue[0].entry];
      endif;
      pop_token(nxt);
    endif;

    if now.writeback_valid then
      push_token(nxt, now.writeback);
      nxt.writeback_valid := false;
      undefine nxt.writeback;
    endif;

    -- Sequencer's staging commands: completes first, then slot_done, then admission
    if !nxt.stage.valid then
      e := ENTRIES;
      for k: entry_t do
        if e = ENTRIES & now.entries[k].state = ENTRY_BUSY & now.entries[k].finished then
          e := k;
        endif;
      endfor;
      if e < ENTRIES then
        j := now.entries[e].job;
        nxt.stage.valid := true;
        nxt.stage.command := COMMAND_COMPLETE;
        nxt.stage.entry := e;
        nxt.stage.job := j;
        nxt.stage.context := job_context(j);
        nxt.slot_completes[job_context(j)] := now.slot_completes[job_context(j)] + 1;
        if ENTRY_FREED_AT_HANDOFF then
          nxt.entries[e].state := ENTRY_WAITING;
          nxt.entries[e].finished := false;
        else
          undefine nxt.entries[e];
          nxt.entries[e].state := ENTRY_FREE;
        endif;
      else
        -- With SLOT_DONE_AFTER_ABORT, an expired slot's slot_done waits until its abort was sent
        for k: context_t do
          if !nxt.stage.valid & now.slot_completes[k] = context_jobs(k) & !now.done_sent[k] &
             (!SLOT_DONE_AFTER_ABORT | (!now.abort_request[k] & !expires(expire, k))) then
            nxt.stage.valid := true;
            nxt.stage.command := COMMAND_SLOT_DONE;
            nxt.stage.context := k;
            nxt.done_sent[k] := true;
          endif;
        endfor;
      endif;

      -- Admission of the next job waits for a free entry, also when it is answered at once
      e := ENTRIES;
      for k: entry_t do
        if e = ENTRIES & now.entries[k].state = ENTRY_FREE & nxt.entries[k].state = ENTRY_FREE then
          e := k;
        endif;
      endfor;
      if !nxt.stage.valid & now.next_admit < JOBS & e < ENTRIES then
        j := now.next_admit;
        nxt.next_admit := now.next_admit + 1;
        nxt.stage.valid := true;
        nxt.stage.job := j;
        nxt.stage.context := job_context(j);
        if nxt.aborted[j] then
          nxt.stage.command := COMMAND_LATE;
          nxt.slot_completes[job_context(j)] := now.slot_completes[job_context(j)] + 1;
        else
          nxt.stage.command := COMMAND_OPEN;
          nxt.stage.entry := e;
          nxt.entries[e].state := ENTRY_BUSY;
          nxt.entries[e].job := j;
          nxt.entries[e].finished := false;
        endif;
      endif;
    endif;

    -- Abort clean-up in gather, frames and buffers, after the stages above
    if fire < 2 then
      c := fire;
      if nxt.gather_valid then
        if job_context(nxt.gather_job) = c then
          if nxt.gather_started then
            b := nxt.gather_buffer;
            if !ABORT_CHECKS_OWNER | nxt.buffers[b].owner = nxt.gather_job then
              drop_fill_entry(nxt, b);
              free_buffer(nxt, b);
            endif;
          endif;
          nxt.gather_valid := false;
          nxt.gather_started := false;
          undefine nxt.gather_job;
          undefine nxt.gather_buffer;
        endif;
      endif;
      for g: frame_t do
        if nxt.frames[g].state != FRAME_IDLE then
          if job_context(nxt.frames[g].job) = c then
            b := nxt.frames[g].buffer;
            if !ABORT_CHECKS_OWNER then
              free_buffer(nxt, b);
              drop_fill_entry(nxt, b);
            elsif nxt.buffers[b].state != BUFFER_FREE then
              if nxt.buffers[b].owner = nxt.frames[g].job then
                free_buffer(nxt, b);
              endif;
            endif;
            idle_frame(nxt, g);
          endif;
        endif;
      endfor;
      if ABORT_FREES_WAITING then
        for k: buffer_t do
          if nxt.buffers[k].state = BUFFER_FULL & !nxt.buffers[k].bound then
            if job_context(nxt.buffers[k].owner) = c then
              drop_fill_entry(nxt, k);
              free_buffer(nxt, k);
            endif;
          endif;
        endfor;
      endif;
    endif;

    -- Candidates of an expiring slot whose decode had not finished complete as late
    for k: entry_t do
      if nxt.entries[k].state = ENTRY_BUSY then
        if expires(expire, job_context(nxt.entries[k].job)) then
          nxt.entries[k].finished := true;
        endif;
      endif;
    endfor;

    st := nxt;
  end;
end;

rule "run complete"
  st.next_job = JOBS & !st.job_valid & !st.gather_valid & !st.outcome_valid &
  forall c: context_t do !st.abort_request[c] endforall &
  forall f: frame_t do st.frames[f].state = FRAME_IDLE endforall &
  forall j: job_t do (st.finished[j] | st.aborted[j]) & st.recorded[j] endforall &
  forall c: context_t do !st.slot_open[c] endforall &
  st.records_taken = RECORDS & !st.handoff_valid
==>
begin
  reset_state(st);
end;

-- Between expiry and abort the count may still hold dropped decodes
invariant "in-flight count matches the jobs held"
  forall c: context_t do
    st.abort_request[c] ? st.in_flight[c] >= jobs_held(st, c, true)
                        : st.in_flight[c] = jobs_held(st, c, false)
  endforall;

invariant "gather and the job register hold no job of a released slot"
  (st.job_valid -> st.slot_open[job_context(st.job_register)]) &
  (st.gather_valid -> st.slot_open[job_context(st.gather_job)]);

invariant "at most two decodes in the engine"
  (st.frames[0].state != FRAME_IDLE ? 1 : 0) + (st.frames[1].state != FRAME_IDLE ? 1 : 0) <= 2;

invariant "a bound buffer belongs to a frame that has not released it"
  forall k: buffer_t do
    st.buffers[k].bound ->
      exists g: frame_t do
        st.frames[g].state != FRAME_IDLE & st.frames[g].buffer = k & !st.frames[g].released &
        st.frames[g].job = st.buffers[k].owner
      endexists
  endforall;

invariant "the fill order holds exactly the full buffers that wait for a frame"
  forall k: buffer_t do
    (st.buffers[k].state = BUFFER_FULL & !st.buffers[k].bound) =
      (exists i: fill_position_t do i < st.fill_count & st.fill_order[i] = k endexists)
  endforall &
  forall i: fill_position_t do forall m: fill_position_t do
    (i < m & m < st.fill_count) -> st.fill_order[i] != st.fill_order[m]
  endforall endforall;

invariant "with a buffer for every decode in flight, gather never waits for one"
  (MOTHER_BUFFERS >= IN_FLIGHT & st.gather_valid & !st.gather_started) ->
    exists k: buffer_t do st.buffers[k].state = BUFFER_FREE endexists;

invariant "a frame in a first pass or its restart holds its buffer"
  forall g: frame_t do
    (st.frames[g].state != FRAME_IDLE & st.frames[g].state != FRAME_DONE) ->
      ((st.frames[g].first_pass | st.frames[g].state = FRAME_RESTART) ->
         (st.buffers[st.frames[g].buffer].bound &
          st.buffers[st.frames[g].buffer].owner = st.frames[g].job))
  endforall;

invariant "an abort leaves no frame or buffer to a decode of its slot"
  forall c: context_t do
    (st.expired[c] & !st.abort_request[c]) ->
      (forall g: frame_t do
         st.frames[g].state != FRAME_IDLE -> job_context(st.frames[g].job) != c
       endforall &
       forall k: buffer_t do
         st.buffers[k].state != BUFFER_FREE -> job_context(st.buffers[k].owner) != c
       endforall)
  endforall;

invariant "jobs leave the dispatcher in order"
  forall j: job_t do
    (j >= st.next_job) -> (!st.finished[j])
  endforall;

invariant "a waiting entry has its record in the writer or its hand-off pending"
  forall e: entry_t do
    st.entries[e].state = ENTRY_WAITING ->
      (entry_waits(st, e) |
       (st.stage.valid & st.stage.command = COMMAND_COMPLETE & st.stage.entry = e) |
       (st.handoff_valid & st.handoff.kind = RECORD_RESULT & st.handoff.entry = e))
  endforall;

invariant "a busy entry's job is admitted and not yet recorded"
  forall e: entry_t do
    st.entries[e].state = ENTRY_BUSY ->
      (st.entries[e].job < st.next_admit & !st.recorded[st.entries[e].job])
  endforall;
